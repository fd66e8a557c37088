// pip_lsu_ldp: load path of the LSU. The run-ahead read generator (pip_lsu_ar: bursts of span
// loads, the load access walk of element loads), the read table (pip_lsu_rt, one ARID per
// entry), the read data buffer (pip_lsu_rdb, a slot reserved per beat or element), the beat
// stream and load aligner (pip_lsu_lda) and the EG stepper and merge (pip_lsu_ld). Issued loads
// (i_push) enter pip_lsu_lda and pip_lsu_ld; o_full is their queues' state. o_tok is the load
// result token (combinational; pip_lsu_res registers it); bus errors of loads leave on o_err_*.
// While the bus-error check of a load is in progress (pip_lsu_lda's o_hold_*), that load's last
// op waits in pip_lsu_ld, so a load never completes before its check.
// LIQ events: AR bursts issued (o_inc_*), bursts completed (o_dec_*), AR walk done (o_walk_*),
// load finished (o_done_*). Latencies and handshakes are those of the instantiated units.
module pip_lsu_ldp
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Issued loads
    input  logic                           i_push,
    input  liq_idx_t                       i_push_idx,
    input  pip_iss_t                       i_push_iss,
    output logic                           o_full,
    // LIQ state
    input  lsu_snap_t                      i_snap       [LIQ_DEPTH],
    input  lsu_span_t                      i_span       [LIQ_DEPTH],
    input  lsu_page_t                      i_page       [LIQ_DEPTH][2],
    input  logic          [ LIQ_DEPTH-1:0] i_valid,
    input  logic          [ LIQ_DEPTH-1:0] i_ordered,
    input  logic          [ LIQ_DEPTH-1:0] i_resolved,
    input  logic          [ LIQ_DEPTH-1:0] i_committed,
    input  logic          [ LIQ_DEPTH-1:0] i_dep_clear,
    input  pip_vl_t                        i_res_vl     [LIQ_DEPTH],
    input  pip_sbid_t                      i_sb         [LIQ_DEPTH],
    input  logic          [ LIQ_DEPTH-1:0] i_issued,
    input  liq_ptr_t                       i_head,
    input  liq_ptr_t                       i_tail,
    input  logic                           i_kill,
    input  logic          [ LIQ_DEPTH-1:0] i_kill_vec,
    input  liq_ptr_t                       i_new_tail,
    // LIQ events
    output logic                           o_inc_valid,
    output liq_idx_t                       o_inc_idx,
    output logic                           o_dec_valid,
    output liq_idx_t                       o_dec_idx,
    output logic                           o_walk_valid,
    output liq_idx_t                       o_walk_idx,
    output logic                           o_done_valid,
    output liq_idx_t                       o_done_idx,
    // Hazard check of load EG writes, old-destination reads, v0, scoreboard head
    output pip_hz_req_t                    o_hz_req,
    input  logic                           i_hz_ok,
    output pip_vrf_rreq_t                  o_rreq,
    input  logic                           i_rgnt,
    input  pip_vrf_rrsp_t                  i_rrsp,
    input  logic          [      VLEN-1:0] i_v0,
    input  pip_sbid_t                      i_sb_head,
    // Result token and bus-error event
    input  logic                           i_credit_ok,
    output pip_res_t                       o_tok,
    output logic                           o_err_valid,
    output lsu_berr_t                      o_err,
    // Index reader (owner XW_LD)
    output lsu_ixreq_t                     o_ix,
    input  lsu_ixrsp_t                     i_ix,
    // Translation requests of the load access walk
    output logic                           o_xreq_valid,
    output logic          [     VPN_W-1:0] o_xreq_vpn,
    output logic                           o_xreq_store,
    output logic          [           1:0] o_xreq_priv,
    output liq_idx_t                       o_xreq_idx,
    input  logic                           i_xreq_take,
    input  logic                           i_xrsp_valid,
    input  lsu_page_t                      i_xrsp,
    // AXI4 master: read address and read data
    output logic                           o_axi_arvalid,
    input  logic                           i_axi_arready,
    output logic          [  AXI_ID_W-1:0] o_axi_arid,
    output logic          [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic          [           7:0] o_axi_arlen,
    output logic          [           2:0] o_axi_arsize,
    output logic          [           1:0] o_axi_arburst,
    output logic                           o_axi_arlock,
    output logic          [           3:0] o_axi_arcache,
    output logic          [           2:0] o_axi_arprot,
    output logic          [           3:0] o_axi_arqos,
    input  logic                           i_axi_rvalid,
    output logic                           o_axi_rready,
    input  logic          [  AXI_ID_W-1:0] i_axi_rid,
    input  logic          [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic          [           1:0] i_axi_rresp,
    input  logic                           i_axi_rlast,
    // DFT: read data buffer RAM
    input  logic                           i_scan_en,
    input  logic                           i_mbist_en,
    input  logic                           i_mbist_we,
    input  logic          [     RDB_W-1:0] i_mbist_addr,
    input  logic          [AXI_DATA_W-1:0] i_mbist_wdata,
    output logic          [AXI_DATA_W-1:0] o_mbist_rdata,
    // Status
    output logic                           o_busy
);

  logic                      rt_free_any;
  logic     [      RT_W-1:0] rt_free_id;
  logic                      rt_alloc;
  logic     [      RT_W-1:0] rt_alloc_id;
  liq_idx_t                  rt_alloc_idx;
  rdb_ptr_t                  rt_alloc_first;
  logic     [           3:0] rt_alloc_len;
  logic                      rt_alloc_narrow;
  logic                      rt_alloc_grp;
  logic                      rsv_grp;
  logic                      rdb_head_grp;
  logic     [AXI_ADDR_W-1:0] rt_alloc_pa;
  logic                      rsv_valid;
  logic     [           3:0] rsv_len;
  logic                      rsv_zero;
  logic     [     LG_DB-1:0] rsv_ofs;
  rdb_ptr_t                  rdb_head;
  rdb_ptr_t                  rdb_tail;
  logic                      rdb_wr_valid;
  logic     [     RDB_W-1:0] rdb_wr_slot;
  logic     [AXI_DATA_W-1:0] rdb_wr_data;
  logic     [           1:0] rdb_wr_resp;
  logic                      rdb_head_valid;
  logic                      rdb_pop;
  logic     [AXI_DATA_W-1:0] rdb_rdata;
  logic     [           1:0] rdb_rresp;
  logic                      rdb_rzero;
  logic     [     LG_DB-1:0] rdb_rofs;
  logic                      ar_busy;
  logic                      rt_busy;
  logic                      lda_full;
  logic                      ld_full;
  logic                      eg_valid;
  logic                      eg_pop;
  pip_eg_t                   eg_data;
  logic                      chk_valid;  // a bus-error check of the load of chk_idx runs
  liq_idx_t                  chk_idx;

  pip_lsu_ar u_ar (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_axi_arvalid    (o_axi_arvalid),
      .i_axi_arready    (i_axi_arready),
      .o_axi_arid       (o_axi_arid),
      .o_axi_araddr     (o_axi_araddr),
      .o_axi_arlen      (o_axi_arlen),
      .o_axi_arsize     (o_axi_arsize),
      .o_axi_arburst    (o_axi_arburst),
      .o_axi_arlock     (o_axi_arlock),
      .o_axi_arcache    (o_axi_arcache),
      .o_axi_arprot     (o_axi_arprot),
      .o_axi_arqos      (o_axi_arqos),
      .i_rt_free_any    (rt_free_any),
      .i_rt_free_id     (rt_free_id),
      .o_rt_alloc       (rt_alloc),
      .o_rt_alloc_id    (rt_alloc_id),
      .o_rt_alloc_idx   (rt_alloc_idx),
      .o_rt_alloc_first (rt_alloc_first),
      .o_rt_alloc_len   (rt_alloc_len),
      .o_rt_alloc_narrow(rt_alloc_narrow),
      .o_rt_alloc_grp   (rt_alloc_grp),
      .o_rt_alloc_pa    (rt_alloc_pa),
      .i_rdb_head       (rdb_head),
      .o_rdb_tail       (rdb_tail),
      .o_rsv_valid      (rsv_valid),
      .o_rsv_len        (rsv_len),
      .o_rsv_zero       (rsv_zero),
      .o_rsv_ofs        (rsv_ofs),
      .o_rsv_grp        (rsv_grp),
      .o_inc_valid      (o_inc_valid),
      .o_inc_idx        (o_inc_idx),
      .o_walk_valid     (o_walk_valid),
      .o_walk_idx       (o_walk_idx),
      .i_snap           (i_snap),
      .i_span           (i_span),
      .i_page           (i_page),
      .i_valid          (i_valid),
      .i_ordered        (i_ordered),
      .i_resolved       (i_resolved),
      .i_committed      (i_committed),
      .i_dep_clear      (i_dep_clear),
      .i_res_vl         (i_res_vl),
      .i_sb             (i_sb),
      .i_issued         (i_issued),
      .i_sb_head        (i_sb_head),
      .i_v0             (i_v0),
      .i_head           (i_head),
      .i_tail           (i_tail),
      .i_kill           (i_kill),
      .i_kill_vec       (i_kill_vec),
      .i_new_tail       (i_new_tail),
      .o_ix             (o_ix),
      .i_ix             (i_ix),
      .o_xreq_valid     (o_xreq_valid),
      .o_xreq_vpn       (o_xreq_vpn),
      .o_xreq_store     (o_xreq_store),
      .o_xreq_priv      (o_xreq_priv),
      .o_xreq_idx       (o_xreq_idx),
      .i_xreq_take      (i_xreq_take),
      .i_xrsp_valid     (i_xrsp_valid),
      .i_xrsp           (i_xrsp),
      .o_busy           (ar_busy)
  );

  pip_lsu_rt u_rt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (rt_alloc),
      .i_alloc_id    (rt_alloc_id),
      .i_alloc_idx   (rt_alloc_idx),
      .i_alloc_first (rt_alloc_first),
      .i_alloc_len   (rt_alloc_len),
      .i_alloc_narrow(rt_alloc_narrow),
      .i_alloc_grp   (rt_alloc_grp),
      .i_alloc_pa    (rt_alloc_pa),
      .o_free_any    (rt_free_any),
      .o_free_id     (rt_free_id),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .o_wr_valid    (rdb_wr_valid),
      .o_wr_slot     (rdb_wr_slot),
      .o_wr_data     (rdb_wr_data),
      .o_wr_resp     (rdb_wr_resp),
      .o_dec_valid   (o_dec_valid),
      .o_dec_idx     (o_dec_idx),
      .i_kill_vec    (i_kill_vec),
      .o_busy        (rt_busy)
  );

  pip_lsu_rdb u_rdb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tail       (rdb_tail),
      .i_rsv_valid  (rsv_valid),
      .i_rsv_first  (rdb_tail),
      .i_rsv_len    (rsv_len),
      .i_rsv_zero   (rsv_zero),
      .i_rsv_ofs    (rsv_ofs),
      .i_rsv_grp    (rsv_grp),
      .i_wr_valid   (rdb_wr_valid),
      .i_wr_slot    (rdb_wr_slot),
      .i_wr_data    (rdb_wr_data),
      .i_wr_resp    (rdb_wr_resp),
      .o_head       (rdb_head),
      .o_head_valid (rdb_head_valid),
      .o_head_grp   (rdb_head_grp),
      .i_pop        (rdb_pop),
      .o_rdata      (rdb_rdata),
      .o_rresp      (rdb_rresp),
      .o_rzero      (rdb_rzero),
      .o_rofs       (rdb_rofs),
      .i_scan_en    (i_scan_en),
      .i_mbist_en   (i_mbist_en),
      .i_mbist_we   (i_mbist_we),
      .i_mbist_addr (i_mbist_addr),
      .i_mbist_wdata(i_mbist_wdata),
      .o_mbist_rdata(o_mbist_rdata)
  );

  pip_lsu_lda u_lda (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_push_idx  (i_push_idx),
      .i_push_vl   (i_push_iss.vl),
      .o_full      (lda_full),
      .i_snap      (i_snap),
      .i_span      (i_span),
      .i_page      (i_page),
      .i_head_valid(rdb_head_valid),
      .i_head_grp  (rdb_head_grp),
      .o_pop       (rdb_pop),
      .i_rdata     (rdb_rdata),
      .i_rresp     (rdb_rresp),
      .i_rzero     (rdb_rzero),
      .i_rofs      (rdb_rofs),
      .o_eg_valid  (eg_valid),
      .i_eg_pop    (eg_pop),
      .o_eg_data   (eg_data),
      .i_sb        (i_sb),
      .i_sb_head   (i_sb_head),
      .i_v0        (i_v0),
      .o_hold_valid(chk_valid),
      .o_hold_idx  (chk_idx),
      .o_err_valid (o_err_valid),
      .o_err       (o_err)
  );

  pip_lsu_ld u_ld (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_push_idx  (i_push_idx),
      .i_push_iss  (i_push_iss),
      .o_full      (ld_full),
      .i_snap      (i_snap),
      .i_span      (i_span),
      .o_hz_req    (o_hz_req),
      .i_hz_ok     (i_hz_ok),
      .o_rreq      (o_rreq),
      .i_rgnt      (i_rgnt),
      .i_rrsp      (i_rrsp),
      .i_v0        (i_v0),
      .i_eg_valid  (eg_valid),
      .o_eg_pop    (eg_pop),
      .i_eg_data   (eg_data),
      .i_chk_valid (chk_valid),
      .i_chk_idx   (chk_idx),
      .i_credit_ok (i_credit_ok),
      .o_tok       (o_tok),
      .o_done_valid(o_done_valid),
      .o_done_idx  (o_done_idx)
  );

  assign o_full = lda_full || ld_full;
  assign o_busy = ar_busy || rt_busy;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("pip_lsu_ldp: load issued while the load queues are full");

  a_push_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !i_snap[i_push_idx].store)
  else $error("pip_lsu_ldp: a store issued to the load path");

  // A bus-error check runs only for a load that has not completed: its last token is not sent,
  // so its scoreboard entry (which names the head the check may wait for) is still allocated.
  logic [LIQ_DEPTH-1:0] a_cpl_r;  // the issued load of the entry has sent its last op

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_cpl_r <= '0;
    end else begin
      if (o_done_valid) a_cpl_r[o_done_idx] <= 1'b1;
      if (i_push) a_cpl_r[i_push_idx] <= 1'b0;
    end
  end

  a_chk_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_valid |-> !a_cpl_r[chk_idx])
  else $error("pip_lsu_ldp: a bus-error check of a load that has completed");
`endif

endmodule
