// Unit test of pip_perm (doc/units/perm.rst) against the reference model over DPI
// (perm_test, perm_gen, perm_plan, perm_sb). Plusargs: +seed=<n>,
// +mode=random|reset|latency|throughput, +insns=<n> (default 3000), +dec_ranges=1 (scoreboard
// ranges from the decoded nonseq flags only, see perm_sb).
module tb_perm;
  logic        clk;
  int unsigned seed;
  int unsigned insns;
  string       mode;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  perm_if if_perm (.clk(clk));

  pip_perm u_dut (
      .i_clk       (clk),
      .i_rst_n     (if_perm.rst_n),
      // issue (the bench as the scheduler)
      .i_iss_valid (if_perm.iss_valid),
      .o_iss_ready (if_perm.iss_ready),
      .i_iss       (if_perm.iss),
      // hazard check (perm_sb answers o_hz_req in its cycle; the look-ahead request is unused)
      .o_hz_req    (if_perm.hz_req),
      .o_hz_nxt    (if_perm.hz_nxt),
      .i_hz_ok     (if_perm.hz_ok),
      // VRF read port and v0 copy
      .o_rreq      (if_perm.rreq),
      .i_rgnt      (if_perm.rgnt),
      .i_rrsp      (if_perm.rrsp),
      .i_v0        (if_perm.v0),
      // writeback
      .o_res       (if_perm.res),
      .i_res_credit(if_perm.res_credit),
      // status
      .o_idle      (if_perm.idle)
  );

  initial begin
    perm_test t_perm;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("insns=%d", insns)) insns = 3000;
    void'($urandom(seed));
    $display("tb_perm: seed %0d, mode %s, %0d instructions", seed, mode, insns);
    t_perm = new(if_perm, mode);
    t_perm.run(insns);
    if (t_perm.errors == 0 && t_perm.n_words > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors against the reference model and the specification",
             t_perm.errors);
    end
  end

endmodule
