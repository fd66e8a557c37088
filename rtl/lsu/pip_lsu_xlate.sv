// pip_lsu_xlate: the translation port. The page walk goes through the LIQ in order from the
// span step: a span access that is neither empty nor misaligned requests page 0 and, if its
// span crosses a page, page 1; element accesses are passed (their walkers translate). The
// element walkers' requests (i_ew_req_*: check walk, load and store access walks) share the
// request register with the page walk, in fixed priority XW_ST, XW_LD, XW_CHK, page walk; a
// request of an entry killed in the same cycle is not taken. The request register drives
// o_xreq_* and is held until i_xreq_ready. A request is loaded only while fewer than
// XLATE_OUTSTANDING requests are loaded or accepted without response, so at most that many are
// outstanding. The tracker (XLATE_OUTSTANDING entries: requester, LIQ index, page, killed)
// pairs each response (in request order, never back-pressured) with its requester: the page
// walk writes the LIQ in the response cycle (o_pg_*), a walker gets o_ew_rsp_valid; responses
// of killed entries are dropped. Latency: a spanned entry loads the request register in the
// next cycle; a walker's request is taken (o_ew_req_take) in the cycle it is raised.
module pip_lsu_xlate
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Translation port
    output logic                      o_xreq_valid,
    input  logic                      i_xreq_ready,
    output logic      [    VPN_W-1:0] o_xreq_vpn,
    output logic                      o_xreq_store,
    output logic      [          1:0] o_xreq_priv,
    input  logic                      i_xrsp_valid,
    input  logic      [    PPN_W-1:0] i_xrsp_ppn,
    input  logic                      i_xrsp_page_fault,
    input  logic                      i_xrsp_access_fault,
    input  logic                      i_xrsp_idempotent,
    input  logic                      i_xrsp_cacheable,
    // LIQ: translation results
    output logic                      o_pg_valid,
    output liq_idx_t                  o_pg_idx,
    output logic                      o_pg_sel,
    output lsu_page_t                 o_pg,
    // Element walkers' requests and responses (index XW_*)
    input  logic                      i_ew_req_valid     [      NXW],
    input  logic      [    VPN_W-1:0] i_ew_req_vpn       [      NXW],
    input  logic                      i_ew_req_store     [      NXW],
    input  logic      [          1:0] i_ew_req_priv      [      NXW],
    input  liq_idx_t                  i_ew_req_idx       [      NXW],
    output logic                      o_ew_req_take      [      NXW],
    output logic                      o_ew_rsp_valid     [      NXW],
    // LIQ state
    input  lsu_snap_t                 i_snap             [LIQ_DEPTH],
    input  lsu_span_t                 i_span             [LIQ_DEPTH],
    input  logic      [LIQ_DEPTH-1:0] i_valid,
    input  logic      [LIQ_DEPTH-1:0] i_spanned,
    input  liq_ptr_t                  i_head,
    input  liq_ptr_t                  i_tail,
    input  logic                      i_kill,
    input  logic      [LIQ_DEPTH-1:0] i_kill_vec,
    input  liq_ptr_t                  i_new_tail,
    // Status
    output logic                      o_busy
);

  localparam int unsigned XO = XLATE_OUTSTANDING;
  localparam int unsigned XO_W = (XO > 1) ? $clog2(XO) : 1;
  localparam int unsigned XC_W = $clog2(XO + 1);
  localparam int unsigned XS_W = $clog2(NXW + 1);  // requester: walker index, or NXW (page walk)
  localparam logic [XS_W-1:0] SRC_PAGE = XS_W'(NXW);

  if (XO < 1) begin : gen_xo_check
    $error("pip_lsu_xlate: XLATE_OUTSTANDING must be at least 1");
  end

  // ---------------------------------------------------------------------------------------
  // Request walk
  // ---------------------------------------------------------------------------------------
  liq_ptr_t              xq_ptr_r;
  logic                  xq_page_r;
  liq_idx_t              xq_idx;
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_snap_t             xq_snap;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_span_t             xq_span;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  xq_here;
  logic                  xq_noreq;
  logic                  xq_last;
  logic                  xq_load;
  logic                  xq_skip;
  logic                  rq_free;
  logic      [  NXW-1:0] ew_ok;
  logic                  ew_any;
  logic      [ XS_W-1:0] ew_sel;
  logic                  ew_load;

  // Request register
  logic                  rq_valid_r;
  logic      [VPN_W-1:0] rq_vpn_r;
  logic                  rq_store_r;
  logic      [      1:0] rq_priv_r;
  liq_idx_t              rq_idx_r;
  logic                  rq_page_r;
  logic      [ XS_W-1:0] rq_src_r;
  logic                  rq_killed_r;
  logic                  rq_fire;

  // Tracker
  liq_idx_t              tk_idx_r    [XO];
  logic      [   XO-1:0] tk_page_r;
  logic      [ XS_W-1:0] tk_src_r    [XO];
  logic      [   XO-1:0] tk_killed_r;
  logic      [ XO_W-1:0] tk_wr_r;
  logic      [ XO_W-1:0] tk_rd_r;
  logic      [ XC_W-1:0] tk_cnt_r;
  logic      [   XC_W:0] reserved;

  assign xq_idx = xq_ptr_r[LIQ_W-1:0];
  assign xq_snap = i_snap[xq_idx];
  assign xq_span = i_span[xq_idx];
  assign xq_here  = (xq_ptr_r != i_tail) && i_valid[xq_idx] && i_spanned[xq_idx] &&
                    !i_kill_vec[xq_idx];
  assign xq_noreq = xq_snap.empty || xq_span.misal || xq_snap.elem;
  assign xq_last = xq_page_r || !xq_span.two_pages;
  assign rq_fire = rq_valid_r && i_xreq_ready;
  assign reserved = (XC_W + 1)'(tk_cnt_r) + (XC_W + 1)'(rq_valid_r);
  assign xq_skip = xq_here && xq_noreq;
  // Invariant: accepted-without-response plus the request register never exceed XO, so the
  // register always finds a tracker entry when the MMU accepts it.
  assign rq_free = (!rq_valid_r || rq_fire) && (reserved < (XC_W + 1)'(XO));
  assign xq_load = xq_here && !xq_noreq && rq_free && !ew_any;

  // Element walkers: the highest-numbered requester wins (XW_ST, XW_LD, XW_CHK).
  always_comb begin
    ew_any = 1'b0;
    ew_sel = '0;
    for (int unsigned w = 0; w < NXW; w++) begin
      ew_ok[w] = i_ew_req_valid[w] && !i_kill_vec[i_ew_req_idx[w]];
      if (ew_ok[w]) begin
        ew_any = 1'b1;
        ew_sel = XS_W'(w);
      end
    end
    for (int unsigned w = 0; w < NXW; w++) begin
      o_ew_req_take[w] = rq_free && ew_any && (ew_sel == XS_W'(w));
    end
  end
  assign ew_load = rq_free && ew_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xq_ptr_r  <= '0;
      xq_page_r <= 1'b0;
    end else if (i_kill && (liq_dist(xq_ptr_r, i_head) >= liq_dist(i_new_tail, i_head))) begin
      xq_ptr_r  <= i_new_tail;
      xq_page_r <= 1'b0;
    end else if (xq_skip || (xq_load && xq_last)) begin
      xq_ptr_r  <= xq_ptr_r + 1'b1;
      xq_page_r <= 1'b0;
    end else if (xq_load) begin
      xq_page_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_valid_r <= 1'b0;
    end else if (xq_load || ew_load) begin
      rq_valid_r <= 1'b1;
    end else if (rq_fire) begin
      rq_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ew_load) begin
      rq_vpn_r   <= i_ew_req_vpn[ew_sel];
      rq_store_r <= i_ew_req_store[ew_sel];
      rq_priv_r  <= i_ew_req_priv[ew_sel];
      rq_idx_r   <= i_ew_req_idx[ew_sel];
      rq_page_r  <= 1'b0;
      rq_src_r   <= ew_sel;
    end else if (xq_load) begin
      rq_vpn_r   <= xq_page_r ? (xq_span.vpn0 + 1'b1) : xq_span.vpn0;
      rq_store_r <= xq_snap.store;
      rq_priv_r  <= xq_snap.priv;
      rq_idx_r   <= xq_idx;
      rq_page_r  <= xq_page_r;
      rq_src_r   <= SRC_PAGE;
    end
  end

  // The killed mark of the request register is control state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_killed_r <= 1'b0;
    end else if (xq_load || ew_load) begin
      rq_killed_r <= 1'b0;
    end else if (rq_valid_r && i_kill_vec[rq_idx_r]) begin
      rq_killed_r <= 1'b1;
    end
  end

  assign o_xreq_valid = rq_valid_r;
  assign o_xreq_vpn   = rq_vpn_r;
  assign o_xreq_store = rq_store_r;
  assign o_xreq_priv  = rq_priv_r;

  // ---------------------------------------------------------------------------------------
  // Tracker of accepted requests
  // ---------------------------------------------------------------------------------------
  logic tk_pop;
  logic tk_live;

  assign tk_pop = i_xrsp_valid && (tk_cnt_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tk_wr_r     <= '0;
      tk_rd_r     <= '0;
      tk_cnt_r    <= '0;
      tk_killed_r <= '0;
    end else begin
      for (int unsigned i = 0; i < XO; i++) begin
        if (i_kill_vec[tk_idx_r[i]]) tk_killed_r[i] <= 1'b1;
      end
      if (rq_fire) begin
        tk_killed_r[tk_wr_r] <= rq_killed_r || i_kill_vec[rq_idx_r];
        tk_wr_r <= (tk_wr_r == XO_W'(XO - 1)) ? '0 : tk_wr_r + 1'b1;
      end
      if (tk_pop) tk_rd_r <= (tk_rd_r == XO_W'(XO - 1)) ? '0 : tk_rd_r + 1'b1;
      tk_cnt_r <= tk_cnt_r + XC_W'(rq_fire) - XC_W'(tk_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rq_fire) begin
      tk_idx_r[tk_wr_r]  <= rq_idx_r;
      tk_page_r[tk_wr_r] <= rq_page_r;
      tk_src_r[tk_wr_r]  <= rq_src_r;
    end
  end

  assign tk_live    = tk_pop && !tk_killed_r[tk_rd_r] && !i_kill_vec[tk_idx_r[tk_rd_r]];
  assign o_pg_valid = tk_live && (tk_src_r[tk_rd_r] == SRC_PAGE);
  always_comb begin
    for (int unsigned w = 0; w < NXW; w++) begin
      o_ew_rsp_valid[w] = tk_live && (tk_src_r[tk_rd_r] == XS_W'(w));
    end
  end
  assign o_pg_idx = tk_idx_r[tk_rd_r];
  assign o_pg_sel = tk_page_r[tk_rd_r];

  always_comb begin
    o_pg.ppn   = i_xrsp_ppn;
    o_pg.pf    = i_xrsp_page_fault;
    o_pg.af    = i_xrsp_access_fault && !i_xrsp_page_fault;
    o_pg.ok    = !i_xrsp_page_fault && !i_xrsp_access_fault;
    o_pg.idem  = i_xrsp_idempotent;
    o_pg.cache = i_xrsp_cacheable;
  end

  assign o_busy = rq_valid_r || (tk_cnt_r != '0);

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_xreq_valid && !i_xreq_ready) |=>
      o_xreq_valid && $stable(
      {o_xreq_vpn, o_xreq_store, o_xreq_priv}
  ))
  else $error("pip_lsu_xlate: request changed while not accepted");

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tk_cnt_r <= XC_W'(XO))
  else $error("pip_lsu_xlate: more than XLATE_OUTSTANDING requests outstanding");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rq_fire |-> (tk_cnt_r < XC_W'(XO)) || tk_pop)
  else $error("pip_lsu_xlate: tracker overflow");

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xrsp_valid |-> (tk_cnt_r != '0))
  else $error("pip_lsu_xlate: translation response with none outstanding");

  a_ew_take_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_ew_req_take[XW_ST], o_ew_req_take[XW_LD], o_ew_req_take[XW_CHK], xq_load}
  ))
  else $error("pip_lsu_xlate: more than one request loaded in a cycle");

  a_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved <= (XC_W + 1)'(XO))
  else $error("pip_lsu_xlate: requests loaded or outstanding exceed XLATE_OUTSTANDING");

  // Live requests of each element walker (not marked killed) in the request register and the
  // tracker: at most one, the one that walker awaits (a stopped walker drains it before it
  // starts again; a killed walker's requests are marked and their responses dropped).
  logic [XC_W:0] ew_live[NXW];

  always_comb begin
    for (int unsigned w = 0; w < NXW; w++) begin
      ew_live[w] = (XC_W + 1)'(rq_valid_r && !rq_killed_r && (rq_src_r == XS_W'(w)));
      for (int unsigned i = 0; i < XO; i++) begin
        int unsigned ofs;
        ofs = (i >= int'(tk_rd_r)) ? i - int'(tk_rd_r) : i + XO - int'(tk_rd_r);
        if ((ofs < int'(tk_cnt_r)) && !tk_killed_r[i] && (tk_src_r[i] == XS_W'(w))) begin
          ew_live[w] = ew_live[w] + 1'b1;
        end
      end
    end
  end

  for (genvar w = 0; w < NXW; w++) begin : gen_ew_live
    a_ew_one_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ew_live[w] <= (XC_W + 1)'(1))
    else $error("pip_lsu_xlate: more than one live translation request of an element walker");
  end

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_xreq_ready, i_xrsp_valid, ew_ok}
  ))
  else $error("pip_lsu_xlate: translation port control unknown");
`endif

endmodule
