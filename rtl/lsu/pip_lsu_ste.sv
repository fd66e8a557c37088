// pip_lsu_ste: element store path. Issued element stores with a body (i_push) enter a 4-entry
// queue. Store access walk: for the store at the queue head, the address generator
// (pip_lsu_eag, translation requester XW_ST) walks the body [vstart, vl) of the issued vl,
// translating each page again after commit; it runs ahead of the data.
// Element splitter (one element per cycle, in element order): takes the element's address from
// the generator and its data from the store data-queue head EG of pip_lsu_st (i_sd_*, popped
// with the EG's last body element). Active = vm or the element's v0 bit (read after the data's
// hazard check, so final). An active element makes one W beat (its bytes rotated from offset
// (i << eew) mod DB to the lane offset pa mod DB, WSTRB = its bytes there; o_w_push, only while
// i_w_ready); every element makes one element record (o_er_*, a 4-entry queue) for the write
// path, which issues one narrow AW per active element and none for an inactive one.
// An indexed store starts its walk when the index reader is idle and takes its indices from it
// (owner XW_ST).
module pip_lsu_ste
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Issued element stores with a body
    input  logic                        i_push,
    input  liq_idx_t                    i_push_idx,
    input  pip_vl_t                     i_push_vstart,
    input  pip_vl_t                     i_push_vl,
    input  logic                        i_push_vm,
    output logic                        o_full,
    // LIQ state
    input  lsu_snap_t                   i_snap       [LIQ_DEPTH],
    input  logic       [ LIQ_DEPTH-1:0] i_kill_vec,
    input  logic       [      VLEN-1:0] i_v0,
    // Index reader (owner XW_ST)
    output lsu_ixreq_t                  o_ix,
    input  lsu_ixrsp_t                  i_ix,
    // Store data-queue head (pip_lsu_st)
    input  logic                        i_sd_valid,
    input  pip_eg_t                     i_sd_data,
    /* verilator lint_off UNUSEDSIGNAL */  // checked by an assertion only
    input  logic       [      EG_W-2:0] i_sd_j,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_sd_pop,
    // W beats into the W queue of pip_lsu_st
    input  logic                        i_w_ready,
    output logic                        o_w_push,
    output logic       [AXI_DATA_W-1:0] o_w_data,
    output logic       [AXI_STRB_W-1:0] o_w_strb,
    // Element records to the write path
    output logic                        o_er_valid,
    output lsu_ewr_t                    o_er,
    input  logic                        i_er_pop,
    // Translation requests of the store access walk
    output logic                        o_xreq_valid,
    output logic       [     VPN_W-1:0] o_xreq_vpn,
    output logic                        o_xreq_store,
    output logic       [           1:0] o_xreq_priv,
    output liq_idx_t                    o_xreq_idx,
    input  logic                        i_xreq_take,
    input  logic                        i_xrsp_valid,
    input  lsu_page_t                   i_xrsp,
    // Status
    output logic                        o_busy
);

  localparam int unsigned QD = 4;
  localparam int unsigned ERD = 4;
  localparam int unsigned DB = DLEN_BYTES;

  typedef struct packed {
    liq_idx_t idx;
    pip_vl_t  vstart;
    pip_vl_t  vl;
    logic     vm;
  } eq_t;

  // ---------------------------------------------------------------------------------------
  // Queue of issued element stores
  // ---------------------------------------------------------------------------------------
  eq_t                     q_in;
  eq_t                     q_head;
  logic                    q_valid;
  logic                    q_pop;
  logic [$clog2(QD+1)-1:0] unused_q_cnt;
  logic                    q_empty;
  logic                    unused_q_ready;

  assign q_in.idx    = i_push_idx;
  assign q_in.vstart = i_push_vstart;
  assign q_in.vl     = i_push_vl;
  assign q_in.vm     = i_push_vm;

  pip_fifo #(
      .DEPTH     (QD),
      .T         (eq_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_push),
      .o_push_ready(unused_q_ready),
      .i_push_data (q_in),
      .o_pop_valid (q_valid),
      .i_pop_ready (q_pop),
      .o_pop_data  (q_head),
      .o_count     (unused_q_cnt),
      .o_full      (o_full),
      .o_empty     (q_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Store access walk
  // ---------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_snap_t h_sn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      run_r;
  logic      start;
  logic      ix_take;
  logic      eag_busy;
  logic      ev;
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: the virtual address is not used here
  lsu_elem_t el;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      e_take;

  assign h_sn             = i_snap[q_head.idx];
  assign start            = q_valid && !run_r && !eag_busy && (!h_sn.ix || i_ix.ready);

  assign o_ix.start       = start && h_sn.ix;
  assign o_ix.stop        = 1'b0;
  assign o_ix.take        = ix_take;
  assign o_ix.walk.idx    = q_head.idx;
  assign o_ix.walk.ix_reg = h_sn.ix_reg;
  assign o_ix.walk.ix_eew = h_sn.ix_eew;
  assign o_ix.walk.first  = q_head.vstart;
  assign o_ix.walk.fin    = q_head.vl;

  pip_lsu_eag u_eag (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (start),
      .i_ix        (h_sn.ix),
      .i_base      (h_sn.base),
      .i_stride    (h_sn.stride),
      .i_first     (q_head.vstart),
      .i_end       (q_head.vl),
      .i_eew       (h_sn.eew),
      .i_store     (1'b1),
      .i_priv      (h_sn.priv),
      .i_idx       (q_head.idx),
      .i_stop      (1'b0),
      .i_kill_vec  (i_kill_vec),
      .o_busy      (eag_busy),
      .i_ix_valid  (i_ix.valid),
      .i_ix_index  (i_ix.index),
      .o_ix_take   (ix_take),
      .o_valid     (ev),
      .o_elem      (el),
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else if (e_take && el.last) begin
      run_r <= 1'b0;
    end else if (start) begin
      run_r <= 1'b1;
    end
  end

  assign q_pop = e_take && el.last;

  // ---------------------------------------------------------------------------------------
  // Element splitter
  // ---------------------------------------------------------------------------------------
  logic                  active;
  logic                  er_full;
  logic     [ LG_DB-1:0] egofs;
  logic     [ LG_DB-1:0] nxt;
  logic     [ LG_DB-1:0] rot;
  /* verilator lint_off UNUSEDSIGNAL */  // the low half of the doubled word is not used
  logic     [2*DLEN-1:0] twice;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    DB-1:0] emask;
  lsu_ewr_t              er_in;

  assign active = q_head.vm || i_v0[ELEM_W'(el.i)];
  assign e_take = run_r && ev && i_sd_valid && (!active || i_w_ready) && !er_full;
  assign egofs  = LG_DB'(el.i << h_sn.eew);
  assign nxt    = LG_DB'((el.i + 1'b1) << h_sn.eew);
  // The EG's last body element pops it: the next element starts a new EG, or this is the last.
  assign o_sd_pop = e_take && ((nxt == '0) || el.last);

  // Data rotated left by (pa - egofs) mod DB bytes: byte egofs lands on lane pa mod DB.
  assign rot    = el.pa[LG_DB-1:0] - egofs;
  assign twice  = {DLEN'(i_sd_data), DLEN'(i_sd_data)} << {rot, 3'b000};
  assign emask  = DB'(((1 << (1 << h_sn.eew)) - 1) << el.pa[LG_DB-1:0]);

  assign o_w_push = e_take && active;
  assign o_w_data = twice[2*DLEN-1:DLEN];
  assign o_w_strb = emask;

  always_comb begin
    er_in.pa     = el.pa;
    er_in.eew    = h_sn.eew;
    er_in.active = active;
    er_in.last   = el.last;
    er_in.idem   = el.pg.idem;
    er_in.cache  = el.pg.cache;
  end

  logic [$clog2(ERD+1)-1:0] unused_er_cnt;
  logic                     er_empty;
  logic                     unused_er_ready;

  pip_fifo #(
      .DEPTH     (ERD),
      .T         (lsu_ewr_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_er (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(e_take),
      .o_push_ready(unused_er_ready),
      .i_push_data (er_in),
      .o_pop_valid (o_er_valid),
      .i_pop_ready (i_er_pop),
      .o_pop_data  (o_er),
      .o_count     (unused_er_cnt),
      .o_full      (er_full),
      .o_empty     (er_empty)
  );

  assign o_busy = !q_empty || !er_empty || eag_busy;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_active_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (e_take && active) |-> !el.misal && el.pg.ok)
  else $error("pip_lsu_ste: active store element on a page that is not ok after commit");

  a_sd_eg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    e_take |-> (i_sd_j == (EG_W - 1)'((IMG_W'(el.i) << h_sn.eew) >> LG_DB)))
  else $error("pip_lsu_ste: element paired with the data of another EG");

  a_elem_in_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run_r && ev) |-> (el.i >= q_head.vstart) && (el.i < q_head.vl))
  else $error("pip_lsu_ste: element outside the body of the store");

  a_push_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (i_push_vstart < i_push_vl))
  else $error("pip_lsu_ste: element store without a body");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {run_r, q_valid, ev, i_sd_valid, i_w_ready}
  ))
  else $error("pip_lsu_ste: control state unknown");
`endif

endmodule
