// pip_lsu: vector load-store unit: unit-stride, fault-only-first, mask and whole-register
// accesses (span accesses, full-width bursts), strided and indexed accesses (element accesses,
// one narrow transfer per element; indices read by pip_lsu_ixr on o_rreq[2], the check walk's
// once the scoreboard reports no pending writer, o_ixq_*/i_ixq_wait).
// Front end before commit (pip_lsu_fe with the check walk pip_lsu_chk, pip_lsu_xlate): accept
//   from the IB, span, translation, in-order resolution (o_mres, registered). Load path
//   (pip_lsu_ldp): AR bursts and element reads run ahead for idempotent pages before commit,
//   read table (one ARID per entry), read data buffer with a slot per beat or element
//   (RREADY = 1; R and B are registered at the port, one cycle); after issue the buffer
//   drains in order through the aligner into o_res, one EG per cycle, checked on o_hz_req[0].
//   Store path (pip_lsu_stp): after issue the VRF is read one EG per cycle (o_hz_req[1],
//   o_rreq[0]), aligned or split into elements, written through AW/W; a store completes after
//   its last B. Loads and stores run concurrently.
// State of every instruction is in the LSU instruction queue (pip_lsu_liq), with the ordering
//   matrix among vector accesses; pip_lsu_cpl holds the result port and the scalar ordering
//   handshake.
// o_res is registered (one token per cycle, a store completion before a load token), with
//   resq_depth(LSU) credits; o_buserr and o_idle are registered. Specification: doc/units/lsu.rst.
module pip_lsu
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Front end: IB memory entries and resolution
    input  logic                           i_mfe_valid,
    input  pip_tag_t                       i_mfe_tag,
    input  pip_ibent_t                     i_mfe_ent,
    output logic                           o_mfe_ready,
    output logic                           o_mres_valid,
    output pip_resol_t                     o_mres,
    // Commit and kill broadcasts, dispatch notification, IB and scoreboard state
    input  logic                           i_commit_valid,
    input  pip_tag_t                       i_commit_tag,
    input  logic                           i_kill_valid,
    input  pip_tag_t                       i_kill_tag,
    input  logic                           i_dmem_valid,
    input  pip_tag_t                       i_dmem_tag,
    input  logic                           i_dmem_store,
    input  pip_tag_t                       i_disp_tag,
    input  logic                           i_ib_wait,
    input  logic                           i_sb_empty,
    // Issue
    input  logic                           i_iss_valid,
    output logic                           o_iss_ready,
    input  pip_iss_t                       i_iss,
    // Hazard checks: [0] load EG write, [1] store data read
    output pip_hz_req_t                    o_hz_req           [2],
    input  logic                           i_hz_ok            [2],
    // Index readiness query of the check walk's index reads (pip_sched, registered answer)
    output logic                           o_ixq_valid,
    output pip_word_t                      o_ixq_word,
    input  logic                           i_ixq_wait,
    // VRF reads: [0] store data, [1] old destination, [2] index
    output pip_vrf_rreq_t                  o_rreq             [3],
    input  logic                           i_rgnt             [3],
    input  pip_vrf_rrsp_t                  i_rrsp             [3],
    input  logic          [      VLEN-1:0] i_v0,
    // Results to the writeback
    output pip_res_t                       o_res,
    input  logic                           i_res_credit,
    input  pip_sbid_t                      i_sb_head,
    // Translation port
    output logic                           o_xreq_valid,
    input  logic                           i_xreq_ready,
    output logic          [     VPN_W-1:0] o_xreq_vpn,
    output logic                           o_xreq_store,
    output logic          [           1:0] o_xreq_priv,
    input  logic                           i_xrsp_valid,
    input  logic          [     PPN_W-1:0] i_xrsp_ppn,
    input  logic                           i_xrsp_page_fault,
    input  logic                           i_xrsp_access_fault,
    input  logic                           i_xrsp_idempotent,
    input  logic                           i_xrsp_cacheable,
    // Scalar ordering handshake
    input  logic                           i_ord_valid,
    input  logic                           i_ord_store,
    input  pip_tag_t                       i_ord_tag,
    output logic                           o_ord_ready,
    // AXI4 master: write address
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
    // AXI4 master: write data
    output logic                           o_axi_wvalid,
    input  logic                           i_axi_wready,
    output logic          [AXI_DATA_W-1:0] o_axi_wdata,
    output logic          [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                           o_axi_wlast,
    // AXI4 master: write response
    input  logic                           i_axi_bvalid,
    output logic                           o_axi_bready,
    input  logic          [  AXI_ID_W-1:0] i_axi_bid,
    input  logic          [           1:0] i_axi_bresp,
    // AXI4 master: read address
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
    // AXI4 master: read data
    input  logic                           i_axi_rvalid,
    output logic                           o_axi_rready,
    input  logic          [  AXI_ID_W-1:0] i_axi_rid,
    input  logic          [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic          [           1:0] i_axi_rresp,
    input  logic                           i_axi_rlast,
    // Status
    output pip_buserr_t                    o_buserr,
    output logic                           o_idle,
    // DFT: read data buffer RAM
    input  logic                           i_scan_en,
    input  logic                           i_mbist_en,
    input  logic                           i_mbist_we,
    /* verilator lint_off UNUSEDSIGNAL */  // rows above the buffer depth are not decoded
    input  logic          [           7:0] i_mbist_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [AXI_DATA_W-1:0] i_mbist_wdata,
    output logic          [AXI_DATA_W-1:0] o_mbist_rdata
);

  if (AXI_DATA_W != DLEN) begin : gen_width_check
    $error("pip_lsu: one AXI beat must be one element group (AXI_DATA_W == DLEN)");
  end
  if (RDB_W > 8) begin : gen_mbist_check
    $error("pip_lsu: read data buffer deeper than the MBIST address");
  end

  // ---------------------------------------------------------------------------------------
  // AXI R and B input registers. R and B are never back-pressured (RREADY = BREADY = 1), so
  // each beat and response is registered at the port and handled one cycle later: the read
  // table, the read data buffer write and the write table see only these registers. The cycle
  // adds one to the read and write latency and costs no throughput (the read data buffer
  // covers the longer read loop, see the specification, "Read table and read data buffer").
  // ---------------------------------------------------------------------------------------
  logic                  r_valid_r;
  logic [  AXI_ID_W-1:0] r_id_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic [           1:0] r_resp_r;
  logic                  r_last_r;
  logic                  b_valid_r;
  logic [  AXI_ID_W-1:0] b_id_r;
  logic [           1:0] b_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_axi_rvalid;
      b_valid_r <= i_axi_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid) begin
      r_id_r   <= i_axi_rid;
      r_data_r <= i_axi_rdata;
      r_resp_r <= i_axi_rresp;
      r_last_r <= i_axi_rlast;
    end
    if (i_axi_bvalid) begin
      b_id_r   <= i_axi_bid;
      b_resp_r <= i_axi_bresp;
    end
  end

  // ---------------------------------------------------------------------------------------
  // LSU instruction queue
  // ---------------------------------------------------------------------------------------
  lsu_snap_t                 snap        [LIQ_DEPTH];
  lsu_span_t                 span        [LIQ_DEPTH];
  lsu_page_t                 page        [LIQ_DEPTH] [2];
  logic      [LIQ_DEPTH-1:0] q_valid;
  logic      [LIQ_DEPTH-1:0] q_spanned;
  logic      [LIQ_DEPTH-1:0] q_xlated;
  logic      [LIQ_DEPTH-1:0] q_ordered;
  logic      [LIQ_DEPTH-1:0] q_resolved;
  logic      [LIQ_DEPTH-1:0] q_committed;
  logic      [LIQ_DEPTH-1:0] q_walk_done;
  logic      [LIQ_DEPTH-1:0] q_mem_done;
  logic      [LIQ_DEPTH-1:0] q_wr_wait;
  logic      [LIQ_DEPTH-1:0] q_ld_end;
  logic      [LIQ_DEPTH-1:0] q_ord_open;
  logic      [LIQ_DEPTH-1:0] q_dep_clear;
  pip_vl_t                   res_vl      [LIQ_DEPTH];
  pip_sbid_t                 q_sb        [LIQ_DEPTH];
  logic      [LIQ_DEPTH-1:0] q_issued;
  logic      [LIQ_DEPTH-1:0] kill_vec;
  liq_ptr_t                  head;
  liq_ptr_t                  tail;
  liq_ptr_t                  new_tail;
  logic                      q_full;
  logic                      q_empty;
  logic                      kill;
  pip_tag_t                  cn;
  liq_idx_t                  iss_idx;

  logic                      alloc_valid;
  lsu_snap_t                 alloc_snap;
  logic                      span_valid;
  liq_idx_t                  span_idx;
  lsu_span_t                 span_wr;
  logic                      pg_valid;
  liq_idx_t                  pg_idx;
  logic                      pg_sel;
  lsu_page_t                 pg_wr;
  logic                      chk_valid;
  liq_idx_t                  chk_idx;
  logic      [LIQ_DEPTH-1:0] chk_sel;
  logic                      rvl_valid;
  liq_idx_t                  rvl_idx;
  pip_vl_t                   rvl;
  logic                      iss_fire;
  logic                      walk_valid  [        2];
  liq_idx_t                  walk_idx    [        2];
  logic                      inc_valid   [        2];
  liq_idx_t                  inc_idx     [        2];
  logic                      dec_valid   [        2];
  liq_idx_t                  dec_idx     [        2];
  logic                      done_valid  [        2];
  liq_idx_t                  done_idx    [        2];

  pip_lsu_liq u_liq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_commit_valid(i_commit_valid),
      .i_commit_tag  (i_commit_tag),
      .i_kill_valid  (i_kill_valid),
      .i_kill_tag    (i_kill_tag),
      .i_alloc_valid (alloc_valid),
      .i_alloc_snap  (alloc_snap),
      .i_span_valid  (span_valid),
      .i_span_idx    (span_idx),
      .i_span        (span_wr),
      .i_pg_valid    (pg_valid),
      .i_pg_idx      (pg_idx),
      .i_pg_sel      (pg_sel),
      .i_pg          (pg_wr),
      .i_chk_valid   (chk_valid),
      .i_chk_idx     (chk_idx),
      .i_chk_sel     (chk_sel),
      .i_rvl_valid   (rvl_valid),
      .i_rvl_idx     (rvl_idx),
      .i_rvl         (rvl),
      .i_iss_fire    (iss_fire),
      .i_iss_tag     (i_iss.tag),
      .i_iss_sb      (i_iss.sb_id),
      .o_iss_idx     (iss_idx),
      .i_walk_valid  (walk_valid),
      .i_walk_idx    (walk_idx),
      .i_inc_valid   (inc_valid),
      .i_inc_idx     (inc_idx),
      .i_dec_valid   (dec_valid),
      .i_dec_idx     (dec_idx),
      .i_done_valid  (done_valid),
      .i_done_idx    (done_idx),
      .o_snap        (snap),
      .o_span        (span),
      .o_page        (page),
      .o_res_vl      (res_vl),
      .o_sb          (q_sb),
      .o_issued      (q_issued),
      .o_valid       (q_valid),
      .o_spanned     (q_spanned),
      .o_xlated      (q_xlated),
      .o_ordered     (q_ordered),
      .o_resolved    (q_resolved),
      .o_committed   (q_committed),
      .o_walk_done   (q_walk_done),
      .o_mem_done    (q_mem_done),
      .o_wr_wait     (q_wr_wait),
      .o_ld_end      (q_ld_end),
      .o_ord_open    (q_ord_open),
      .o_dep_clear   (q_dep_clear),
      .o_head        (head),
      .o_tail        (tail),
      .o_full        (q_full),
      .o_empty       (q_empty),
      .o_kill        (kill),
      .o_kill_vec    (kill_vec),
      .o_new_tail    (new_tail),
      .o_cn          (cn)
  );

  // ---------------------------------------------------------------------------------------
  // Front end and translation (the element walkers' requests are indexed XW_*)
  // ---------------------------------------------------------------------------------------
  logic                   ew_req_valid[NXW];
  logic       [VPN_W-1:0] ew_req_vpn  [NXW];
  logic                   ew_req_store[NXW];
  logic       [      1:0] ew_req_priv [NXW];
  liq_idx_t               ew_req_idx  [NXW];
  logic                   ew_req_take [NXW];
  logic                   ew_rsp_valid[NXW];

  // Index reader requests and responses, also indexed XW_*
  lsu_ixreq_t             ix_req      [NXW];
  lsu_ixrsp_t             ix_rsp      [NXW];
  logic                   ix_busy;

  pip_lsu_fe u_fe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mfe_valid  (i_mfe_valid),
      .i_mfe_tag    (i_mfe_tag),
      .i_mfe_ent    (i_mfe_ent),
      .o_mfe_ready  (o_mfe_ready),
      .o_mres_valid (o_mres_valid),
      .o_mres       (o_mres),
      .i_kill_valid (i_kill_valid),
      .i_kill_tag   (i_kill_tag),
      .i_ib_wait    (i_ib_wait),
      .i_sb_empty   (i_sb_empty),
      .i_v0         (i_v0),
      .o_alloc_valid(alloc_valid),
      .o_alloc_snap (alloc_snap),
      .o_span_valid (span_valid),
      .o_span_idx   (span_idx),
      .o_span       (span_wr),
      .o_chk_valid  (chk_valid),
      .o_chk_idx    (chk_idx),
      .o_chk_sel    (chk_sel),
      .o_rvl_valid  (rvl_valid),
      .o_rvl_idx    (rvl_idx),
      .o_rvl        (rvl),
      .i_snap       (snap),
      .i_span       (span),
      .i_page       (page),
      .i_valid      (q_valid),
      .i_spanned    (q_spanned),
      .i_xlated     (q_xlated),
      .i_head       (head),
      .i_tail       (tail),
      .i_full       (q_full),
      .i_kill       (kill),
      .i_kill_vec   (kill_vec),
      .i_new_tail   (new_tail),
      .i_cn         (cn),
      .o_ix         (ix_req[XW_CHK]),
      .i_ix         (ix_rsp[XW_CHK]),
      .o_xreq_valid (ew_req_valid[XW_CHK]),
      .o_xreq_vpn   (ew_req_vpn[XW_CHK]),
      .o_xreq_store (ew_req_store[XW_CHK]),
      .o_xreq_priv  (ew_req_priv[XW_CHK]),
      .o_xreq_idx   (ew_req_idx[XW_CHK]),
      .i_xreq_take  (ew_req_take[XW_CHK]),
      .i_xrsp_valid (ew_rsp_valid[XW_CHK]),
      .i_xrsp       (pg_wr)
  );

  logic xl_busy;

  pip_lsu_xlate u_xlate (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_xreq_valid       (o_xreq_valid),
      .i_xreq_ready       (i_xreq_ready),
      .o_xreq_vpn         (o_xreq_vpn),
      .o_xreq_store       (o_xreq_store),
      .o_xreq_priv        (o_xreq_priv),
      .i_xrsp_valid       (i_xrsp_valid),
      .i_xrsp_ppn         (i_xrsp_ppn),
      .i_xrsp_page_fault  (i_xrsp_page_fault),
      .i_xrsp_access_fault(i_xrsp_access_fault),
      .i_xrsp_idempotent  (i_xrsp_idempotent),
      .i_xrsp_cacheable   (i_xrsp_cacheable),
      .o_pg_valid         (pg_valid),
      .o_pg_idx           (pg_idx),
      .o_pg_sel           (pg_sel),
      .o_pg               (pg_wr),
      .i_ew_req_valid     (ew_req_valid),
      .i_ew_req_vpn       (ew_req_vpn),
      .i_ew_req_store     (ew_req_store),
      .i_ew_req_priv      (ew_req_priv),
      .i_ew_req_idx       (ew_req_idx),
      .o_ew_req_take      (ew_req_take),
      .o_ew_rsp_valid     (ew_rsp_valid),
      .i_snap             (snap),
      .i_span             (span),
      .i_valid            (q_valid),
      .i_spanned          (q_spanned),
      .i_head             (head),
      .i_tail             (tail),
      .i_kill             (kill),
      .i_kill_vec         (kill_vec),
      .i_new_tail         (new_tail),
      .o_busy             (xl_busy)
  );

  // Issue
  logic iss_store;
  logic ld_full;
  logic st_full;

  assign o_iss_ready = !(ld_full || st_full);
  assign iss_fire    = i_iss_valid && o_iss_ready;
  assign iss_store   = i_iss.dec.mem_store;

  // ---------------------------------------------------------------------------------------
  // Load path: run-ahead reads, read table, read data buffer, beat stream, aligner, merge
  // ---------------------------------------------------------------------------------------
  logic      lerr_valid;
  lsu_berr_t lerr;

  logic      ld_credit_ok;
  pip_res_t  ld_tok;
  logic      ldp_busy;

  pip_lsu_ldp u_ldp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (iss_fire && !iss_store),
      .i_push_idx   (iss_idx),
      .i_push_iss   (i_iss),
      .o_full       (ld_full),
      .i_snap       (snap),
      .i_span       (span),
      .i_page       (page),
      .i_valid      (q_valid),
      .i_ordered    (q_ordered),
      .i_resolved   (q_resolved),
      .i_committed  (q_committed),
      .i_dep_clear  (q_dep_clear),
      .i_res_vl     (res_vl),
      .i_sb         (q_sb),
      .i_issued     (q_issued),
      .i_head       (head),
      .i_tail       (tail),
      .i_kill       (kill),
      .i_kill_vec   (kill_vec),
      .i_new_tail   (new_tail),
      .o_ix         (ix_req[XW_LD]),
      .i_ix         (ix_rsp[XW_LD]),
      .o_inc_valid  (inc_valid[0]),
      .o_inc_idx    (inc_idx[0]),
      .o_dec_valid  (dec_valid[0]),
      .o_dec_idx    (dec_idx[0]),
      .o_walk_valid (walk_valid[0]),
      .o_walk_idx   (walk_idx[0]),
      .o_done_valid (done_valid[0]),
      .o_done_idx   (done_idx[0]),
      .o_hz_req     (o_hz_req[0]),
      .i_hz_ok      (i_hz_ok[0]),
      .o_rreq       (o_rreq[1]),
      .i_rgnt       (i_rgnt[1]),
      .i_rrsp       (i_rrsp[1]),
      .i_v0         (i_v0),
      .i_sb_head    (i_sb_head),
      .i_credit_ok  (ld_credit_ok),
      .o_tok        (ld_tok),
      .o_err_valid  (lerr_valid),
      .o_err        (lerr),
      .o_xreq_valid (ew_req_valid[XW_LD]),
      .o_xreq_vpn   (ew_req_vpn[XW_LD]),
      .o_xreq_store (ew_req_store[XW_LD]),
      .o_xreq_priv  (ew_req_priv[XW_LD]),
      .o_xreq_idx   (ew_req_idx[XW_LD]),
      .i_xreq_take  (ew_req_take[XW_LD]),
      .i_xrsp_valid (ew_rsp_valid[XW_LD]),
      .i_xrsp       (pg_wr),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arlock (o_axi_arlock),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot (o_axi_arprot),
      .o_axi_arqos  (o_axi_arqos),
      .i_axi_rvalid (r_valid_r),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (r_id_r),
      .i_axi_rdata  (r_data_r),
      .i_axi_rresp  (r_resp_r),
      .i_axi_rlast  (r_last_r),
      .i_scan_en    (i_scan_en),
      .i_mbist_en   (i_mbist_en),
      .i_mbist_we   (i_mbist_we),
      .i_mbist_addr (RDB_W'(i_mbist_addr)),
      .i_mbist_wdata(i_mbist_wdata),
      .o_mbist_rdata(o_mbist_rdata),
      .o_busy       (ldp_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Store path: store data, element splitter, bursts and element writes, completion
  // ---------------------------------------------------------------------------------------
  logic      cpl_valid;
  pip_sbid_t cpl_sb;
  liq_idx_t  cpl_idx;
  logic      cpl_take;
  logic      werr_valid;
  lsu_berr_t werr;
  logic      stp_busy;

  pip_lsu_stp u_stp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (iss_fire && iss_store),
      .i_push_idx   (iss_idx),
      .i_push_iss   (i_iss),
      .o_full       (st_full),
      .i_snap       (snap),
      .i_span       (span),
      .i_page       (page),
      .i_dep_clear  (q_dep_clear),
      .i_walk_done  (q_walk_done),
      .i_kill_vec   (kill_vec),
      .o_inc_valid  (inc_valid[1]),
      .o_inc_idx    (inc_idx[1]),
      .o_dec_valid  (dec_valid[1]),
      .o_dec_idx    (dec_idx[1]),
      .o_walk_valid (walk_valid[1]),
      .o_walk_idx   (walk_idx[1]),
      .o_hz_req     (o_hz_req[1]),
      .i_hz_ok      (i_hz_ok[1]),
      .o_rreq       (o_rreq[0]),
      .i_rgnt       (i_rgnt[0]),
      .i_rrsp       (i_rrsp[0]),
      .i_v0         (i_v0),
      .o_ix         (ix_req[XW_ST]),
      .i_ix         (ix_rsp[XW_ST]),
      .o_xreq_valid (ew_req_valid[XW_ST]),
      .o_xreq_vpn   (ew_req_vpn[XW_ST]),
      .o_xreq_store (ew_req_store[XW_ST]),
      .o_xreq_priv  (ew_req_priv[XW_ST]),
      .o_xreq_idx   (ew_req_idx[XW_ST]),
      .i_xreq_take  (ew_req_take[XW_ST]),
      .i_xrsp_valid (ew_rsp_valid[XW_ST]),
      .i_xrsp       (pg_wr),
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
      .i_axi_bvalid (b_valid_r),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (b_id_r),
      .i_axi_bresp  (b_resp_r),
      .o_cpl_valid  (cpl_valid),
      .o_cpl_sb     (cpl_sb),
      .o_cpl_idx    (cpl_idx),
      .i_cpl_take   (cpl_take),
      .o_err_valid  (werr_valid),
      .o_err        (werr),
      .o_busy       (stp_busy)
  );

  // Index reader: one index stream per walker, sharing the VRF read port
  pip_lsu_ixr u_ixr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ix_req),
      .o_rsp      (ix_rsp),
      .i_kill_vec (kill_vec),
      .o_busy     (ix_busy),
      .o_ixq_valid(o_ixq_valid),
      .o_ixq_word (o_ixq_word),
      .i_ixq_wait (i_ixq_wait),
      .i_sb_head  (i_sb_head),
      .o_rreq     (o_rreq[2]),
      .i_rgnt     (i_rgnt[2]),
      .i_rrsp     (i_rrsp[2])
  );

  // ---------------------------------------------------------------------------------------
  // Result port, bus-error event, ordering handshake, idle
  // ---------------------------------------------------------------------------------------
  pip_lsu_cpl u_cpl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ld_tok      (ld_tok),
      .o_ld_ok       (ld_credit_ok),
      .i_cpl_valid   (cpl_valid),
      .i_cpl_sb      (cpl_sb),
      .o_cpl_take    (cpl_take),
      .o_res         (o_res),
      .i_res_credit  (i_res_credit),
      .i_pc_we       (iss_fire),
      .i_pc_idx      (iss_idx),
      .i_pc          (i_iss.pc),
      .i_lerr_valid  (lerr_valid),
      .i_lerr        (lerr),
      .i_werr_valid  (werr_valid),
      .i_werr        (werr),
      .o_buserr      (o_buserr),
      .i_dmem_valid  (i_dmem_valid),
      .i_dmem_tag    (i_dmem_tag),
      .i_dmem_store  (i_dmem_store),
      .i_commit_valid(i_commit_valid),
      .i_commit_tag  (i_commit_tag),
      .i_kill_valid  (i_kill_valid),
      .i_kill_tag    (i_kill_tag),
      .i_disp_tag    (i_disp_tag),
      .i_snap        (snap),
      .i_mem_done    (q_mem_done),
      .i_wr_wait     (q_wr_wait),
      .i_ld_end      (q_ld_end),
      .i_ord_open    (q_ord_open),
      .i_cpl_idx     (cpl_idx),
      .i_liq_empty   (q_empty),
      .i_alloc_valid (alloc_valid),
      .i_ord_valid   (i_ord_valid),
      .i_ord_store   (i_ord_store),
      .i_ord_tag     (i_ord_tag),
      .o_ord_ready   (o_ord_ready),
      .i_busy        (ldp_busy || stp_busy || xl_busy || ix_busy),
      .o_idle        (o_idle)
  );

  assign done_valid[1] = cpl_take;
  assign done_idx[1]   = cpl_idx;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_iss_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_iss_valid |-> i_iss.dec.unit == UNIT_LSU)
  else $error("pip_lsu: issue of an instruction of another unit");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_iss_valid, i_mfe_valid, i_res_credit, i_axi_rvalid, i_axi_bvalid}
  ))
  else $error("pip_lsu: control input unknown");
`endif

endmodule
