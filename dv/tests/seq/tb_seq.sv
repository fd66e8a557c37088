// Unit test of pip_seq (ARITH0, doc/units/seq.rst) with one pip_valu_lane per lane, against
// the reference model over DPI (seq_test, seq_gen). Plusargs: +seed=<n>,
// +mode=random|latency|throughput, +insns=<n> (default 3000).
module tb_seq;
  import pip_cfg_pkg::*;
  import pip_pkg::*;

  logic        clk;
  int unsigned seed;
  int unsigned insns;
  string       mode;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  seq_if if_seq (.clk(clk));

  pip_valu_pkg::pip_fu_req_t fu_req[NLANES];
  pip_valu_pkg::pip_fu_rsp_t fu_rsp[NLANES];

  pip_seq #(
      .CH(0)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (if_seq.rst_n),
      .i_iss_valid (if_seq.iss_valid),
      .o_iss_ready (if_seq.iss_ready),
      .i_iss       (if_seq.iss),
      .o_hz_req    (if_seq.hz_req),
      .o_hz_nxt    (if_seq.hz_nxt),
      .i_hz_ok     (if_seq.hz_ok),
      .o_rreq      (if_seq.rreq),
      .i_rgnt      (if_seq.rgnt),
      .i_rrsp      (if_seq.rrsp),
      .i_v0        (if_seq.v0),
      .o_fu_req    (fu_req),
      .i_fu_ready  (1'b1),
      .i_fu_rsp    (fu_rsp),
      .o_res       (if_seq.res),
      .i_res_credit(if_seq.res_credit),
      .o_idle      (if_seq.idle)
  );

  for (genvar l = 0; l < NLANES; l++) begin : g_lane
    pip_valu_lane u_valu (
        .i_clk  (clk),
        .i_rst_n(if_seq.rst_n),
        .i_req  (fu_req[l]),
        .o_rsp  (fu_rsp[l])
    );
  end

  assign if_seq.fu_req_valid = fu_req[0].valid;

  initial begin
    seq_test t_seq;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("insns=%d", insns)) insns = 3000;
    void'($urandom(seed));
    $display("tb_seq: seed %0d, mode %s, %0d instructions", seed, mode, insns);
    t_seq = new(if_seq, mode);
    t_seq.run(insns);
    if (t_seq.errors == 0 && t_seq.n_words > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the reference model", t_seq.errors);
    end
  end

endmodule
