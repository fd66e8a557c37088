// pip_lsu_fe: LSU front end before commit. Accept, span and resolution of memory instructions.
// Accept: i_mfe_valid/o_mfe_ready (o_mfe_ready = LIQ not full, registered); an entry killed in
//   its own cycle is dropped. The LIQ entry is written at the end of the accept cycle.
// Span (pip_lsu_span, in the cycle after accept): start and last byte of the span, pages,
//   misalignment, load beat-stream parameters, from a copy of the accepted snapshot.
// Resolution (in order, one per cycle): when the entry is translated, its ordering row is
//   written (o_chk) and its fault range computed (an access over two pages with a page fault
//   first waits three cycles for its page-boundary element, pip_lsu_pgb). Unmasked: trap at the
//   range's first element. Masked with a fault range: waits until every older instruction has
//   retired (next commit tag = its tag, i_ib_wait, i_sb_empty), then scans i_v0 (range mask,
//   trailing-zero count: two cycles). A fault-only-first load whose trap element k is not 0
//   resolves RESOL_TRIM (vl trimmed to k). An element (strided, indexed) access is resolved by
//   its check walk (pip_lsu_chk, start registered); an indexed one starts it once every older
//   instruction has left the IB (next commit tag = its tag, i_ib_wait) and the check walk's
//   index stream is idle (i_ix.ready), and resolves once that stream has seen every index word
//   written (the index reader's readiness query).
// The entry is read through one-hot copies of the pointer's index; a kill clears only valid and
//   state flops. o_mres is registered: two cycles after the resolution step (R1, tval add).
// A killed entry's resolution is never shown after its kill cycle.
module pip_lsu_fe
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_isa_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // IB memory entries
    input  logic                       i_mfe_valid,
    input  pip_tag_t                   i_mfe_tag,
    input  pip_ibent_t                 i_mfe_ent,
    output logic                       o_mfe_ready,
    // Resolution to the IB
    output logic                       o_mres_valid,
    output pip_resol_t                 o_mres,
    // Commit and kill
    input  logic                       i_kill_valid,
    input  pip_tag_t                   i_kill_tag,
    // Retirement state for the mask scan
    input  logic                       i_ib_wait,
    input  logic                       i_sb_empty,
    input  logic       [     VLEN-1:0] i_v0,
    // LIQ: allocation and front-end results
    output logic                       o_alloc_valid,
    output lsu_snap_t                  o_alloc_snap,
    output logic                       o_span_valid,
    output liq_idx_t                   o_span_idx,
    output lsu_span_t                  o_span,
    output logic                       o_chk_valid,
    output liq_idx_t                   o_chk_idx,
    output logic       [LIQ_DEPTH-1:0] o_chk_sel,
    output logic                       o_rvl_valid,
    output liq_idx_t                   o_rvl_idx,
    output pip_vl_t                    o_rvl,
    // LIQ state
    input  lsu_snap_t                  i_snap       [LIQ_DEPTH],
    input  lsu_span_t                  i_span       [LIQ_DEPTH],
    input  lsu_page_t                  i_page       [LIQ_DEPTH][2],
    input  logic       [LIQ_DEPTH-1:0] i_valid,
    input  logic       [LIQ_DEPTH-1:0] i_spanned,
    input  logic       [LIQ_DEPTH-1:0] i_xlated,
    input  liq_ptr_t                   i_head,
    input  liq_ptr_t                   i_tail,
    input  logic                       i_full,
    input  logic                       i_kill,
    input  logic       [LIQ_DEPTH-1:0] i_kill_vec,
    input  liq_ptr_t                   i_new_tail,
    input  pip_tag_t                   i_cn,
    // Index reader (owner XW_CHK)
    output lsu_ixreq_t                 o_ix,
    input  lsu_ixrsp_t                 i_ix,
    // Translation requests of the check walk
    output logic                       o_xreq_valid,
    output logic       [    VPN_W-1:0] o_xreq_vpn,
    output logic                       o_xreq_store,
    output logic       [          1:0] o_xreq_priv,
    output liq_idx_t                   o_xreq_idx,
    input  logic                       i_xreq_take,
    input  logic                       i_xrsp_valid,
    input  lsu_page_t                  i_xrsp
);

  localparam int unsigned IB_W = IMG_W + 1;  // element index of the page boundary
  localparam int unsigned K_W = $clog2(VLEN);

  typedef enum logic [2:0] {
    RS_IDLE,
    RS_WAIT,
    RS_SCAN1,
    RS_SCAN2,
    RS_ELEM    // element access: the check walk decides
  } rs_state_e;

  typedef enum logic [1:0] {
    FK_MIS,
    FK_PF,
    FK_AF
  } fault_kind_e;

  // ---------------------------------------------------------------------------------------
  // Accept
  // ---------------------------------------------------------------------------------------
  logic      mfe_killed;
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  pip_dec_t  mdec;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  pip_disp_t mdisp;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mfe_killed    = i_kill_valid && tag_killed(i_mfe_tag, i_kill_tag);
  assign o_mfe_ready   = !i_full;
  assign mdec          = i_mfe_ent.dec;
  assign mdisp         = i_mfe_ent.disp;

  assign o_alloc_valid = i_mfe_valid && o_mfe_ready && !mfe_killed;

  always_comb begin
    o_alloc_snap.tag = i_mfe_tag;
    o_alloc_snap.store = mdec.mem_store;
    o_alloc_snap.vm = mdec.vm;
    o_alloc_snap.mask_acc = (mdec.mem_mop == MOP_UNIT) && (mdec.mem_umop == UMOP_MASK);
    o_alloc_snap.fof = !mdec.mem_store && (mdec.mem_mop == MOP_UNIT) && (mdec.mem_umop == UMOP_FOF);
    o_alloc_snap.elem = mdec.mem_mop != MOP_UNIT;
    o_alloc_snap.ix = mdec.mem_mop[0];
    // Segment accesses: nf + 1 fields per element; whole-register accesses use nf for their
    // register count and are one-field accesses.
    o_alloc_snap.nf = (mdec.mem_mop == MOP_UNIT && mdec.mem_umop == UMOP_WHOLE) ? 3'd0 :
        mdec.mem_nf;
    o_alloc_snap.ix_reg = mdec.vs2;
    o_alloc_snap.ix_eew = mdec.eew_vs2;
    o_alloc_snap.stride = mdisp.opb;
    o_alloc_snap.eew = mdec.eew_vd;
    o_alloc_snap.priv = mdisp.priv;
    o_alloc_snap.base = mdisp.opa;
    o_alloc_snap.vstart = mdisp.vstart;
    o_alloc_snap.evl = mdec.evl;
    o_alloc_snap.ofs_s = nf_mul(IMG_W'(mdisp.vstart), o_alloc_snap.nf) << mdec.eew_vd;
    o_alloc_snap.ofs_e = (nf_mul(IMG_W'(mdec.evl), o_alloc_snap.nf) << mdec.eew_vd) - 1'b1;
    o_alloc_snap.empty = mdisp.vstart >= mdec.evl;
  end

  // ---------------------------------------------------------------------------------------
  // Span step: the entry accepted in the previous cycle (pip_lsu_span)
  // ---------------------------------------------------------------------------------------
  pip_lsu_span u_span (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_valid(o_alloc_valid),
      .i_load       (o_mfe_ready),
      .i_alloc_idx  (i_tail[LIQ_W-1:0]),
      .i_alloc_snap (o_alloc_snap),
      .o_span_valid (o_span_valid),
      .o_span_idx   (o_span_idx),
      .o_span       (o_span)
  );

  // ---------------------------------------------------------------------------------------
  // Resolution step
  // ---------------------------------------------------------------------------------------
  // The entry at the resolution pointer is read through two one-hot copies of its index: rs_oh_r
  // selects the fields of the decision, rs_ohw_r the wide fields that are only registered (base,
  // stride, first page). rs_ohw_r is held one position ahead (bit i + 1 selects entry i), so
  // synthesis keeps the two copies apart and neither drives more than one group of fields.
  // A kill never gates a wide register: it clears the valid and state flops only.
  rs_state_e                 rs_r;
  liq_ptr_t                  rs_ptr_r;
  logic      [LIQ_DEPTH-1:0] rs_oh_r;
  logic      [LIQ_DEPTH-1:0] rs_ohw_r;
  liq_idx_t                  rs_idx;
  /* verilator lint_off UNUSEDSIGNAL */  // struct views: only some fields are used here
  lsu_snap_t                 rs_snap;
  lsu_span_t                 rs_span;
  lsu_page_t                 rs_pg0;
  lsu_page_t                 rs_pg1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [     XLEN-1:0] rs_base;
  logic      [     XLEN-1:0] rs_stride;
  logic      [    VPN_W-1:0] rs_vpn0;
  logic                      rs_ready;
  logic                      rs_killed;
  logic                      rs_back;
  logic                      rs_has;
  logic      [     IB_W-1:0] rs_flo;
  logic      [     IB_W-1:0] rs_fhi;
  logic                      rs_simple;
  logic                      rs_elem;
  logic                      rs_ix;
  logic                      rs_seg;
  logic                      ix_go;
  logic                      chk_held_r;  // the check walk decided; waiting for the index stream
  logic                      elem_go;  // the check walk's result may resolve the entry
  logic                      rs_fire;
  logic                      r1_load;  // the entry resolves (R1 register below)
  logic                      chk_busy;
  logic                      chk_done;
  logic                      chk_trap;
  pip_vl_t                   chk_k;
  logic      [          4:0] chk_cause;
  logic      [     XLEN-1:0] chk_tval;

  assign rs_idx = rs_ptr_r[LIQ_W-1:0];

  always_comb begin
    rs_snap   = '0;
    rs_span   = '0;
    rs_pg0    = '0;
    rs_pg1    = '0;
    rs_base   = '0;
    rs_stride = '0;
    rs_vpn0   = '0;
    for (int unsigned i = 0; i < LIQ_DEPTH; i++) begin
      rs_snap = rs_snap | ({$bits(lsu_snap_t) {rs_oh_r[i]}} & i_snap[i]);
      rs_span = rs_span | ({$bits(lsu_span_t) {rs_oh_r[i]}} & i_span[i]);
      rs_pg0 = rs_pg0 | ({$bits(lsu_page_t) {rs_oh_r[i]}} & i_page[i][0]);
      rs_pg1 = rs_pg1 | ({$bits(lsu_page_t) {rs_oh_r[i]}} & i_page[i][1]);
      rs_base = rs_base | ({XLEN{rs_ohw_r[(i+1)%LIQ_DEPTH]}} & i_snap[i].base);
      rs_stride = rs_stride | ({XLEN{rs_ohw_r[(i+1)%LIQ_DEPTH]}} & i_snap[i].stride);
      rs_vpn0 = rs_vpn0 | ({VPN_W{rs_ohw_r[(i+1)%LIQ_DEPTH]}} & i_span[i].vpn0);
    end
    rs_snap.base   = rs_base;
    rs_snap.stride = rs_stride;
    rs_span.vpn0   = rs_vpn0;
  end

  assign rs_ready  = (rs_ptr_r != i_tail) && i_valid[rs_idx] && i_xlated[rs_idx];
  assign rs_killed = i_kill_vec[rs_idx];
  // Killed entries are a suffix: the pointer moves back to the new tail when the entry before
  // it is killed (an entry at the pointer that is killed leaves the pointer at the new tail).
  assign rs_back   = (rs_ptr_r != i_head) && i_kill_vec[liq_idx_t'(rs_idx-1'b1)];
  assign rs_seg    = (rs_snap.nf != 3'd0);

  // First element (segment) on page 1 of a span access that touches two pages and has a page
  // fault range: registered by pip_lsu_pgb in three steps while the entry waits at the
  // pointer (rs_age: cycles it has been ready there).
  logic            pgb_need;
  logic [     1:0] rs_age_r;
  logic [IB_W-1:0] rs_ib_fl;
  logic [IB_W-1:0] rs_ib_ce;

  assign pgb_need = rs_span.two_pages && !(rs_pg0.ok && rs_pg1.ok) && !rs_span.misal &&
                    !rs_snap.empty && !rs_snap.elem;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_age_r <= '0;
    end else if (!rs_ready || r1_load || rs_back || rs_killed) begin
      rs_age_r <= '0;
    end else if (rs_age_r != 2'd3) begin
      rs_age_r <= rs_age_r + 1'b1;
    end
  end

  pip_lsu_pgb u_pgb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_en    (rs_ready),
      .i_s_lo  (rs_span.s_lo),
      .i_eew   (rs_snap.eew),
      .i_nf    (rs_snap.nf),
      .i_vstart(rs_snap.vstart),
      .o_fl    (rs_ib_fl),
      .o_ce    (rs_ib_ce)
  );

  always_comb begin
    rs_has = 1'b0;
    rs_flo = IB_W'(rs_snap.vstart);
    rs_fhi = IB_W'(rs_snap.evl);
    if (rs_snap.empty || rs_snap.elem) begin
      rs_has = 1'b0;
    end else if (rs_span.misal) begin
      rs_has = 1'b1;
    end else if (!rs_pg0.ok) begin
      rs_has = 1'b1;
      if (rs_span.two_pages && rs_pg1.ok) rs_fhi = rs_ib_ce;
    end else if (rs_span.two_pages && !rs_pg1.ok) begin
      rs_has = 1'b1;
      rs_flo = rs_ib_fl;
    end
  end

  assign rs_elem = rs_snap.elem && !rs_snap.empty;
  assign rs_ix = rs_snap.ix && !rs_snap.empty;
  assign rs_simple = !rs_elem && (rs_snap.vm || !rs_has);
  // An indexed access starts its check walk once every older instruction has been issued.
  assign rs_fire = (rs_r == RS_IDLE) && rs_ready && !(rs_elem && chk_busy) && (!rs_ix || ix_go) &&
                   (!pgb_need || (rs_age_r == 2'd3));
  assign o_chk_valid = rs_fire;
  assign o_chk_idx = rs_idx;
  assign o_chk_sel = rs_oh_r;

  // Masked scan state
  logic [IB_W-1:0] mk_flo_r;
  logic [IB_W-1:0] mk_fhi_r;
  logic [VLEN-1:0] mk_vec_r;
  logic [ K_W-1:0] mk_cnt;
  logic            mk_zero;
  logic            mk_go;

  // Every older instruction has retired when all older ones are committed, the oldest IB entry
  // waits (it is this one) and the scoreboard is empty; the condition must hold in two
  // consecutive cycles, which covers the cycle in which an older entry moves from the IB to
  // the scoreboard. A kill of the entry in the second cycle takes the state machine to idle.
  logic            mk_cond;
  logic            mk_cond_r;

  assign mk_cond = ((rs_r == RS_WAIT) || (rs_r == RS_ELEM)) && (i_cn == rs_snap.tag) &&
                   i_ib_wait && i_sb_empty;
  assign mk_go = mk_cond && mk_cond_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mk_cond_r <= 1'b0;
    else mk_cond_r <= mk_cond && !rs_killed;
  end

  // Every older instruction has left the IB (issued, so every older writer of the index group
  // is in the scoreboard, where the index reader's readiness query sees it) when all older ones
  // are committed and the oldest IB entry waits (it is this one); two consecutive cycles, as
  // above, cover the cycle in which the last older entry moves into the scheduler's issue
  // buffer before its scoreboard entry is loaded.
  logic ib_cond;
  logic ib_cond_r;

  assign ib_cond = (rs_r == RS_IDLE) && rs_ready && rs_ix && (i_cn == rs_snap.tag) && i_ib_wait;
  assign ix_go   = ib_cond && ib_cond_r && i_ix.ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ib_cond_r <= 1'b0;
    else ib_cond_r <= ib_cond && !rs_killed;
  end

  // The check walk's result (its registers hold it until the next walk) resolves an indexed
  // access only once its index stream is idle: after a trap element the stream goes on until
  // every index word of [vstart, evl) was reported written, which the load access walk reads.
  assign elem_go = (chk_done || chk_held_r) && (!rs_snap.ix || i_ix.ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chk_held_r <= 1'b0;
    else chk_held_r <= (rs_r == RS_ELEM) && !rs_killed && !elem_go && (chk_done || chk_held_r);
  end

  pip_lzc #(
      .WIDTH   (VLEN),
      .TRAILING(1'b1)
  ) u_mk_lzc (
      .i_data (mk_vec_r),
      .o_count(mk_cnt),
      .o_zero (mk_zero)
  );

  // The range mask is loaded in every waiting cycle after one with the condition, so in the
  // cycle of mk_go as well (registered enable); v0 is final from then on.
  always_ff @(posedge i_clk) begin
    if ((rs_r == RS_IDLE) && rs_fire && !rs_simple && !rs_elem) begin
      mk_flo_r <= rs_flo;
      mk_fhi_r <= rs_fhi;
    end
    if ((rs_r == RS_WAIT) && mk_cond_r) begin
      for (int unsigned i = 0; i < VLEN; i++) begin
        mk_vec_r[i] <= i_v0[i] && (IB_W'(i) >= mk_flo_r) && (IB_W'(i) < mk_fhi_r);
      end
    end
  end

  // R1 register: resolution of one instruction, before the tval add. Its fields are loaded in
  // every cycle with an entry at the pointer (a registered enable) and used in the cycle after
  // r1_load only.
  logic                 r1_valid_r;
  liq_idx_t             r1_idx_r;
  pip_tag_t             r1_tag_r;
  logic                 r1_trap_r;
  logic                 r1_trim_r;
  logic     [      4:0] r1_cause_r;
  /* verilator lint_off UNUSEDSIGNAL */  // trap element below VLEN: the top bit is not used
  logic     [ IB_W-1:0] r1_k_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [ XLEN-1:0] r1_base_r;  // the base; the trap element's address for element accesses
  logic     [VPN_W-1:0] r1_vpn0_r;  // first page of the span
  logic                 r1_direct_r;
  logic     [      1:0] r1_eew_r;
  logic     [      2:0] r1_nf_r;
  logic                 r1_bnd_r;  // tval is the page boundary (segment across it, page 1)
  logic                 r1_bnd;
  logic                 r1_trap;
  logic     [ IB_W-1:0] r1_k;
  logic     [      4:0] r1_cause;

  function automatic logic [4:0] fault_cause(logic st, fault_kind_e kind);
    case (kind)
      FK_MIS:  return st ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
      FK_PF:   return st ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
      default: return st ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
    endcase
  endfunction

  function automatic fault_kind_e page_kind(logic pf);
    return pf ? FK_PF : FK_AF;
  endfunction

  always_comb begin
    fault_kind_e kind;
    logic        on_p1;
    r1_load = 1'b0;
    r1_trap = 1'b0;
    r1_k    = rs_flo;
    if (rs_fire && rs_simple) begin
      r1_load = 1'b1;
      r1_trap = rs_has;
      r1_k    = rs_flo;
    end else if (rs_r == RS_SCAN2) begin
      r1_load = 1'b1;
      r1_trap = !mk_zero;
      r1_k    = IB_W'(mk_cnt);
    end else if (rs_r == RS_ELEM) begin
      r1_load = elem_go;
      r1_trap = chk_trap;
      r1_k    = IB_W'(chk_k);
    end
    // The segment across the page boundary faults on page 0 when page 0 faults.
    on_p1 = rs_span.two_pages && (rs_pg0.ok || (r1_k >= rs_ib_ce));
    if (rs_span.misal) kind = FK_MIS;
    else if (on_p1) kind = page_kind(rs_pg1.pf);
    else kind = page_kind(rs_pg0.pf);
    r1_cause = (rs_r == RS_ELEM) ? chk_cause : fault_cause(rs_snap.store, kind);
    // A segment whose fields straddle the boundary and which faults on page 1: its first
    // faulting field is the first byte of page 1.
    r1_bnd   = rs_seg && !rs_span.misal && on_p1 && (r1_k < rs_ib_ce) && (rs_r != RS_ELEM);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_r     <= RS_IDLE;
      rs_ptr_r <= '0;
      rs_oh_r  <= LIQ_DEPTH'(1);
      rs_ohw_r <= LIQ_DEPTH'(2);
    end else begin
      case (rs_r)
        RS_IDLE: begin
          if (rs_killed) rs_r <= RS_IDLE;
          else if (rs_fire && rs_elem) rs_r <= RS_ELEM;
          else if (rs_fire && !rs_simple) rs_r <= RS_WAIT;
        end
        RS_WAIT: begin
          if (rs_killed) rs_r <= RS_IDLE;
          else if (mk_go) rs_r <= RS_SCAN1;
        end
        RS_SCAN1: rs_r <= rs_killed ? RS_IDLE : RS_SCAN2;
        RS_ELEM:  if (rs_killed || elem_go) rs_r <= RS_IDLE;
        default:  rs_r <= RS_IDLE;
      endcase
      if (rs_back) begin
        rs_ptr_r <= i_new_tail;
        rs_oh_r  <= LIQ_DEPTH'(1) << i_new_tail[LIQ_W-1:0];
        rs_ohw_r <= LIQ_DEPTH'(1) << liq_idx_t'(i_new_tail[LIQ_W-1:0] + 1'b1);
      end else if (r1_load && !rs_killed) begin
        rs_ptr_r <= rs_ptr_r + 1'b1;
        rs_oh_r  <= {rs_oh_r[LIQ_DEPTH-2:0], rs_oh_r[LIQ_DEPTH-1]};
        rs_ohw_r <= {rs_ohw_r[LIQ_DEPTH-2:0], rs_ohw_r[LIQ_DEPTH-1]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= r1_load && !rs_killed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rs_ptr_r != i_tail) begin
      r1_idx_r    <= rs_idx;
      r1_tag_r    <= rs_snap.tag;
      r1_trap_r   <= r1_trap;
      // Fault-only-first: a trap element k > 0 trims vl to k instead of trapping.
      r1_trim_r   <= r1_trap && rs_snap.fof && (r1_k != '0);
      r1_cause_r  <= r1_cause;
      r1_k_r      <= r1_k;
      r1_base_r   <= (rs_r == RS_ELEM) ? chk_tval : rs_base;
      r1_vpn0_r   <= rs_vpn0;
      r1_direct_r <= rs_r == RS_ELEM;
      r1_eew_r    <= rs_snap.eew;
      r1_nf_r     <= rs_snap.nf;
      r1_bnd_r    <= r1_bnd;
    end
  end

  // Resolved vl (LIQ): the trap element, or evl
  assign o_rvl_valid = r1_load;
  assign o_rvl_idx   = rs_idx;
  assign o_rvl       = r1_trap ? pip_vl_t'(r1_k) : rs_snap.evl;

  // ---------------------------------------------------------------------------------------
  // Check walk of element accesses (start registered there) and its index walk
  // ---------------------------------------------------------------------------------------
  pip_lsu_chk u_chk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (rs_fire && rs_elem),
      .i_idx       (rs_idx),
      .i_snap      (rs_snap),
      .i_v0_final  (mk_go),
      .i_v0        (i_v0),
      .i_kill_vec  (i_kill_vec),
      .i_ix_valid  (i_ix.valid),
      .i_ix_index  (i_ix.index),
      .o_ix_take   (o_ix.take),
      .o_ix_stop   (o_ix.stop),
      .o_done      (chk_done),
      .o_trap      (chk_trap),
      .o_k         (chk_k),
      .o_cause     (chk_cause),
      .o_tval      (chk_tval),
      .o_busy      (chk_busy),
      .o_xreq_valid(o_xreq_valid),
      .o_xreq_vpn  (o_xreq_vpn),
      .o_xreq_store(o_xreq_store),
      .o_xreq_priv (o_xreq_priv),
      .o_xreq_idx  (o_xreq_idx),
      .i_xreq_take (i_xreq_take),
      .i_xrsp_valid(i_xrsp_valid),
      .i_xrsp      (i_xrsp)
  );

  // Index walk [vstart, evl) of the index group: started in the cycle after the resolution step,
  // with the check walk, from registers loaded while the resolution step is idle.
  logic     ix_start_r;
  lsu_ixw_t ix_walk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ix_start_r <= 1'b0;
    else ix_start_r <= rs_fire && rs_ix && !rs_killed;
  end

  always_ff @(posedge i_clk) begin
    if (rs_r == RS_IDLE) begin
      ix_walk_r.idx    <= rs_idx;
      ix_walk_r.ix_reg <= rs_snap.ix_reg;
      ix_walk_r.ix_eew <= rs_snap.ix_eew;
      ix_walk_r.first  <= rs_snap.vstart;
      ix_walk_r.fin    <= rs_snap.evl;
    end
  end

  assign o_ix.start = ix_start_r;
  assign o_ix.walk  = ix_walk_r;

  // Resolution output register (tval = base + ((k * nf) << eew), or the page boundary)
  logic       mres_valid_r;
  pip_resol_t mres_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mres_valid_r <= 1'b0;
    end else begin
      mres_valid_r <= r1_valid_r && !i_kill_vec[r1_idx_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (r1_valid_r) begin
      mres_r.tag <= r1_tag_r;
      if (r1_trim_r) mres_r.kind <= RESOL_TRIM;
      else if (r1_trap_r) mres_r.kind <= RESOL_TRAP;
      else mres_r.kind <= RESOL_OK;
      mres_r.cause <= (r1_trap_r && !r1_trim_r) ? r1_cause_r : '0;
      if (!r1_trap_r || r1_trim_r) mres_r.tval <= '0;
      else if (r1_direct_r) mres_r.tval <= r1_base_r;
      else if (r1_bnd_r) mres_r.tval <= {r1_vpn0_r + 1'b1, PAGE_OFS_W'(0)};
      else mres_r.tval <= r1_base_r + (XLEN'(nf_mul(IMG_W'(r1_k_r), r1_nf_r)) << r1_eew_r);
      mres_r.elem <= r1_trap_r ? pip_vl_t'(r1_k_r) : '0;
    end
  end

  assign o_mres_valid = mres_valid_r;
  assign o_mres       = mres_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_mfe_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mfe_valid |-> mdec.legal && (mdec.unit == UNIT_LSU) &&
                    ((mdec.mem_mop != MOP_UNIT) ||
                     ((mdec.mem_mop == MOP_UNIT) &&
                      ((mdec.mem_umop == UMOP_UNIT) || (mdec.mem_umop == UMOP_WHOLE) ||
                       (mdec.mem_umop == UMOP_MASK) ||
                       ((mdec.mem_umop == UMOP_FOF) && !mdec.mem_store)))))
  else $error("pip_lsu_fe: offered entry is not an access type the LSU builds");

  a_mfe_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mfe_valid && !o_mfe_ready) |=> (i_mfe_valid && $stable(
      i_mfe_tag
  )) || i_kill_valid)
  else $error("pip_lsu_fe: offered entry withdrawn or changed without a handshake");

  a_ptr_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) liq_dist(
      rs_ptr_r, i_head
  ) <= liq_dist(
      i_tail, i_head
  ))
  else $error("pip_lsu_fe: resolution pointer ahead of the tail");

  a_ptr_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rs_oh_r == (LIQ_DEPTH'(1) << rs_idx)) &&
    (rs_ohw_r == (LIQ_DEPTH'(1) << liq_idx_t'(rs_idx + 1'b1))))
  else $error("pip_lsu_fe: one-hot copies of the resolution index differ from the pointer");

  a_ptr_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kill |-> (rs_back == (liq_dist(
      rs_ptr_r, i_head
  ) > liq_dist(
      i_new_tail, i_head
  ))))
  else $error("pip_lsu_fe: resolution pointer rewind differs from the new tail");

  a_span_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_span_valid |-> i_valid[o_span_idx] && !i_spanned[o_span_idx])
  else $error("pip_lsu_fe: span step of an entry that is not waiting for its span");

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {rs_r, i_mfe_valid, i_kill_valid}
  ))
  else $error("pip_lsu_fe: control state unknown");
`endif

endmodule
