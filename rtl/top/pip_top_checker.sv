// pip_top_checker: concurrent assertions of the boundary of pip_top, for simulation only (not
// in any synthesis file list; its own list is rtl/top/pip_top_checker.f). It is bound to every
// pip_top instance with its ports connected to the pip_top ports of the same names
// (doc/integration.rst, "Boundary checker"); every input, no output.
// Rules: AXI4 (VALID held until READY with stable payload on AR, AW and W; INCR bursts of at
// most 16 beats within one 4 KiB page; W only for an accepted AW; WLAST on the burst's last
// beat; R and B only for outstanding bursts, RLAST on the last beat; outstanding limits; no X on
// valids and readies), the host contract of doc/host-interface.rst (dispatch tags, quiesce,
// in-order resolution, commit and flush legality, in-order completion, scalar-port ids,
// ordering-request stability, memory idle), the translation port (request held until ready,
// responses only for outstanding requests, at most XLATE_OUTSTANDING) and APB4 (setup then
// access phase, stable access phase, zero wait states).
// Each rule has an index (chk_rule_e); a violation calls fail(), which counts it in
// n_fail[rule] and reports it with $error, or only with $display when COUNT_ONLY is set (the
// checker's own bench, which plants each violation and expects its count).
// Latency: none (checks only). Handshakes: observes every valid/ready pair of pip_top.
// The state kept here (tag pointers, outstanding bursts) is reset with i_rst_n like the VPU's.
module pip_top_checker
  import pip_cfg_pkg::*;
  import pip_pkg::*;
#(
    parameter bit COUNT_ONLY = 1'b0  // 1: count violations without $error (checker bench)
) (
    // Clock and reset
    input logic                   i_clk,
    input logic                   i_rst_n,
    // Host dispatch
    input logic                   i_disp_valid,
    input logic                   o_disp_ready,
    input logic [   IB_TAG_W-1:0] o_disp_tag,
    /* verilator lint_off UNUSEDSIGNAL */  // only the opcode and width fields are checked
    input logic [           31:0] i_disp_insn,
    /* verilator lint_on UNUSEDSIGNAL */
    // Resolution
    input logic                   o_resol_valid,
    input logic [   IB_TAG_W-1:0] o_resol_tag,
    input logic [            1:0] o_resol_kind,
    input logic [            4:0] o_resol_cause,
    input logic [       XLEN-1:0] o_resol_tval,
    input logic [       VL_W-1:0] o_resol_elem,
    // Commit, flush
    input logic                   i_commit_valid,
    input logic                   i_flush_valid,
    input logic [   IB_TAG_W-1:0] i_flush_tag,
    // Completion
    input logic                   o_cpl_valid,
    input logic [   IB_TAG_W-1:0] o_cpl_tag,
    // Scalar arithmetic port
    input logic                   i_sreq_valid,
    input logic                   o_sreq_ready,
    input logic [SCALAR_ID_W-1:0] i_sreq_id,
    input logic                   o_srsp_valid,
    input logic [SCALAR_ID_W-1:0] o_srsp_id,
    // Ordering handshake
    input logic                   i_ord_valid,
    input logic                   i_ord_store,
    input logic [   IB_TAG_W-1:0] i_ord_tag,
    input logic                   o_ord_ready,
    // Translation port, memory idle
    input logic                   o_xreq_valid,
    input logic                   i_xreq_ready,
    input logic [      VPN_W-1:0] o_xreq_vpn,
    input logic                   o_xreq_store,
    input logic [            1:0] o_xreq_priv,
    input logic                   i_xrsp_valid,
    input logic                   o_mem_idle,
    // AXI4 write address
    input logic                   o_axi_awvalid,
    input logic                   i_axi_awready,
    input logic [   AXI_ID_W-1:0] o_axi_awid,
    input logic [ AXI_ADDR_W-1:0] o_axi_awaddr,
    input logic [            7:0] o_axi_awlen,
    input logic [            2:0] o_axi_awsize,
    input logic [            1:0] o_axi_awburst,
    input logic [            3:0] o_axi_awcache,
    input logic [            2:0] o_axi_awprot,
    // AXI4 write data
    input logic                   o_axi_wvalid,
    input logic                   i_axi_wready,
    input logic [ AXI_DATA_W-1:0] o_axi_wdata,
    input logic [ AXI_STRB_W-1:0] o_axi_wstrb,
    input logic                   o_axi_wlast,
    // AXI4 write response
    input logic                   i_axi_bvalid,
    input logic                   o_axi_bready,
    input logic [   AXI_ID_W-1:0] i_axi_bid,
    // AXI4 read address
    input logic                   o_axi_arvalid,
    input logic                   i_axi_arready,
    input logic [   AXI_ID_W-1:0] o_axi_arid,
    input logic [ AXI_ADDR_W-1:0] o_axi_araddr,
    input logic [            7:0] o_axi_arlen,
    input logic [            2:0] o_axi_arsize,
    input logic [            1:0] o_axi_arburst,
    input logic [            3:0] o_axi_arcache,
    input logic [            2:0] o_axi_arprot,
    // AXI4 read data
    input logic                   i_axi_rvalid,
    input logic                   o_axi_rready,
    input logic [   AXI_ID_W-1:0] i_axi_rid,
    input logic                   i_axi_rlast,
    // APB4 control block
    input logic                   i_apb_psel,
    input logic                   i_apb_penable,
    input logic                   i_apb_pwrite,
    input logic [           11:0] i_apb_paddr,
    input logic [           31:0] i_apb_pwdata,
    input logic [            3:0] i_apb_pstrb,
    input logic [            2:0] i_apb_pprot,
    input logic                   o_apb_pready,
    // Quiesce
    input logic                   i_quiesce_req,
    input logic                   o_quiesce_ack
);
  // Rules. Who must keep each: VPU (V), host or MMU (H), memory or interconnect (M), APB
  // requester (A).
  typedef enum int unsigned {
    R_AR_HOLD,       // V: ARVALID held until ARREADY, AR payload stable
    R_AW_HOLD,       // V: AWVALID held until AWREADY, AW payload stable
    R_W_HOLD,        // V: WVALID held until WREADY, W payload stable
    R_AR_BURST,      // V: INCR, full or narrow size, at most 16 beats, within one 4 KiB page
    R_AW_BURST,      // V: as R_AR_BURST for writes
    R_AR_ID,         // V: no AR for an ID with a burst outstanding (one burst per read-table ID)
    R_W_ORDER,       // V: a W beat belongs to an AW already accepted
    R_WLAST,         // V: WLAST on the burst's last beat and on no other
    R_WR_LIMIT,      // V: at most WR_BURSTS write bursts outstanding
    R_RB_READY,      // V: RREADY and BREADY high
    R_R_ID,          // M: R beat only for an ID with a read burst outstanding
    R_RLAST,         // M: RLAST on the burst's last beat and on no other
    R_B_ID,          // M: B only for a write burst of that ID whose last W beat was accepted
    R_AXI_X,         // V, M: no X on AXI valids and readies after reset
    R_DISP_TAG,      // V: o_disp_tag is 0 after reset, counts handshakes, rewinds on flush
    R_QUIESCE,       // V: no dispatch ready after a quiesce-request cycle, ready and ack apart
    R_RESOL_ORDER,   // V: one resolution per dispatched instruction, in order
    R_RESOL_FIELDS,  // V: defined kind; OK with zero fields; TRIM with elem > 0
    R_COMMIT,        // H: commit of a resolved, uncommitted instruction that is not illegal
    R_FLUSH,         // H: flush of an uncommitted tag (or o_disp_tag), not the one committed
    R_CPL_ORDER,     // V: completion of committed instructions only, in order
    R_SREQ_ID,       // H: scalar request id not already outstanding
    R_SRSP_ID,       // V: scalar response only for an outstanding id
    R_ORD_HOLD,      // H: ordering request held stable while it waits
    R_MEM_IDLE,      // V: o_mem_idle low after the dispatch of a vector memory instruction
    R_HOST_X,        // V, H: no X on host-port valids and readies after reset
    R_XREQ_HOLD,     // V: translation request held until ready with stable payload
    R_XLATE_LIMIT,   // V: at most XLATE_OUTSTANDING translation requests outstanding
    R_XRSP_NONE,     // H: translation response only for an outstanding request
    R_APB_PHASE,     // A: PENABLE only with PSEL, one setup cycle, PENABLE low after PREADY
    R_APB_HOLD,      // A: access phase held with stable address, control and data
    R_APB_READY,     // V: PREADY in every access phase (zero wait states)
    R_APB_X,         // V, A: no X on PSEL, PENABLE, PREADY after reset
    N_RULES
  } chk_rule_e;

  localparam int unsigned BURST_MAX_LEN = 15;  // AxLEN of a 16-beat burst
  localparam int unsigned SIZE_FULL = $clog2(AXI_STRB_W);  // AxSIZE of a full-width beat
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned N_IDS = 1 << AXI_ID_W;
  localparam int unsigned WQ_DEPTH = 2 * WR_BURSTS;  // AWs whose W beats are not all accepted
  localparam int unsigned WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam int unsigned WCNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned XCNT_W = $clog2(XLATE_OUTSTANDING + 2);
  localparam int unsigned N_SIDS = 1 << SCALAR_ID_W;
  localparam int unsigned DUE_W = IB_TAG_W + 1;  // committed, not completed: 0..2^IB_TAG_W
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [4:0] CAUSE_ILLEGAL = 5'd2;

  // Parameters checked at elaboration: tags wrap at 2 * IB_DEPTH.
  if ((1 << IB_TAG_W) != 2 * IB_DEPTH) begin : g_bad_tag_w
    $error("pip_top_checker: IB_TAG_W must give 2 * IB_DEPTH tags");
  end

  // Violation counts (read by the checker bench) and the report.
  int unsigned n_fail[N_RULES];

  initial begin
    for (int i = 0; i < int'(N_RULES); i++) n_fail[i] = 0;
  end

  function automatic void fail(chk_rule_e rule);
    n_fail[rule]++;
    if (COUNT_ONLY) $display("pip_top_checker: %s violated (counted)", rule.name());
    else $error("pip_top_checker: %s violated", rule.name());
  endfunction

  // ------------------------------------------------------------------------------------------
  // AXI4: burst shape
  // ------------------------------------------------------------------------------------------
  // An INCR burst of AxLEN + 1 beats of 2^AxSIZE bytes from the aligned start address stays in
  // the start address's 4 KiB page.
  function automatic logic burst_ok(logic [11:0] addr, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst);
    logic [16:0] start;
    logic [16:0] bytes;
    start = 17'(addr) & ~((17'd1 << size) - 17'd1);
    bytes = (17'(len) + 17'd1) << size;
    return (burst == BURST_INCR) && (32'(size) <= SIZE_FULL) && (32'(len) <= BURST_MAX_LEN) &&
        (32'(start) + 32'(bytes) <= PAGE_BYTES);
  endfunction

  logic ar_hs;
  logic aw_hs;
  logic w_hs;
  logic r_hs;
  logic b_hs;
  assign ar_hs = o_axi_arvalid && i_axi_arready;
  assign aw_hs = o_axi_awvalid && i_axi_awready;
  assign w_hs  = o_axi_wvalid && i_axi_wready;
  assign r_hs  = i_axi_rvalid && o_axi_rready;
  assign b_hs  = i_axi_bvalid && o_axi_bready;

  // ------------------------------------------------------------------------------------------
  // AXI4: read bursts outstanding per ID (the VPU has at most one per ID)
  // ------------------------------------------------------------------------------------------
  logic [N_IDS-1:0] rd_out_r;
  logic [      7:0] rd_len_r   [N_IDS];
  logic [      7:0] rd_beat_r  [N_IDS];
  logic             r_last_exp;
  assign r_last_exp = rd_beat_r[i_axi_rid] == rd_len_r[i_axi_rid];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_r <= '0;
    end else begin
      if (r_hs && i_axi_rlast) rd_out_r[i_axi_rid] <= 1'b0;
      if (ar_hs) rd_out_r[o_axi_arid] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_hs) rd_beat_r[i_axi_rid] <= rd_beat_r[i_axi_rid] + 8'd1;
    if (ar_hs) begin
      rd_len_r[o_axi_arid]  <= o_axi_arlen;
      rd_beat_r[o_axi_arid] <= 8'd0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // AXI4: write bursts (AW accepted, W beats pending: queue in AW order; B pending per ID)
  // ------------------------------------------------------------------------------------------
  logic [7:0] wq_len_r[WQ_DEPTH];
  logic [AXI_ID_W-1:0] wq_id_r[WQ_DEPTH];
  logic [WQ_IDX_W-1:0] wq_wp_r;
  logic [WQ_IDX_W-1:0] wq_rp_r;
  logic [WCNT_W-1:0] wq_cnt_r;
  logic [7:0] w_beat_r;
  logic [WCNT_W-1:0] b_pend_r[N_IDS];  // bursts of that ID with all W beats, no B yet
  logic [WCNT_W-1:0] wr_out_r;  // AW accepted, B not yet
  logic w_burst_end;
  assign w_burst_end = w_hs && o_axi_wlast && (wq_cnt_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_wp_r  <= '0;
      wq_rp_r  <= '0;
      wq_cnt_r <= '0;
      w_beat_r <= '0;
      wr_out_r <= '0;
    end else begin
      if (aw_hs) wq_wp_r <= (32'(wq_wp_r) == WQ_DEPTH - 1) ? '0 : wq_wp_r + 1'b1;
      if (w_burst_end) wq_rp_r <= (32'(wq_rp_r) == WQ_DEPTH - 1) ? '0 : wq_rp_r + 1'b1;
      wq_cnt_r <= wq_cnt_r + WCNT_W'(aw_hs) - WCNT_W'(w_burst_end);
      if (w_hs) w_beat_r <= o_axi_wlast ? 8'd0 : w_beat_r + 8'd1;
      wr_out_r <= wr_out_r + WCNT_W'(aw_hs) - WCNT_W'(b_hs && (b_pend_r[i_axi_bid] != '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_hs) begin
      wq_len_r[wq_wp_r] <= o_axi_awlen;
      wq_id_r[wq_wp_r]  <= o_axi_awid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < int'(N_IDS); i++) b_pend_r[i] <= '0;
    end else begin
      for (int i = 0; i < int'(N_IDS); i++) begin
        b_pend_r[i] <= b_pend_r[i] +
            WCNT_W'(w_burst_end && (wq_id_r[wq_rp_r] == AXI_ID_W'(i))) -
            WCNT_W'(b_hs && (i_axi_bid == AXI_ID_W'(i)) && (b_pend_r[i] != '0));
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Host contract: tag pointers (dispatch D, resolution R, commit C, completion P)
  // ------------------------------------------------------------------------------------------
  // A tag t lies in the window [a, b] of the tag circle when (t - a) <= (b - a) modulo 2^TAG_W.
  function automatic logic in_window(pip_tag_t t, pip_tag_t a, pip_tag_t b);
    return pip_tag_t'(t - a) <= pip_tag_t'(b - a);
  endfunction

  logic disp_hs;
  logic disp_vmem;
  logic resolved_c;  // the oldest uncommitted instruction has shown its resolution
  logic illegal_c;  // ... and that resolution is an illegal-instruction trap
  pip_tag_t disp_p_r;
  pip_tag_t resol_p_r;
  pip_tag_t commit_p_r;
  pip_tag_t cpl_p_r;
  // Committed instructions not completed: up to IB_DEPTH in the IB plus SB_DEPTH executing,
  // which can fill the whole tag circle, so it is counted rather than taken from the pointers.
  logic [DUE_W-1:0] cpl_due_r;
  logic [(1 << IB_TAG_W)-1:0] illegal_r;  // per tag: resolved as an illegal-instruction trap

  assign disp_hs = i_disp_valid && o_disp_ready;
  assign disp_vmem = ((i_disp_insn[6:0] == OPC_LOAD_FP) || (i_disp_insn[6:0] == OPC_STORE_FP)) &&
      ((i_disp_insn[14:12] == 3'b000) || (i_disp_insn[14:12] >= 3'b101));
  assign resolved_c = (pip_tag_t'(resol_p_r - commit_p_r) != '0) ||
      (o_resol_valid && (o_resol_tag == commit_p_r));
  assign illegal_c = (o_resol_valid && (o_resol_tag == commit_p_r)) ?
      ((o_resol_kind == RESOL_TRAP) && (o_resol_cause == CAUSE_ILLEGAL)) : illegal_r[commit_p_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_p_r <= '0;
    end else if (i_flush_valid) begin
      disp_p_r <= i_flush_tag;
    end else if (disp_hs) begin
      disp_p_r <= disp_p_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resol_p_r <= '0;
    end else if (i_flush_valid && in_window(i_flush_tag, commit_p_r, resol_p_r)) begin
      resol_p_r <= i_flush_tag;
    end else if (o_resol_valid) begin
      resol_p_r <= o_resol_tag + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_p_r <= '0;
      cpl_p_r    <= '0;
      cpl_due_r  <= '0;
    end else begin
      if (i_commit_valid) commit_p_r <= commit_p_r + 1'b1;
      if (o_cpl_valid) cpl_p_r <= o_cpl_tag + 1'b1;
      cpl_due_r <= cpl_due_r + DUE_W'(i_commit_valid) - DUE_W'(o_cpl_valid && (cpl_due_r != '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      illegal_r <= '0;
    end else if (o_resol_valid) begin
      illegal_r[o_resol_tag] <= (o_resol_kind == RESOL_TRAP) && (o_resol_cause == CAUSE_ILLEGAL);
    end
  end

  // Scalar port ids outstanding; translation requests outstanding.
  logic [N_SIDS-1:0] sid_out_r;
  logic [XCNT_W-1:0] xlate_out_r;
  logic              sreq_hs;
  logic              xreq_hs;
  assign sreq_hs = i_sreq_valid && o_sreq_ready;
  assign xreq_hs = o_xreq_valid && i_xreq_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sid_out_r   <= '0;
      xlate_out_r <= '0;
    end else begin
      if (o_srsp_valid) sid_out_r[o_srsp_id] <= 1'b0;
      if (sreq_hs) sid_out_r[i_sreq_id] <= 1'b1;
      xlate_out_r <= xlate_out_r + XCNT_W'(xreq_hs) - XCNT_W'(i_xrsp_valid && (xlate_out_r != '0));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions. A rule over two cycles also requires the earlier cycle out of reset.
  // ------------------------------------------------------------------------------------------
  // AXI4
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && $past(
      o_axi_arvalid && !i_axi_arready
  )) |-> (o_axi_arvalid && $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arlen, o_axi_arsize,
                               o_axi_arburst, o_axi_arcache, o_axi_arprot}
  )))
  else fail(R_AR_HOLD);
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && $past(
      o_axi_awvalid && !i_axi_awready
  )) |-> (o_axi_awvalid && $stable(
      {o_axi_awid, o_axi_awaddr, o_axi_awlen, o_axi_awsize,
                               o_axi_awburst, o_axi_awcache, o_axi_awprot}
  )))
  else fail(R_AW_HOLD);
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && $past(
      o_axi_wvalid && !i_axi_wready
  )) |-> (o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  )))
  else fail(R_W_HOLD);
  a_ar_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid |-> burst_ok(
      o_axi_araddr[11:0], o_axi_arlen, o_axi_arsize, o_axi_arburst
  ))
  else fail(R_AR_BURST);
  a_aw_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |-> burst_ok(
      o_axi_awaddr[11:0], o_axi_awlen, o_axi_awsize, o_axi_awburst
  ))
  else fail(R_AW_BURST);
  a_ar_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_hs |-> (!rd_out_r[o_axi_arid] ||
               (r_hs && i_axi_rlast && (i_axi_rid == o_axi_arid))))
  else fail(R_AR_ID);
  a_w_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid |-> (wq_cnt_r != '0))
  else fail(R_W_ORDER);
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (w_hs && (wq_cnt_r != '0)) |-> (o_axi_wlast == (w_beat_r == wq_len_r[wq_rp_r])))
  else fail(R_WLAST);
  a_wr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_out_r) <= WR_BURSTS)
  else fail(R_WR_LIMIT);
  a_rb_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_rready && o_axi_bready)
  else fail(R_RB_READY);
  a_r_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |-> rd_out_r[i_axi_rid])
  else fail(R_R_ID);
  a_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (r_hs && rd_out_r[i_axi_rid]) |-> (i_axi_rlast == r_last_exp))
  else fail(R_RLAST);
  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_bvalid |-> (b_pend_r[i_axi_bid] != '0))
  else fail(R_B_ID);
  a_axi_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        o_axi_arvalid,
        i_axi_arready,
        o_axi_awvalid,
        i_axi_awready,
        o_axi_wvalid,
        i_axi_wready,
        i_axi_rvalid,
        o_axi_rready,
        i_axi_bvalid,
        o_axi_bready
      }
  ))
  else fail(R_AXI_X);

  // Host contract
  a_disp_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_disp_tag == disp_p_r)
  else fail(R_DISP_TAG);
  a_quiesce_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && $past(
      i_quiesce_req
  )) |-> !o_disp_ready)
  else fail(R_QUIESCE);
  a_quiesce_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_disp_ready && o_quiesce_ack))
  else fail(R_QUIESCE);
  a_resol_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_resol_valid |-> ((o_resol_tag == resol_p_r) && (resol_p_r != disp_p_r)))
  else fail(R_RESOL_ORDER);
  a_resol_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_resol_valid |->
    ((o_resol_kind != 2'd3) &&
     ((o_resol_kind != RESOL_OK) || ((o_resol_cause == '0) && (o_resol_tval == '0) &&
                                     (o_resol_elem == '0))) &&
     ((o_resol_kind != RESOL_TRIM) || (o_resol_elem != '0))))
  else fail(R_RESOL_FIELDS);
  a_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_valid |-> ((commit_p_r != disp_p_r) && resolved_c && !illegal_c))
  else fail(R_COMMIT);
  a_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_valid |-> (in_window(
      i_flush_tag, commit_p_r, disp_p_r
  ) && !(i_commit_valid && (i_flush_tag == commit_p_r))))
  else fail(R_FLUSH);
  a_cpl_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cpl_valid |-> ((o_cpl_tag == cpl_p_r) && (cpl_due_r != '0)))
  else fail(R_CPL_ORDER);
  a_sreq_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sreq_hs |-> (!sid_out_r[i_sreq_id] || (o_srsp_valid && (o_srsp_id == i_sreq_id))))
  else fail(R_SREQ_ID);
  a_srsp_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_srsp_valid |-> sid_out_r[o_srsp_id])
  else fail(R_SRSP_ID);
  a_ord_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && $past(
      i_ord_valid && !o_ord_ready
  ) && i_ord_valid) |-> $stable(
      {i_ord_store, i_ord_tag}
  ))
  else fail(R_ORD_HOLD);
  a_mem_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && $past(
      disp_hs && disp_vmem && !i_flush_valid
  )) |-> !o_mem_idle)
  else fail(R_MEM_IDLE);
  a_host_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_disp_valid,
        o_disp_ready,
        o_resol_valid,
        i_commit_valid,
        i_flush_valid,
        o_cpl_valid,
        i_sreq_valid,
        o_sreq_ready,
        o_srsp_valid,
        i_ord_valid,
        o_mem_idle,
        i_quiesce_req,
        o_quiesce_ack
      }
  ))
  else fail(R_HOST_X);

  // Translation port
  a_xreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && $past(
      o_xreq_valid && !i_xreq_ready
  )) |-> (o_xreq_valid && $stable(
      {o_xreq_vpn, o_xreq_store, o_xreq_priv}
  )))
  else fail(R_XREQ_HOLD);
  a_xlate_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(xlate_out_r) <= XLATE_OUTSTANDING)
  else fail(R_XLATE_LIMIT);
  a_xrsp_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xrsp_valid |-> (xlate_out_r != '0))
  else fail(R_XRSP_NONE);
  a_xlate_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_xreq_valid, i_xreq_ready, i_xrsp_valid}
  ))
  else fail(R_HOST_X);

  // APB4
  a_apb_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel)
  else fail(R_APB_PHASE);
  a_apb_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && $past(
      i_apb_psel && !i_apb_penable
  )) |-> (i_apb_psel && i_apb_penable))
  else fail(R_APB_PHASE);
  a_apb_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && $past(
      i_apb_psel && i_apb_penable && o_apb_pready
  )) |-> !i_apb_penable)
  else fail(R_APB_PHASE);
  a_apb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && $past(
      i_apb_psel
  ) && i_apb_psel && !$past(
      i_apb_penable && o_apb_pready
  )) |-> $stable(
      {i_apb_paddr, i_apb_pwrite, i_apb_pwdata, i_apb_pstrb, i_apb_pprot}
  ))
  else fail(R_APB_HOLD);
  a_apb_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_apb_psel && i_apb_penable) |-> o_apb_pready)
  else fail(R_APB_READY);
  a_apb_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_apb_psel, i_apb_penable, o_apb_pready}
  ))
  else fail(R_APB_X);

endmodule : pip_top_checker
