// tb_top_checker: directed bench of the boundary checker pip_top_checker (doc/test-plan.rst,
// "Boundary assertions"). The checker is instantiated alone with COUNT_ONLY set, and the bench
// drives its inputs as pip_top and its neighbours would. For every rule it plants one
// violation after a reset, from an idle, legal state, and then expects that rule's count to
// have risen and every other count to be unchanged; a legal sequence that uses every port
// (bursts with their responses, dispatch, resolution, commit, completion, a flush, scalar and
// ordering requests, translations, APB transfers) must raise no count. The rules on X values
// cannot fire in this two-state simulator and are reported as not exercised.
module tb_top_checker;
  import pip_cfg_pkg::*;
  import pip_pkg::*;

  localparam int unsigned N_RULES = 33;  // rules of pip_top_checker (checked at run time)

  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // pip_top ports as the checker sees them
  logic                   rst_n;
  logic                   disp_valid;
  logic                   disp_ready;
  logic [   IB_TAG_W-1:0] disp_tag;
  logic [           31:0] disp_insn;
  logic                   resol_valid;
  logic [   IB_TAG_W-1:0] resol_tag;
  logic [            1:0] resol_kind;
  logic [            4:0] resol_cause;
  logic [       XLEN-1:0] resol_tval;
  logic [       VL_W-1:0] resol_elem;
  logic                   commit_valid;
  logic                   flush_valid;
  logic [   IB_TAG_W-1:0] flush_tag;
  logic                   cpl_valid;
  logic [   IB_TAG_W-1:0] cpl_tag;
  logic                   sreq_valid;
  logic                   sreq_ready;
  logic [SCALAR_ID_W-1:0] sreq_id;
  logic                   srsp_valid;
  logic [SCALAR_ID_W-1:0] srsp_id;
  logic                   ord_valid;
  logic                   ord_store;
  logic [   IB_TAG_W-1:0] ord_tag;
  logic                   ord_ready;
  logic                   xreq_valid;
  logic                   xreq_ready;
  logic [      VPN_W-1:0] xreq_vpn;
  logic                   xreq_store;
  logic [            1:0] xreq_priv;
  logic                   xrsp_valid;
  logic                   mem_idle;
  logic                   awvalid;
  logic                   awready;
  logic [   AXI_ID_W-1:0] awid;
  logic [ AXI_ADDR_W-1:0] awaddr;
  logic [            7:0] awlen;
  logic [            2:0] awsize;
  logic [            1:0] awburst;
  logic                   wvalid;
  logic                   wready;
  logic [ AXI_DATA_W-1:0] wdata;
  logic [ AXI_STRB_W-1:0] wstrb;
  logic                   wlast;
  logic                   bvalid;
  logic                   bready;
  logic [   AXI_ID_W-1:0] bid;
  logic                   arvalid;
  logic                   arready;
  logic [   AXI_ID_W-1:0] arid;
  logic [ AXI_ADDR_W-1:0] araddr;
  logic [            7:0] arlen;
  logic [            2:0] arsize;
  logic [            1:0] arburst;
  logic                   rvalid;
  logic                   rready;
  logic [   AXI_ID_W-1:0] rid;
  logic                   rlast;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [           11:0] paddr;
  logic [           31:0] pwdata;
  logic                   pready;
  logic                   quiesce_req;
  logic                   quiesce_ack;

  pip_top_checker #(
      .COUNT_ONLY(1'b1)
  ) u_chk (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_disp_valid  (disp_valid),
      .o_disp_ready  (disp_ready),
      .o_disp_tag    (disp_tag),
      .i_disp_insn   (disp_insn),
      .o_resol_valid (resol_valid),
      .o_resol_tag   (resol_tag),
      .o_resol_kind  (resol_kind),
      .o_resol_cause (resol_cause),
      .o_resol_tval  (resol_tval),
      .o_resol_elem  (resol_elem),
      .i_commit_valid(commit_valid),
      .i_flush_valid (flush_valid),
      .i_flush_tag   (flush_tag),
      .o_cpl_valid   (cpl_valid),
      .o_cpl_tag     (cpl_tag),
      .i_sreq_valid  (sreq_valid),
      .o_sreq_ready  (sreq_ready),
      .i_sreq_id     (sreq_id),
      .o_srsp_valid  (srsp_valid),
      .o_srsp_id     (srsp_id),
      .i_ord_valid   (ord_valid),
      .i_ord_store   (ord_store),
      .i_ord_tag     (ord_tag),
      .o_ord_ready   (ord_ready),
      .o_xreq_valid  (xreq_valid),
      .i_xreq_ready  (xreq_ready),
      .o_xreq_vpn    (xreq_vpn),
      .o_xreq_store  (xreq_store),
      .o_xreq_priv   (xreq_priv),
      .i_xrsp_valid  (xrsp_valid),
      .o_mem_idle    (mem_idle),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (awready),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_awcache (4'b0011),
      .o_axi_awprot  (3'b010),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (wready),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .i_axi_bvalid  (bvalid),
      .o_axi_bready  (bready),
      .i_axi_bid     (bid),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (arready),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .o_axi_arcache (4'b0011),
      .o_axi_arprot  (3'b010),
      .i_axi_rvalid  (rvalid),
      .o_axi_rready  (rready),
      .i_axi_rid     (rid),
      .i_axi_rlast   (rlast),
      .i_apb_psel    (psel),
      .i_apb_penable (penable),
      .i_apb_pwrite  (pwrite),
      .i_apb_paddr   (paddr),
      .i_apb_pwdata  (pwdata),
      .i_apb_pstrb   (4'hf),
      .i_apb_pprot   (3'b000),
      .o_apb_pready  (pready),
      .i_quiesce_req (quiesce_req),
      .o_quiesce_ack (quiesce_ack)
  );

  localparam logic [31:0] INSN_VADD = 32'h0220_8057;  // vadd.vv v0, v2, v1
  localparam logic [31:0] INSN_VLE32 = 32'h0200_6007;  // vle32.v v0, (x0)
  localparam logic [2:0] SIZE_FULL = 3'($clog2(AXI_STRB_W));

  int unsigned errors = 0;

  // Idle, legal values of every input; a reset of two cycles.
  task automatic idle();
    disp_valid = 0;
    disp_ready = 1;
    disp_insn = INSN_VADD;
    resol_valid = 0;
    resol_tag = '0;
    resol_kind = RESOL_OK;
    resol_cause = '0;
    resol_tval = '0;
    resol_elem = '0;
    commit_valid = 0;
    flush_valid = 0;
    flush_tag = '0;
    cpl_valid = 0;
    cpl_tag = '0;
    sreq_valid = 0;
    sreq_ready = 1;
    sreq_id = '0;
    srsp_valid = 0;
    srsp_id = '0;
    ord_valid = 0;
    ord_store = 0;
    ord_tag = '0;
    ord_ready = 0;
    xreq_valid = 0;
    xreq_ready = 1;
    xreq_vpn = '0;
    xreq_store = 0;
    xreq_priv = '0;
    xrsp_valid = 0;
    mem_idle = 1;
    awvalid = 0;
    awready = 1;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = SIZE_FULL;
    awburst = 2'b01;
    wvalid = 0;
    wready = 1;
    wdata = '0;
    wstrb = '1;
    wlast = 0;
    bvalid = 0;
    bready = 1;
    bid = '0;
    arvalid = 0;
    arready = 1;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = SIZE_FULL;
    arburst = 2'b01;
    rvalid = 0;
    rready = 1;
    rid = '0;
    rlast = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pready = 1;
    quiesce_req = 0;
    quiesce_ack = 0;
  endtask

  // Values are driven after the falling edge; the checker samples at the rising edge.
  task automatic step(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic reset();
    step();
    idle();
    disp_tag = '0;
    rst_n = 0;
    step(2);
    rst_n = 1;
  endtask

  // One AXI write burst of len + 1 beats on id, then its response.
  task automatic write_burst(logic [AXI_ID_W-1:0] id, int unsigned len);
    awvalid = 1;
    awid = id;
    awlen = 8'(len);
    step();
    awvalid = 0;
    for (int unsigned b = 0; b <= len; b++) begin
      wvalid = 1;
      wlast  = b == len;
      wdata  = AXI_DATA_W'(b);
      step();
    end
    wvalid = 0;
    wlast  = 0;
    step();
    bvalid = 1;
    bid = id;
    step();
    bvalid = 0;
  endtask

  // One AXI read burst of len + 1 beats on id with its data.
  task automatic read_burst(logic [AXI_ID_W-1:0] id, int unsigned len);
    int unsigned start = 32'h1000 - (len + 1) * AXI_STRB_W;  // ends at the page boundary
    arvalid = 1;
    arid = id;
    arlen = 8'(len);
    araddr = AXI_ADDR_W'(start);
    step();
    arvalid = 0;
    step();
    for (int unsigned b = 0; b <= len; b++) begin
      rvalid = 1;
      rid = id;
      rlast = b == len;
      step();
    end
    rvalid = 0;
    rlast  = 0;
  endtask

  // Dispatch of one instruction with tag disp_tag (the VPU's o_disp_tag counts).
  task automatic dispatch(logic [31:0] insn);
    disp_valid = 1;
    disp_insn  = insn;
    step();
    disp_valid = 0;
    disp_tag   = disp_tag + 1'b1;
  endtask

  // A legal sequence over every port.
  task automatic legal();
    write_burst(1, 3);
    read_burst(2, 1);
    read_burst(2, 0);  // the ID is free again after its last beat
    // Two dispatches, resolution of both, commit of the first, flush of the second, completion
    dispatch(INSN_VADD);
    dispatch(INSN_VLE32);
    mem_idle = 0;
    resol_valid = 1;
    resol_tag = '0;
    step();
    resol_tag = 1;
    resol_kind = RESOL_TRIM;
    resol_elem = 3;
    commit_valid = 1;
    step();
    resol_valid = 0;
    resol_kind = RESOL_OK;
    resol_elem = 0;
    commit_valid = 0;
    flush_valid = 1;
    flush_tag = 1;
    step();
    flush_valid = 0;
    disp_tag = 1;
    cpl_valid = 1;
    cpl_tag = 0;
    step();
    cpl_valid = 0;
    mem_idle  = 1;
    // Every tag committed and not completed (IB and scoreboard full), then completed in order
    for (int unsigned i = 0; i < 2 * IB_DEPTH; i++) begin
      dispatch(INSN_VADD);
      resol_valid = 1;
      resol_tag = disp_tag - 1'b1;
      commit_valid = 1;
      step();
      resol_valid  = 0;
      commit_valid = 0;
    end
    for (int unsigned i = 0; i < 2 * IB_DEPTH; i++) begin
      cpl_valid = 1;
      cpl_tag   = IB_TAG_W'(1 + i);
      step();
    end
    cpl_valid = 0;
    // Scalar request and response; ordering request that waits, then proceeds
    sreq_valid = 1;
    sreq_id = 5;
    step();
    sreq_valid = 0;
    ord_valid = 1;
    ord_tag = 0;
    step(2);
    ord_ready = 1;
    srsp_valid = 1;
    srsp_id = 5;
    step();
    ord_valid  = 0;
    ord_ready  = 0;
    srsp_valid = 0;
    // Translation: one request waits a cycle, four outstanding, four responses
    xreq_valid = 1;
    xreq_ready = 0;
    step();
    xreq_ready = 1;
    step(4);
    xreq_valid = 0;
    xrsp_valid = 1;
    step(4);
    xrsp_valid = 0;
    // APB write, then a read right after it
    psel = 1;
    pwrite = 1;
    paddr = 12'h10;
    step();
    penable = 1;
    step();
    penable = 0;
    pwrite  = 0;
    paddr   = 12'h14;
    step();
    penable = 1;
    step();
    psel = 0;
    penable = 0;
    // Quiesce: ready falls after the request, ack after drain, not with ready
    quiesce_req = 1;
    step();
    disp_ready = 0;
    step();
    quiesce_ack = 1;
    step();
    quiesce_req = 0;
    step();
    quiesce_ack = 0;
    step();
    disp_ready = 1;
    step(2);
  endtask

  // The violation of one rule (numbered as chk_rule_e), planted after a reset. Each case
  // drives its cycles up to and including the violating one.
  task automatic plant(int unsigned rule);
    case (rule)
      0: begin  // R_AR_HOLD: ARVALID dropped before ARREADY
        arvalid = 1;
        arready = 0;
        step();
        arvalid = 0;
        step();
      end
      1: begin  // R_AW_HOLD: AWADDR changed while waiting for AWREADY
        awvalid = 1;
        awready = 0;
        step();
        awaddr = AXI_ADDR_W'(32'h40);
        step();
      end
      2: begin  // R_W_HOLD: WDATA changed while waiting for WREADY
        awvalid = 1;
        step();
        awvalid = 0;
        wvalid  = 1;
        wlast   = 1;
        wready  = 0;
        step();
        wdata = '1;
        step();
      end
      3: begin  // R_AR_BURST: a two-beat burst that crosses a 4 KiB boundary
        arvalid = 1;
        arlen   = 1;
        araddr  = AXI_ADDR_W'(32'h1000 - AXI_STRB_W);
        step();
      end
      4: begin  // R_AW_BURST: a FIXED burst
        awvalid = 1;
        awburst = 2'b00;
        step();
      end
      5: begin  // R_AR_ID: a second read burst on an ID with one outstanding
        arvalid = 1;
        arid = 3;
        step(2);
      end
      6: begin  // R_W_ORDER: a W beat before any AW
        wvalid = 1;
        wlast  = 1;
        step();
      end
      7: begin  // R_WLAST: WLAST on the first beat of a two-beat burst
        awvalid = 1;
        awlen   = 1;
        step();
        awvalid = 0;
        wvalid  = 1;
        wlast   = 1;
        step();
      end
      8: begin  // R_WR_LIMIT: WR_BURSTS + 1 write bursts outstanding (no B)
        for (int unsigned i = 0; i <= WR_BURSTS; i++) begin
          awvalid = 1;
          step();
          awvalid = 0;
          wvalid  = 1;
          wlast   = 1;
          step();
          wvalid = 0;
          wlast  = 0;
        end
        step();
      end
      9: begin  // R_RB_READY: RREADY low
        rready = 0;
        step();
      end
      10: begin  // R_R_ID: an R beat with no read burst outstanding
        rvalid = 1;
        rlast  = 1;
        step();
      end
      11: begin  // R_RLAST: RLAST missing on the last beat of a one-beat burst
        arvalid = 1;
        step();
        arvalid = 0;
        rvalid  = 1;
        rlast   = 0;
        step();
      end
      12: begin  // R_B_ID: a write response with no write burst
        bvalid = 1;
        step();
      end
      14: begin  // R_DISP_TAG: o_disp_tag moves without a handshake
        disp_tag = 2;
        step();
      end
      15: begin  // R_QUIESCE: dispatch ready in the cycle after a quiesce request
        disp_ready  = 0;
        quiesce_req = 1;
        step();
        disp_ready = 1;
        step();
      end
      16: begin  // R_RESOL_ORDER: a resolution with nothing dispatched
        resol_valid = 1;
        step();
      end
      17: begin  // R_RESOL_FIELDS: OK with a cause
        dispatch(INSN_VADD);
        resol_valid = 1;
        resol_cause = 5;
        step();
      end
      18: begin  // R_COMMIT: commit of an instruction whose resolution was not shown
        dispatch(INSN_VADD);
        commit_valid = 1;
        step();
      end
      19: begin  // R_FLUSH: flush of a tag never dispatched (the dispatch tag rewinds to it)
        flush_valid = 1;
        flush_tag   = 3;
        step();
        disp_tag = 3;
      end
      20: begin  // R_CPL_ORDER: completion of an instruction not committed
        dispatch(INSN_VADD);
        cpl_valid = 1;
        step();
      end
      21: begin  // R_SREQ_ID: a scalar request id reused while outstanding
        sreq_valid = 1;
        sreq_id = 7;
        step(2);
      end
      22: begin  // R_SRSP_ID: a scalar response with no request
        srsp_valid = 1;
        srsp_id = 2;
        step();
      end
      23: begin  // R_ORD_HOLD: ordering tag changed while the request waits
        ord_valid = 1;
        ord_tag   = 1;
        step();
        ord_tag = 2;
        step();
      end
      24: begin  // R_MEM_IDLE: memory idle high after a vector load's dispatch
        dispatch(INSN_VLE32);
        step();
      end
      26: begin  // R_XREQ_HOLD: translation request dropped before ready
        xreq_valid = 1;
        xreq_ready = 0;
        step();
        xreq_valid = 0;
        step();
      end
      27: begin  // R_XLATE_LIMIT: XLATE_OUTSTANDING + 1 requests outstanding
        xreq_valid = 1;
        step(XLATE_OUTSTANDING + 1);
        xreq_valid = 0;
        step();
      end
      28: begin  // R_XRSP_NONE: a translation response with no request
        xrsp_valid = 1;
        step();
      end
      29: begin  // R_APB_PHASE: PENABLE without PSEL
        penable = 1;
        step();
      end
      30: begin  // R_APB_HOLD: PADDR changed between setup and access phase
        psel  = 1;
        paddr = 12'h10;
        step();
        penable = 1;
        paddr   = 12'h20;
        step();
      end
      31: begin  // R_APB_READY: an access phase without PREADY
        psel = 1;
        step();
        penable = 1;
        pready  = 0;
        step();
      end
      13, 25, 32: begin  // R_AXI_X, R_HOST_X, R_APB_X: not exercised (two-state simulation)
      end
      default: begin
        $display("TEST FAILED: no planted violation for rule %0d", rule);
        errors++;
      end
    endcase
    idle();
    step(2);
  endtask

  function automatic bit x_rule(int unsigned rule);
    return rule == 13 || rule == 25 || rule == 32;
  endfunction

  initial begin
    int unsigned n_prev[N_RULES];
    rst_n = 0;
    idle();
    if ($size(u_chk.n_fail) != N_RULES) begin
      $display("TEST FAILED: the checker has %0d rules, the bench plants %0d", $size(u_chk.n_fail),
               N_RULES);
      $finish;
    end
    reset();
    legal();
    for (int unsigned r = 0; r < N_RULES; r++) begin
      if (u_chk.n_fail[r] != 0) begin
        $display("TEST FAILED: rule %0d fired on the legal sequence", r);
        errors++;
      end
    end
    for (int unsigned r = 0; r < N_RULES; r++) begin
      reset();  // the state a planted violation leaves behind may fire until the reset
      for (int unsigned i = 0; i < N_RULES; i++) n_prev[i] = u_chk.n_fail[i];
      plant(r);
      for (int unsigned i = 0; i < N_RULES; i++) begin
        if (i == r && !x_rule(r) && u_chk.n_fail[i] == n_prev[i]) begin
          $display("TEST FAILED: planted violation of rule %0d did not fire", r);
          errors++;
        end else if (i != r && u_chk.n_fail[i] != n_prev[i]) begin
          $display("TEST FAILED: planted violation of rule %0d also fired rule %0d", r, i);
          errors++;
        end
      end
      if (x_rule(r)) $display("rule %0d (X values) not exercised: two-state simulation", r);
      else $display("rule %0d fired by its planted violation", r);
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end
endmodule : tb_top_checker
