// pip_lsu_stp: store path of the LSU. The store data path (pip_lsu_st: EG stepper, store data
// reads, span store aligner, W queue), the element store path (pip_lsu_ste: store access walk and
// element splitter of element stores) and the write path (pip_lsu_wr: bursts and element
// writes, AW/W/B, write table, store completion). Issued stores (i_push) enter pip_lsu_st and
// pip_lsu_wr, element stores with a body also pip_lsu_ste; o_full is their queues' state.
// LIQ events: writes issued (o_inc_*), acknowledged (o_dec_*), write walk done (o_walk_*).
// Store completions leave on o_cpl_* (taken by i_cpl_take), bus errors on o_err_*. Latencies and
// handshakes are those of the instantiated units.
module pip_lsu_stp
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Issued stores
    input  logic                           i_push,
    input  liq_idx_t                       i_push_idx,
    input  pip_iss_t                       i_push_iss,
    output logic                           o_full,
    // LIQ state and events
    input  lsu_snap_t                      i_snap       [LIQ_DEPTH],
    input  lsu_span_t                      i_span       [LIQ_DEPTH],
    input  lsu_page_t                      i_page       [LIQ_DEPTH][2],
    input  logic          [ LIQ_DEPTH-1:0] i_dep_clear,
    input  logic          [ LIQ_DEPTH-1:0] i_walk_done,
    input  logic          [ LIQ_DEPTH-1:0] i_kill_vec,
    output logic                           o_inc_valid,
    output liq_idx_t                       o_inc_idx,
    output logic                           o_dec_valid,
    output liq_idx_t                       o_dec_idx,
    output logic                           o_walk_valid,
    output liq_idx_t                       o_walk_idx,
    // Hazard check and VRF read of store data, v0
    output pip_hz_req_t                    o_hz_req,
    input  logic                           i_hz_ok,
    output pip_vrf_rreq_t                  o_rreq,
    input  logic                           i_rgnt,
    input  pip_vrf_rrsp_t                  i_rrsp,
    input  logic          [      VLEN-1:0] i_v0,
    // Index reader (owner XW_ST)
    output lsu_ixreq_t                     o_ix,
    input  lsu_ixrsp_t                     i_ix,
    // Translation requests of the store access walk
    output logic                           o_xreq_valid,
    output logic          [     VPN_W-1:0] o_xreq_vpn,
    output logic                           o_xreq_store,
    output logic          [           1:0] o_xreq_priv,
    output liq_idx_t                       o_xreq_idx,
    input  logic                           i_xreq_take,
    input  logic                           i_xrsp_valid,
    input  lsu_page_t                      i_xrsp,
    // AXI4 master: write address, write data, write response
    output logic                           o_axi_awvalid,
    input  logic                           i_axi_awready,
    output logic          [  AXI_ID_W-1:0] o_axi_awid,
    output logic          [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic          [           7:0] o_axi_awlen,
    output logic          [           2:0] o_axi_awsize,
    output logic          [           1:0] o_axi_awburst,
    output logic                           o_axi_awlock,
    output logic          [           3:0] o_axi_awcache,
    output logic          [           2:0] o_axi_awprot,
    output logic          [           3:0] o_axi_awqos,
    output logic                           o_axi_wvalid,
    input  logic                           i_axi_wready,
    output logic          [AXI_DATA_W-1:0] o_axi_wdata,
    output logic          [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                           o_axi_wlast,
    input  logic                           i_axi_bvalid,
    output logic                           o_axi_bready,
    input  logic          [  AXI_ID_W-1:0] i_axi_bid,
    input  logic          [           1:0] i_axi_bresp,
    // Store completion and bus-error event
    output logic                           o_cpl_valid,
    output pip_sbid_t                      o_cpl_sb,
    output liq_idx_t                       o_cpl_idx,
    input  logic                           i_cpl_take,
    output logic                           o_err_valid,
    output lsu_berr_t                      o_err,
    // Status
    output logic                           o_busy
);

  logic                      st_full;
  logic                      ste_full;
  logic                      wr_full;
  logic                      ste_push;
  logic                      w_valid;
  logic                      w_pop;
  logic     [AXI_DATA_W-1:0] w_data;
  logic     [AXI_STRB_W-1:0] w_strb;
  logic                      sd_valid;
  pip_eg_t                   sd_data;
  logic     [      EG_W-2:0] sd_j;
  logic                      sd_pop;
  logic                      ew_ready;
  logic                      ew_push;
  logic     [AXI_DATA_W-1:0] ew_data;
  logic     [AXI_STRB_W-1:0] ew_strb;
  logic                      er_valid;
  lsu_ewr_t                  er;
  logic                      er_pop;
  logic                      ste_busy;
  logic                      wr_busy;

  assign ste_push = i_push && i_snap[i_push_idx].elem && (i_push_iss.vstart < i_push_iss.vl);

  pip_lsu_st u_st (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (i_push),
      .i_push_idx(i_push_idx),
      .i_push_iss(i_push_iss),
      .o_full    (st_full),
      .i_snap    (i_snap),
      .i_span    (i_span),
      .o_hz_req  (o_hz_req),
      .i_hz_ok   (i_hz_ok),
      .o_rreq    (o_rreq),
      .i_rgnt    (i_rgnt),
      .i_rrsp    (i_rrsp),
      .i_v0      (i_v0),
      .o_w_valid (w_valid),
      .i_w_pop   (w_pop),
      .o_w_data  (w_data),
      .o_w_strb  (w_strb),
      .o_sd_valid(sd_valid),
      .o_sd_data (sd_data),
      .o_sd_j    (sd_j),
      .i_sd_pop  (sd_pop),
      .o_ew_ready(ew_ready),
      .i_ew_push (ew_push),
      .i_ew_data (ew_data),
      .i_ew_strb (ew_strb)
  );

  pip_lsu_ste u_ste (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (ste_push),
      .i_push_idx   (i_push_idx),
      .i_push_vstart(i_push_iss.vstart),
      .i_push_vl    (i_push_iss.vl),
      .i_push_vm    (i_push_iss.dec.vm),
      .o_full       (ste_full),
      .i_snap       (i_snap),
      .i_kill_vec   (i_kill_vec),
      .i_v0         (i_v0),
      .i_walk_valid (o_walk_valid),
      .i_walk_idx   (o_walk_idx),
      .o_ix         (o_ix),
      .i_ix         (i_ix),
      .i_sd_valid   (sd_valid),
      .i_sd_data    (sd_data),
      .i_sd_j       (sd_j),
      .o_sd_pop     (sd_pop),
      .i_w_ready    (ew_ready),
      .o_w_push     (ew_push),
      .o_w_data     (ew_data),
      .o_w_strb     (ew_strb),
      .o_er_valid   (er_valid),
      .o_er         (er),
      .i_er_pop     (er_pop),
      .o_xreq_valid (o_xreq_valid),
      .o_xreq_vpn   (o_xreq_vpn),
      .o_xreq_store (o_xreq_store),
      .o_xreq_priv  (o_xreq_priv),
      .o_xreq_idx   (o_xreq_idx),
      .i_xreq_take  (i_xreq_take),
      .i_xrsp_valid (i_xrsp_valid),
      .i_xrsp       (i_xrsp),
      .o_busy       (ste_busy)
  );

  pip_lsu_wr u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_push),
      .i_push_idx   (i_push_idx),
      .i_push_iss   (i_push_iss),
      .o_full       (wr_full),
      .i_snap       (i_snap),
      .i_span       (i_span),
      .i_page       (i_page),
      .i_dep_clear  (i_dep_clear),
      .i_walk_done  (i_walk_done),
      .o_inc_valid  (o_inc_valid),
      .o_inc_idx    (o_inc_idx),
      .o_dec_valid  (o_dec_valid),
      .o_dec_idx    (o_dec_idx),
      .o_walk_valid (o_walk_valid),
      .o_walk_idx   (o_walk_idx),
      .i_w_valid    (w_valid),
      .o_w_pop      (w_pop),
      .i_w_data     (w_data),
      .i_w_strb     (w_strb),
      .i_er_valid   (er_valid),
      .i_er         (er),
      .o_er_pop     (er_pop),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awlock (o_axi_awlock),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot (o_axi_awprot),
      .o_axi_awqos  (o_axi_awqos),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .o_cpl_valid  (o_cpl_valid),
      .o_cpl_sb     (o_cpl_sb),
      .o_cpl_idx    (o_cpl_idx),
      .i_cpl_take   (i_cpl_take),
      .o_err_valid  (o_err_valid),
      .o_err        (o_err),
      .o_busy       (wr_busy)
  );

  assign o_full = st_full || ste_full || wr_full;
  assign o_busy = ste_busy || wr_busy;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("pip_lsu_stp: store issued while the store queues are full");

  a_push_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> i_snap[i_push_idx].store)
  else $error("pip_lsu_stp: a load issued to the store path");
`endif

endmodule
