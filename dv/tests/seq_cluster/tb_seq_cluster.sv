// Unit test of pip_seq for the shared cluster's channels (the sequencer specification and
// the shared cluster specification): pip_seq #(1) (ARITH1) and pip_seq #(2) (ARITH2) drive one
// pip_cluster_lane per lane; ARITH1's i_fu_ready and responses come from pip_cluster_a1, which
// also joins the dividers' results; ARITH2's i_fu_ready is a bench register (cl_if.a2_ready)
// in place of the scalar port's. cl_test checks the selected channel against the reference
// model over DPI; the other channel stays idle. Lane 0's scalar slots are driven by
// cl_scalar. With +ch=3 both channels run at once, each checked by its own cl_test with its
// own model instance and VRF image (they share only the lanes). Plusargs: +ch=1|2|3,
// +seed=<n>, +mode=random|latency|throughput, +insns=<n> (ARITH1 half of it with +ch=3),
// +scalar=0|1, +sweep=0|1, +lmul=<n> (throughput stream), +max_print=<n>.
module tb_seq_cluster;
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;

  logic        clk;
  int unsigned seed;
  int unsigned insns;
  int unsigned ch;
  int unsigned scalar;
  int unsigned sweep;
  string       mode;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  seq_if if_a1 (.clk(clk));
  seq_if if_a2 (.clk(clk));
  cl_if if_cl (.clk(clk));

  pip_fu_req_t a1_req      [NLANES];
  pip_fu_rsp_t a1_rsp      [NLANES];
  logic        a1_ready;
  pip_fu_req_t a2_req      [NLANES];
  pip_fu_rsp_t a2_rsp      [NLANES];
  pip_fu_rsp_t mul_rsp     [NLANES];
  logic        div_valid   [NLANES];
  pip_fu_rsp_t div_rsp     [NLANES];
  logic        div_busy    [NLANES];
  logic        div_ack;
  logic        s_rsp_valid [NLANES];
  pip_fu_rsp_t s_rsp       [NLANES];
  logic        sd_ready    [NLANES];
  logic        sd_rsp_valid[NLANES];
  pip_fu_rsp_t sd_rsp      [NLANES];

  // ---- ARITH1 sequencer
  pip_seq #(
      .CH(1)
  ) u_a1 (
      .i_clk       (clk),
      .i_rst_n     (if_a1.rst_n),
      .i_iss_valid (if_a1.iss_valid),
      .o_iss_ready (if_a1.iss_ready),
      .i_iss       (if_a1.iss),
      .o_hz_req    (if_a1.hz_req),
      .o_hz_nxt    (if_a1.hz_nxt),
      .i_hz_ok     (if_a1.hz_ok),
      .o_rreq      (if_a1.rreq),
      .i_rgnt      (if_a1.rgnt),
      .i_rrsp      (if_a1.rrsp),
      .i_v0        (if_a1.v0),
      .o_fu_req    (a1_req),
      .i_fu_ready  (a1_ready),
      .i_fu_rsp    (a1_rsp),
      .o_res       (if_a1.res),
      .i_res_credit(if_a1.res_credit),
      .o_idle      (if_a1.idle)
  );

  // ---- ARITH2 sequencer
  pip_seq #(
      .CH(2)
  ) u_a2 (
      .i_clk       (clk),
      .i_rst_n     (if_a2.rst_n),
      .i_iss_valid (if_a2.iss_valid),
      .o_iss_ready (if_a2.iss_ready),
      .i_iss       (if_a2.iss),
      .o_hz_req    (if_a2.hz_req),
      .o_hz_nxt    (if_a2.hz_nxt),
      .i_hz_ok     (if_a2.hz_ok),
      .o_rreq      (if_a2.rreq),
      .i_rgnt      (if_a2.rgnt),
      .i_rrsp      (if_a2.rrsp),
      .i_v0        (if_a2.v0),
      .o_fu_req    (a2_req),
      .i_fu_ready  (if_cl.a2_ready),
      .i_fu_rsp    (a2_rsp),
      .o_res       (if_a2.res),
      .i_res_credit(if_a2.res_credit),
      .o_idle      (if_a2.idle)
  );

  // ---- ARITH1 control: ready, join of the dividers' results
  pip_cluster_a1 u_a1ctl (
      .i_clk       (clk),
      .i_rst_n     (if_a1.rst_n),
      .i_fu_req    (a1_req),
      .o_fu_ready  (a1_ready),
      .o_fu_rsp    (a1_rsp),
      .i_s_mul_hold(if_cl.s_mul_hold),
      .i_mul_rsp   (mul_rsp),
      .i_div_valid (div_valid),
      .i_div_rsp   (div_rsp),
      .i_div_busy  (div_busy),
      .o_div_ack   (div_ack)
  );

  // ---- lanes; the scalar slots exist in lane 0 only
  for (genvar l = 0; l < NLANES; l++) begin : g_lane
    logic              s_valid;
    logic        [2:0] s_sel;
    pip_fu_req_t       s_req;
    logic              sd_valid;
    pip_fu_req_t       sd_req;
    logic              sd_rsp_ready;
    assign s_valid = (l == 0) ? if_cl.s_valid : 1'b0;
    assign s_req   = (l == 0) ? if_cl.s_req : '0;
    // One valid per unit, indexed by pip_cl_unit_e (the lane's scalar slot select)
    for (genvar u = 0; u < 3; u++) begin : g_sel
      assign s_sel[u] = s_valid && (if_cl.s_unit == pip_cl_unit_e'(u));
    end
    assign sd_valid     = (l == 0) ? if_cl.sd_valid : 1'b0;
    assign sd_req       = (l == 0) ? if_cl.sd_req : '0;
    assign sd_rsp_ready = (l == 0) ? if_cl.sd_rsp_ready : 1'b0;
    pip_cluster_lane u_lane (
        .i_clk         (clk),
        .i_rst_n       (if_a1.rst_n),
        .i_unit_clk_en (4'b1111),
        .i_scan_en     (1'b0),
        .i_mbist_en    (1'b0),
        .i_a1_req      (a1_req[l]),
        .o_a1_rsp      (mul_rsp[l]),
        .o_a1_div_valid(div_valid[l]),
        .o_a1_div_rsp  (div_rsp[l]),
        .i_a1_div_ack  (div_ack),
        .o_a1_div_busy (div_busy[l]),
        .i_a2_req      (a2_req[l]),
        .o_a2_rsp      (a2_rsp[l]),
        .i_s_sel       (s_sel),
        .i_s_req       (s_req),
        .o_s_rsp_valid (s_rsp_valid[l]),
        .o_s_rsp       (s_rsp[l]),
        .i_sd_valid    (sd_valid),
        .o_sd_ready    (sd_ready[l]),
        .i_sd_req      (sd_req),
        .o_sd_rsp_valid(sd_rsp_valid[l]),
        .i_sd_rsp_ready(sd_rsp_ready),
        .o_sd_rsp      (sd_rsp[l])
    );
  end

  // ---- monitored signals
  assign if_cl.a1_req_l     = a1_req;
  assign if_cl.a1_rsp_l     = a1_rsp;
  assign if_cl.a2_req_l     = a2_req;
  assign if_cl.a2_rsp_l     = a2_rsp;
  assign if_cl.a1_req_valid = a1_req[0].valid;
  assign if_cl.a1_req_op    = a1_req[0].op;
  assign if_cl.a1_ready     = a1_ready;
  assign if_cl.a1_rsp_valid = a1_rsp[0].valid;
  assign if_cl.a2_req_valid = a2_req[0].valid;
  assign if_cl.a2_rsp_valid = a2_rsp[0].valid;
  assign if_cl.s_rsp_valid  = s_rsp_valid[0];
  assign if_cl.s_rsp        = s_rsp[0];
  assign if_cl.sd_ready     = sd_ready[0];
  assign if_cl.sd_rsp_valid = sd_rsp_valid[0];
  assign if_cl.sd_rsp       = sd_rsp[0];
  assign if_a1.fu_req_valid = a1_req[0].valid;
  assign if_a2.fu_req_valid = a2_req[0].valid;

  // A scalar result outside lane 0 is a routing error.
  always_ff @(posedge clk) begin
    for (int l = 1; l < NLANES; l++) begin
      if (if_a1.rst_n === 1'b1 && (s_rsp_valid[l] === 1'b1 || sd_rsp_valid[l] === 1'b1)) begin
        $error("TEST FAILED: scalar result in lane %0d", l);
      end
    end
  end

  initial begin
    cl_test t_cl;
    cl_test t_a1;  // +ch=3: both channels at once, each with its own model and VRF image
    virtual seq_if v_act;
    virtual seq_if v_idle;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("insns=%d", insns)) insns = 2000;
    if (!$value$plusargs("ch=%d", ch)) ch = 2;
    if (!$value$plusargs("scalar=%d", scalar)) scalar = 0;
    if (!$value$plusargs("sweep=%d", sweep)) sweep = (mode == "random") ? 1 : 0;
    void'($urandom(seed));
    $display("tb_seq_cluster: ARITH%0d, seed %0d, mode %s, %0d instructions, scalar %0d, sweep %0d",
             ch, seed, mode, insns, scalar, sweep);
    if (ch < 1 || ch > 3) $fatal(1, "TEST FAILED: +ch=%0d is not 1, 2 or 3", ch);
    if (ch == 3 && scalar != 0) $fatal(1, "TEST FAILED: +ch=3 runs without scalar slots");
    if (ch == 1) begin
      v_act  = if_a1;
      v_idle = if_a2;
    end else begin
      v_act  = if_a2;
      v_idle = if_a1;
      if (ch == 3) v_idle = null;
    end
    t_cl = new(v_act, v_idle, if_cl, (ch == 1) ? 1 : 2, mode, scalar != 0, sweep != 0);
    if (ch == 3) begin
      t_a1 = new(if_a1, null, if_cl, 1, mode, 1'b0, sweep != 0);
      fork
        t_cl.run(insns);
        t_a1.run(insns / 2);
      join
    end else begin
      t_cl.run(insns);
    end
    if (t_cl.errors == 0 && t_cl.n_words > 0 && (ch != 3 || (t_a1.errors == 0 &&
                                                            t_a1.n_words > 0))) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: errors against the reference model and the specification");
    end
  end

endmodule
