// pip_lsu_lda_m21_miter: equivalence proof of mutant M21 (doc/test-plan.rst, "Mutants"): the
// load aligner pip_lsu_lda and its copy with the fault (an element's byte mask reaching from the
// element to the top of the EG, module pip_lsu_lda_mutant, made by dv/mutants/run.py) run side
// by side on the same inputs, resets included, from the same initial state (every flop zero).
// The merge rule: an element load's EG carries only the elements of [vstart, evl) that the
// walk put into it (one slot per element, in element order); the writeback writes those
// elements and merges every other byte from the old destination or sets it to ones, so two EGs
// that agree on the bytes of their walked elements write the same VRF word. The miter tracks,
// for the EG being assembled, the bytes of the walked elements (done_r) and, per entry of the
// aligned-EG FIFO, the bytes its EG must agree on (all bytes for a beat EG). Asserted in every
// cycle, as one expression: every output of the two equal except the EG data, which is equal on
// the tracked bytes of the EG shown; every register equal except the EG accumulators (equal on
// done_r) and the FIFO's EG data (equal on its entry's bytes); and the walk order (the next
// element of an EG in progress is the one after the last walked, in the same load). This is
// 1-inductive, so the k-induction of dv/mutants/proofs/M21.sby.in ends: the proof holds in every
// cycle, not only to a bound.
module pip_lsu_lda_m21_miter
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_push,
    input liq_idx_t                   i_push_idx,
    input pip_vl_t                    i_push_vl,
    input lsu_snap_t                  i_snap      [LIQ_DEPTH],
    input lsu_span_t                  i_span      [LIQ_DEPTH],
    input lsu_page_t                  i_page      [LIQ_DEPTH][2],
    input logic                       i_head_valid,
    input logic      [AXI_DATA_W-1:0] i_rdata,
    input logic      [           1:0] i_rresp,
    input logic                       i_rzero,
    input logic      [     LG_DB-1:0] i_rofs,
    input logic                       i_eg_pop,
    input pip_sbid_t                  i_sb        [LIQ_DEPTH],
    input pip_sbid_t                  i_sb_head,
    input logic      [      VLEN-1:0] i_v0
);
  localparam int unsigned DB = DLEN_BYTES;
  localparam int unsigned AFD = 4;
  localparam int unsigned QD = 4;

  // Outputs of the unmutated copy (connected by name) and of the mutant (m_ prefix)
  logic      o_full;
  logic      o_pop;
  logic      o_eg_valid;
  pip_eg_t   o_eg_data;
  logic      o_hold_valid;
  liq_idx_t  o_hold_idx;
  logic      o_err_valid;
  lsu_berr_t o_err;
  logic      m_full;
  logic      m_pop;
  logic      m_eg_valid;
  pip_eg_t   m_eg_data;
  logic      m_hold_valid;
  liq_idx_t  m_hold_idx;
  logic      m_err_valid;
  lsu_berr_t m_err;

  pip_lsu_lda u_gold (.*);

  pip_lsu_lda_mutant u_gate (
      .*,
      .o_full      (m_full),
      .o_pop       (m_pop),
      .o_eg_valid  (m_eg_valid),
      .o_eg_data   (m_eg_data),
      .o_hold_valid(m_hold_valid),
      .o_hold_idx  (m_hold_idx),
      .o_err_valid (m_err_valid),
      .o_err       (m_err)
  );

  // Bytes of a byte mask as a bit mask of the EG
  function automatic logic [DLEN-1:0] bits(input logic [DB-1:0] bytes);
    for (int unsigned x = 0; x < DB; x++) bits[8*x+:8] = {8{bytes[x]}};
  endfunction

  // Bytes of element ei at EEW eew in its EG (the aligner's element mask), and the byte offset
  // after it (DB at the top of the EG)
  function automatic logic [DB-1:0] elem_bytes(input pip_vl_t ei, input logic [1:0] eew);
    logic [LG_DB-1:0] ofs;
    ofs = LG_DB'(ei << eew);
    return DB'(((1 << (1 << eew)) - 1) << ofs);
  endfunction

  // Bytes below byte offset n (0 .. DB)
  function automatic logic [DB-1:0] below(input logic [LG_DB:0] n);
    return DB'(((DB + 1)'(1) << n) - 1'b1);
  endfunction

  function automatic logic [LG_DB:0] elem_end(input pip_vl_t ei, input logic [1:0] eew);
    return (LG_DB + 1)'(LG_DB'(ei << eew)) + (LG_DB + 1)'(1 << eew);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Tracked bytes: done_r for the EG in assembly (empty at an EG's start), last_* the last
  // walked element of it; shm_r per FIFO entry, written with the entry.
  // ---------------------------------------------------------------------------------------
  logic    [ DB-1:0] done_r;
  pip_vl_t           last_ei_r;
  logic    [    1:0] last_eew_r;
  logic    [ DB-1:0] shm_r      [AFD];
  logic              b1_el;
  logic    [ DB-1:0] cur_bytes;
  logic    [ DB-1:0] push_bytes;
  logic    [LG_DB:0] last_end;

  assign b1_el      = u_gold.b1_valid_r && u_gold.b1_elem_r;
  assign cur_bytes  = elem_bytes(u_gold.b1_ei_r, u_gold.b1_eew_r);
  assign push_bytes = u_gold.b1_elem_r ? (done_r | cur_bytes) : '1;
  assign last_end   = elem_end(last_ei_r, last_eew_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else if (b1_el) begin
      done_r <= u_gold.e_emit ? '0 : (done_r | cur_bytes);
    end
  end

  always_ff @(posedge i_clk) begin
    if (b1_el) begin
      last_ei_r  <= u_gold.b1_ei_r;
      last_eew_r <= u_gold.b1_eew_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (u_gold.u_af.store) shm_r[u_gold.u_af.wr_ptr_r] <= push_bytes;
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  logic [DB-1:0] out_bytes;
  logic          out_eq;

  assign out_bytes = u_gold.u_sdi.full_r[u_gold.u_sdi.ep_r] ? '1 : shm_r[u_gold.u_af.rd_ptr_r];
  assign out_eq = (o_full == m_full) && (o_pop == m_pop) && (o_eg_valid == m_eg_valid) &&
      (!o_eg_valid || (((o_eg_data ^ m_eg_data) & bits(
      out_bytes
  )) == '0)) && (o_hold_valid == m_hold_valid) && (o_hold_idx == m_hold_idx) &&
      (o_err_valid == m_err_valid) && (o_err == m_err);

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  logic reg_eq;
  logic mem_eq;
  logic acc_eq;
  logic order_ok;

  assign reg_eq = (u_gold.act_r == u_gate.act_r) && (u_gold.k_r == u_gate.k_r) &&
      (u_gold.ntotal_r == u_gate.ntotal_r) && (u_gold.nreal_r == u_gate.nreal_r) &&
      (u_gold.r_r == u_gate.r_r) && (u_gold.ok_r == u_gate.ok_r) &&
      (u_gold.o_r == u_gate.o_r) && (u_gold.lead_r == u_gate.lead_r) &&
      (u_gold.idx_r == u_gate.idx_r) && (u_gold.elem_r == u_gate.elem_r) &&
      (u_gold.vl_r == u_gate.vl_r) && (u_gold.ei_r == u_gate.ei_r) &&
      (u_gold.eew_r == u_gate.eew_r) && (u_gold.seg_r == u_gate.seg_r) &&
      (u_gold.nf_r == u_gate.nf_r) && (u_gold.p0_r == u_gate.p0_r) &&
      (u_gold.b1_valid_r == u_gate.b1_valid_r) && (u_gold.b1_elem_r == u_gate.b1_elem_r) &&
      (u_gold.b1_ei_r == u_gate.b1_ei_r) && (u_gold.b1_eew_r == u_gate.b1_eew_r) &&
      (u_gold.b1_elast_r == u_gate.b1_elast_r) &&
      (u_gold.b1_inbody_r == u_gate.b1_inbody_r) &&
      (u_gold.b1_virtual_r == u_gate.b1_virtual_r) &&
      (u_gold.b1_emit_r == u_gate.b1_emit_r) && (u_gold.b1_first_r == u_gate.b1_first_r) &&
      (u_gold.b1_o_r == u_gate.b1_o_r) && (u_gold.b1_idx_r == u_gate.b1_idx_r) &&
      (u_gold.b1_r_r == u_gate.b1_r_r) && (u_gold.b1_vl_r == u_gate.b1_vl_r) &&
      (u_gold.b1_last_r == u_gate.b1_last_r) && (u_gold.b1_seg_r == u_gate.b1_seg_r) &&
      (u_gold.b1_nf_r == u_gate.b1_nf_r) && (u_gold.b1_p0_r == u_gate.b1_p0_r) &&
      (u_gold.pos_r == u_gate.pos_r) && (u_gold.pfresh_r == u_gate.pfresh_r) &&
      (u_gold.prev_r == u_gate.prev_r) &&
      (u_gold.u_q.wr_ptr_r == u_gate.u_q.wr_ptr_r) &&
      (u_gold.u_q.rd_ptr_r == u_gate.u_q.rd_ptr_r) &&
      (u_gold.u_q.count_r == u_gate.u_q.count_r) &&
      (u_gold.u_q.full_r == u_gate.u_q.full_r) &&
      (u_gold.u_q.empty_r == u_gate.u_q.empty_r) &&
      (u_gold.u_af.wr_ptr_r == u_gate.u_af.wr_ptr_r) &&
      (u_gold.u_af.rd_ptr_r == u_gate.u_af.rd_ptr_r) &&
      (u_gold.u_af.count_r == u_gate.u_af.count_r) &&
      (u_gold.u_af.full_r == u_gate.u_af.full_r) &&
      (u_gold.u_af.empty_r == u_gate.u_af.empty_r) &&
      (u_gold.u_sdi.full_r == u_gate.u_sdi.full_r) && (u_gold.u_sdi.fp_r == u_gate.u_sdi.fp_r) &&
      (u_gold.u_sdi.ep_r == u_gate.u_sdi.ep_r) && (u_gold.u_sdi.ef_r == u_gate.u_sdi.ef_r) &&
      (u_gold.u_lerr.st_r == u_gate.u_lerr.st_r) && (u_gold.u_lerr.c_r == u_gate.u_lerr.c_r) &&
      (u_gold.u_lerr.lo_r == u_gate.u_lerr.lo_r) && (u_gold.u_lerr.hi_r == u_gate.u_lerr.hi_r) &&
      (u_gold.u_lerr.rep_r == u_gate.u_lerr.rep_r);

  // FIFO storage: the load queue whole; an aligned EG on its entry's bytes, the rest of the
  // entry whole (a segment EG is a beat EG, all bytes); the segment block registers whole.
  always_comb begin
    mem_eq = 1'b1;
    for (int unsigned e = 0; e < QD; e++) begin
      mem_eq = mem_eq && (u_gold.u_q.mem_r[e] == u_gate.u_q.mem_r[e]);
    end
    for (int unsigned e = 0; e < AFD; e++) begin
      mem_eq = mem_eq &&
          (((u_gold.u_af.mem_r[e].eg ^ u_gate.u_af.mem_r[e].eg) & bits(shm_r[e])) == '0);
      mem_eq = mem_eq && (u_gold.u_af.mem_r[e].seg == u_gate.u_af.mem_r[e].seg);
      mem_eq = mem_eq && (u_gold.u_af.mem_r[e].nf == u_gate.u_af.mem_r[e].nf);
      mem_eq = mem_eq && (u_gold.u_af.mem_r[e].eew == u_gate.u_af.mem_r[e].eew);
      mem_eq = mem_eq && (u_gold.u_af.mem_r[e].pos == u_gate.u_af.mem_r[e].pos);
      mem_eq = mem_eq && (u_gold.u_af.mem_r[e].blk_end == u_gate.u_af.mem_r[e].blk_end);
      mem_eq = mem_eq && (!u_gold.u_af.mem_r[e].seg || (shm_r[e] == '1));
    end
    for (int unsigned k = 0; k < 2; k++) begin
      mem_eq = mem_eq && (u_gold.u_sdi.blk_r[k] == u_gate.u_sdi.blk_r[k]) &&
          (u_gold.u_sdi.nf_r[k] == u_gate.u_sdi.nf_r[k]) &&
          (u_gold.u_sdi.eew_r[k] == u_gate.u_sdi.eew_r[k]);
    end
  end

  assign acc_eq = ((u_gold.acc_r ^ u_gate.acc_r) & bits(done_r)) == '0;

  // Walk order: an element load is never a segment load; the element after a walked one that
  // is not its load's last comes next from the beat stream; an EG in progress holds the bytes
  // below the end of its last walked element only, that end is inside the EG, and its next
  // element is the one after the last walked, in the same load.
  assign order_ok = !(u_gold.seg_r && u_gold.elem_r) &&
      !(u_gold.b1_seg_r && u_gold.b1_elem_r) &&
      (!(b1_el && !u_gold.b1_elast_r) ||
       (u_gold.act_r && u_gold.elem_r && (u_gold.ei_r == u_gold.b1_ei_r + 1'b1) &&
        (u_gold.eew_r == u_gold.b1_eew_r))) &&
      ((done_r == '0) ||
       ((last_end < (LG_DB + 1)'(DB)) &&
        ((done_r & ~below(
      last_end
  )) == '0) && (u_gold.b1_valid_r ? (u_gold.b1_elem_r && (u_gold.b1_ei_r == last_ei_r + 1'b1) &&
                                     (u_gold.b1_eew_r == last_eew_r)) :
                (u_gold.act_r && u_gold.elem_r && (u_gold.ei_r == last_ei_r + 1'b1) &&
                 (u_gold.eew_r == last_eew_r)))));

  always_comb a_equiv : assert (out_eq && reg_eq && mem_eq && acc_eq && order_ok);
endmodule : pip_lsu_lda_m21_miter
