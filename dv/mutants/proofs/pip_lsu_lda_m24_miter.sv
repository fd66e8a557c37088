// pip_lsu_lda_m24_miter: equivalence proof of mutant M24 (the test plan, "Mutants"):
// pip_lsu_lda and its copy with the fault (an empty span load's real-beat count h_nreal all
// ones instead of zero; module pip_lsu_lda_mutant, made by dv/mutants/run.py) run side by side
// on the same inputs, resets included, from the same initial state (every flop zero).
// Asserted in every cycle: a_state, every register and memory word of the two copies equal
// (pip_lsu_lda's and those of the modules it instantiates: both queues, the segment field
// stepper, the bus-error check, the segment deinterleaver), except nreal_r while the beat
// stream is idle (act_r clear); a_out, every output equal. Why this is 1-inductive: the copies
// differ only in h_nreal, which only nreal_r loads, and only for an empty span load (an element
// load overrides h_nreal with the same value in both); an empty load's total count is zero, so
// it leaves act_r clear, and act_r is set only by a load with a nonzero total, whose h_nreal is
// the same in both. nreal_r is read only through b0_real, in b0_rdb, which is used only under
// act_r (b0_fire and o_pop need it; b1_virtual_r is written only on b0_fire). So with equal
// state, apart from nreal_r under a clear act_r, and equal inputs, both copies compute the same
// outputs and next state. M24.sby.in checks that a_state names every register of both copies.
module pip_lsu_lda_m24_miter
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
    input logic                       i_head_grp,
    input logic      [AXI_DATA_W-1:0] i_rdata,
    input logic      [           1:0] i_rresp,
    input logic                       i_rzero,
    input logic      [     LG_DB-1:0] i_rofs,
    input logic                       i_eg_pop,
    input pip_sbid_t                  i_sb        [LIQ_DEPTH],
    input pip_sbid_t                  i_sb_head,
    input logic      [      VLEN-1:0] i_v0
);
  localparam int unsigned NROW = 8;  // rows of a block buffer of pip_lsu_sdi
  localparam int unsigned QD = 4;  // entries of the load queue and of the aligned-EG queue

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

  logic out_eq;
  logic b0_eq;
  logic b1_eq;
  logic sub_eq;
  logic mem_eq;
  assign out_eq = (o_full == m_full) && (o_pop == m_pop) && (o_eg_valid == m_eg_valid) &&
      (o_eg_data == m_eg_data) && (o_hold_valid == m_hold_valid) &&
      (o_hold_idx == m_hold_idx) && (o_err_valid == m_err_valid) && (o_err == m_err);
  // Beat stream, the segment load's segment range included: the fault's register nreal_r only
  // while the stream is active
  assign b0_eq = (u_gold.act_r == u_gate.act_r) &&
      (!u_gold.act_r || (u_gold.nreal_r == u_gate.nreal_r)) &&
      (u_gold.k_r == u_gate.k_r) && (u_gold.ntotal_r == u_gate.ntotal_r) &&
      (u_gold.elem_r == u_gate.elem_r) && (u_gold.ei_r == u_gate.ei_r) &&
      (u_gold.vl_r == u_gate.vl_r) && (u_gold.eew_r == u_gate.eew_r) &&
      (u_gold.r_r == u_gate.r_r) && (u_gold.ok_r == u_gate.ok_r) &&
      (u_gold.o_r == u_gate.o_r) && (u_gold.lead_r == u_gate.lead_r) &&
      (u_gold.idx_r == u_gate.idx_r) && (u_gold.seg_r == u_gate.seg_r) &&
      (u_gold.nf_r == u_gate.nf_r) && (u_gold.p0_r == u_gate.p0_r) &&
      (u_gold.dense_r == u_gate.dense_r) && (u_gold.ls_r == u_gate.ls_r) &&
      (u_gold.gpos_r == u_gate.gpos_r) && (u_gold.hold_r == u_gate.hold_r) &&
      (u_gold.ext_r == u_gate.ext_r) && (u_gold.sel_r == u_gate.sel_r) &&
      (u_gold.svs_r == u_gate.svs_r) && (u_gold.sevl_r == u_gate.sevl_r);
  // Aligner, its copy of the segment load's state included
  assign b1_eq = (u_gold.b1_valid_r == u_gate.b1_valid_r) &&
      (u_gold.b1_virtual_r == u_gate.b1_virtual_r) && (u_gold.b1_emit_r == u_gate.b1_emit_r) &&
      (u_gold.b1_first_r == u_gate.b1_first_r) && (u_gold.b1_o_r == u_gate.b1_o_r) &&
      (u_gold.b1_elem_r == u_gate.b1_elem_r) && (u_gold.b1_ei_r == u_gate.b1_ei_r) &&
      (u_gold.b1_eew_r == u_gate.b1_eew_r) && (u_gold.b1_elast_r == u_gate.b1_elast_r) &&
      (u_gold.b1_inbody_r == u_gate.b1_inbody_r) && (u_gold.b1_idx_r == u_gate.b1_idx_r) &&
      (u_gold.b1_r_r == u_gate.b1_r_r) && (u_gold.b1_vl_r == u_gate.b1_vl_r) &&
      (u_gold.b1_last_r == u_gate.b1_last_r) && (u_gold.b1_seg_r == u_gate.b1_seg_r) &&
      (u_gold.b1_nf_r == u_gate.b1_nf_r) && (u_gold.b1_p0_r == u_gate.b1_p0_r) &&
      (u_gold.b1_grp_r == u_gate.b1_grp_r) && (u_gold.b1_gpos_r == u_gate.b1_gpos_r) &&
      (u_gold.b1_cnt_r == u_gate.b1_cnt_r) && (u_gold.b1_ls_r == u_gate.b1_ls_r) &&
      (u_gold.b1_sel_r == u_gate.b1_sel_r) && (u_gold.b1_svs_r == u_gate.b1_svs_r) &&
      (u_gold.b1_sevl_r == u_gate.b1_sevl_r) &&
      (u_gold.pos_r == u_gate.pos_r) && (u_gold.pfresh_r == u_gate.pfresh_r) &&
      (u_gold.acc_r == u_gate.acc_r) && (u_gold.prev_r == u_gate.prev_r);
  // Submodules: the two queues, the bus-error check, the segment deinterleaver and the segment
  // field stepper
  assign sub_eq = (u_gold.u_q.wr_ptr_r == u_gate.u_q.wr_ptr_r) &&
      (u_gold.u_q.rd_ptr_r == u_gate.u_q.rd_ptr_r) &&
      (u_gold.u_q.count_r == u_gate.u_q.count_r) &&
      (u_gold.u_q.full_r == u_gate.u_q.full_r) && (u_gold.u_q.empty_r == u_gate.u_q.empty_r) &&
      (u_gold.u_af.wr_ptr_r == u_gate.u_af.wr_ptr_r) &&
      (u_gold.u_af.rd_ptr_r == u_gate.u_af.rd_ptr_r) &&
      (u_gold.u_af.count_r == u_gate.u_af.count_r) &&
      (u_gold.u_af.full_r == u_gate.u_af.full_r) &&
      (u_gold.u_af.empty_r == u_gate.u_af.empty_r) &&
      (u_gold.u_lerr.st_r == u_gate.u_lerr.st_r) && (u_gold.u_lerr.c_r == u_gate.u_lerr.c_r) &&
      (u_gold.u_lerr.lo_r == u_gate.u_lerr.lo_r) && (u_gold.u_lerr.hi_r == u_gate.u_lerr.hi_r) &&
      (u_gold.u_lerr.t_r == u_gate.u_lerr.t_r) && (u_gold.u_lerr.q_r == u_gate.u_lerr.q_r) &&
      (u_gold.u_lerr.seg_r == u_gate.u_lerr.seg_r) &&
      (u_gold.u_lerr.fld_r == u_gate.u_lerr.fld_r) &&
      (u_gold.u_lerr.rep_r == u_gate.u_lerr.rep_r) &&
      (u_gold.u_lerr.eofs_r == u_gate.u_lerr.eofs_r) &&
      (u_gold.u_sdi.full_r == u_gate.u_sdi.full_r) && (u_gold.u_sdi.fp_r == u_gate.u_sdi.fp_r) &&
      (u_gold.u_sdi.ep_r == u_gate.u_sdi.ep_r) && (u_gold.u_sdi.ef_r == u_gate.u_sdi.ef_r) &&
      (u_gold.u_lsf.seg_r == u_gate.u_lsf.seg_r) &&
      (u_gold.u_lsf.rem_r == u_gate.u_lsf.rem_r) && (u_gold.u_lsf.t_r == u_gate.u_lsf.t_r);
  always_comb begin
    mem_eq = 1'b1;
    for (int unsigned e = 0; e < QD; e++) begin
      mem_eq = mem_eq && (u_gold.u_q.mem_r[e] == u_gate.u_q.mem_r[e]) &&
          (u_gold.u_af.mem_r[e] == u_gate.u_af.mem_r[e]);
    end
    for (int unsigned b = 0; b < 2; b++) begin
      mem_eq = mem_eq && (u_gold.u_sdi.nf_r[b] == u_gate.u_sdi.nf_r[b]) &&
          (u_gold.u_sdi.eew_r[b] == u_gate.u_sdi.eew_r[b]);
      for (int unsigned r = 0; r < NROW; r++) begin
        mem_eq = mem_eq && (u_gold.u_sdi.row_r[b][r] == u_gate.u_sdi.row_r[b][r]);
      end
    end
  end

  always_comb a_state : assert (b0_eq && b1_eq && sub_eq && mem_eq);
  always_comb a_out : assert (out_eq);
endmodule : pip_lsu_lda_m24_miter
