// pip_lsu_chk: check walk of an element access before commit. Started by the resolution step
// (i_start, entry i_idx, snapshot i_snap) for a non-empty element access, it walks the elements
// [vstart, evl) with its address generator (pip_lsu_eag, translation requester XW_CHK) and finds
// the trap element, one element per cycle while the translation cache hits:
// - pass 1 ignores the mask: the first faulting element (misaligned, or a page or access fault)
//   is the trap element of an unmasked access;
// - a masked access stops at that element and waits for i_v0_final (every older instruction has
//   retired, so i_v0 is final); pass 2 continues from it with the mask: the first active
//   faulting element traps; inactive elements never fault.
// Start: the walk parameters are registered in every idle cycle and i_start is registered, so
// the generator starts in the cycle after i_start from registers. A kill of the entry in the
// i_start cycle drops the start; a kill in the next cycle stops the generator one cycle later.
// The walk ends at the trap element (generator stopped) or after the last element (OK). The
// result (o_done, one-cycle pulse, with o_trap, o_k, o_cause, o_tval) is registered: shown in the
// cycle after the deciding element was taken. A kill of the entry aborts the walk.
// o_busy: the walk, a registered start, or the generator (also while it drains a translation).
// Indexed access: the generator takes its indices from the index reader (i_ix_*, o_ix_take),
// which the resolution step starts in the same cycle as the generator; o_ix_stop stops it.
// Segment access (nf != 0): the elements are the segments' pieces; the trap element is the
// segment of the first faulting piece and o_tval that piece's address (its first field).
module pip_lsu_chk
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_isa_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Walk request from the resolution step
    input  logic                      i_start,
    input  liq_idx_t                  i_idx,
    /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
    input  lsu_snap_t                 i_snap,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_v0_final,
    input  logic      [     VLEN-1:0] i_v0,
    input  logic      [LIQ_DEPTH-1:0] i_kill_vec,
    // Index stream (pip_lsu_ixr, owner XW_CHK)
    input  logic                      i_ix_valid,
    input  logic      [     XLEN-1:0] i_ix_index,
    output logic                      o_ix_take,
    output logic                      o_ix_stop,
    // Result
    output logic                      o_done,
    output logic                      o_trap,
    output pip_vl_t                   o_k,
    output logic      [  CAUSE_W-1:0] o_cause,
    output logic      [     XLEN-1:0] o_tval,
    output logic                      o_busy,
    // Translation requests and responses
    output logic                      o_xreq_valid,
    output logic      [    VPN_W-1:0] o_xreq_vpn,
    output logic                      o_xreq_store,
    output logic      [          1:0] o_xreq_priv,
    output liq_idx_t                  o_xreq_idx,
    input  logic                      i_xreq_take,
    input  logic                      i_xrsp_valid,
    input  lsu_page_t                 i_xrsp
);

  typedef enum logic [1:0] {
    C_IDLE,
    C_RUN,
    C_WAITV0  // masked: a faulting element was met, waiting for the final v0
  } state_e;

  state_e               st_r;
  logic                 pass2_r;
  logic                 start_r;  // start registered: the generator starts in this cycle
  logic                 abort_r;  // the entry was killed in the start_r cycle
  // Walk parameters, loaded in every idle cycle without a start pending
  logic                 p_ix_r;
  logic                 p_vm_r;
  logic                 p_store_r;
  liq_idx_t             p_idx_r;
  logic      [XLEN-1:0] p_base_r;
  logic      [XLEN-1:0] p_stride_r;
  pip_vl_t              p_first_r;
  pip_vl_t              p_end_r;
  logic      [     1:0] p_eew_r;
  logic      [     2:0] p_nf_r;  // fields minus one: a segment walk steps segments
  logic      [     1:0] p_priv_r;
  logic                 killed;

  logic                 e_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: the physical address is not used here
  lsu_elem_t            e;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 e_take;
  logic                 e_stop;
  logic                 eag_busy;
  logic                 fault;
  logic                 active;
  logic                 trap;
  logic                 pass;
  logic                 pause;

  assign killed = (st_r != C_IDLE) && i_kill_vec[p_idx_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      start_r <= i_start && !i_kill_vec[i_idx];
      abort_r <= start_r && i_kill_vec[p_idx_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if ((st_r == C_IDLE) && !start_r) begin
      p_ix_r     <= i_snap.ix;
      p_vm_r     <= i_snap.vm;
      p_store_r  <= i_snap.store;
      p_idx_r    <= i_idx;
      p_base_r   <= i_snap.base;
      p_stride_r <= i_snap.stride;
      p_first_r  <= i_snap.vstart;
      p_end_r    <= i_snap.evl;
      p_eew_r    <= i_snap.eew;
      p_nf_r     <= i_snap.nf;
      p_priv_r   <= i_snap.priv;
    end
  end

  pip_lsu_eag u_eag (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (start_r),
      .i_ix        (p_ix_r),
      .i_base      (p_base_r),
      .i_stride    (p_stride_r),
      .i_first     (p_first_r),
      .i_end       (p_end_r),
      .i_eew       (p_eew_r),
      .i_nf        (p_nf_r),
      .i_store     (p_store_r),
      .i_priv      (p_priv_r),
      .i_idx       (p_idx_r),
      .i_stop      (e_stop),
      .i_kill_vec  (i_kill_vec),
      .o_busy      (eag_busy),
      .i_ix_valid  (i_ix_valid),
      .i_ix_index  (i_ix_index),
      .o_ix_take   (o_ix_take),
      .o_valid     (e_valid),
      .o_elem      (e),
      .i_take      (e_take),
      .o_xreq_valid(o_xreq_valid),
      .o_xreq_vpn  (o_xreq_vpn),
      .o_xreq_store(o_xreq_store),
      .o_xreq_priv (o_xreq_priv),
      .o_xreq_idx  (o_xreq_idx),
      .i_xreq_take (i_xreq_take),
      .i_xrsp_valid(i_xrsp_valid),
      .i_xrsp      (i_xrsp)
  );

  // Decision on the element at the generator output
  assign fault = e.misal || !e.pg.ok;
  assign active = p_vm_r || i_v0[ELEM_W'(e.i)];
  assign trap = (st_r == C_RUN) && e_valid && fault && (p_vm_r || (pass2_r && active));
  assign pause = (st_r == C_RUN) && e_valid && fault && !p_vm_r && !pass2_r;
  assign pass = (st_r == C_RUN) && e_valid && !trap && !pause;
  assign e_take = trap || pass;
  // A start whose entry was killed in the start cycle is stopped before the generator's first
  // element or translation request (its first element reaches E1 two cycles after the start).
  assign e_stop = trap || abort_r;
  assign o_ix_stop = trap || abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_r <= C_IDLE;
    end else if (killed || abort_r) begin
      st_r <= C_IDLE;
    end else begin
      case (st_r)
        C_IDLE:  if (start_r) st_r <= C_RUN;
        C_RUN: begin
          if (trap || (pass && e.last)) st_r <= C_IDLE;
          else if (pause) st_r <= C_WAITV0;
        end
        default: if (i_v0_final) st_r <= C_RUN;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if ((st_r == C_IDLE) && start_r) begin
      pass2_r <= 1'b0;
    end else if ((st_r == C_WAITV0) && i_v0_final) begin
      pass2_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Result register
  // ---------------------------------------------------------------------------------------
  logic                  done_r;
  logic                  trap_r;
  pip_vl_t               k_r;
  logic    [CAUSE_W-1:0] cause_r;
  logic    [   XLEN-1:0] tval_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_r <= 1'b0;
    else done_r <= !killed && !abort_r && (trap || (pass && e.last));
  end

  always_ff @(posedge i_clk) begin
    if (trap || (pass && e.last)) begin
      trap_r <= trap;
      k_r    <= e.i;
      tval_r <= e.va;
      if (e.misal) cause_r <= p_store_r ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
      else if (e.pg.pf) cause_r <= p_store_r ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
      else cause_r <= p_store_r ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
    end
  end

  assign o_done  = done_r;
  assign o_trap  = trap_r;
  assign o_k     = k_r;
  assign o_cause = cause_r;
  assign o_tval  = tval_r;
  assign o_busy  = (st_r != C_IDLE) || start_r || eag_busy;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("pip_lsu_chk: check walk started while busy");

  a_start_elem :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_snap.elem && !i_snap.empty)
  else $error("pip_lsu_chk: check walk of a span access or an empty access");

  a_elem_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (e_valid && (st_r != C_IDLE)) |-> (e.i < p_end_r) && (e.i >= p_first_r))
  else $error("pip_lsu_chk: element outside [vstart, evl)");

  a_abort_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_r |-> !e_valid && !o_xreq_valid)
  else $error("pip_lsu_chk: a killed start reached the generator's output or the port");

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {st_r, done_r, start_r, abort_r, i_start}
  ))
  else $error("pip_lsu_chk: control state unknown");

  // Translation responses still to come for the generator, counted at the port: requests taken
  // minus responses received; a kill of the generator's entry (o_xreq_idx, held through its
  // walk and drain) clears it, as the translation tracker drops those responses.
  logic [1:0] gen_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gen_due_r <= '0;
    else if (eag_busy && i_kill_vec[o_xreq_idx]) gen_due_r <= '0;
    else gen_due_r <= gen_due_r + 2'(i_xreq_take) - 2'(i_xrsp_valid);
  end

  // After its walk the check walk stays busy only while its generator drains a response that is
  // still to come, showing no element and raising no request.
  a_busy_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((st_r == C_IDLE) && !start_r && eag_busy) |-> (gen_due_r == 2'd1) && !e_valid &&
                                                  !o_xreq_valid)
  else $error("pip_lsu_chk: busy after the walk with no translation response to come");

  a_due_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_due_r <= 2'd1)
  else $error("pip_lsu_chk: more than one translation response to come");
`endif

endmodule
