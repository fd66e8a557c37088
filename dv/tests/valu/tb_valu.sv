// Unit test of pip_valu_lane (doc/units/valu.rst) against the C++ reference model over DPI:
// every operation at every element width, latency 2, one micro-op per cycle (valu_test).
// Plusargs: +seed=<n>, +per_shape=<n> (default 40), +rand_items=<n> (default 3000).
module tb_valu;

  logic        clk;
  int unsigned seed;
  int unsigned per_shape;
  int unsigned rand_items;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  valu_if if_valu (.clk(clk));

  pip_valu_lane u_dut (
      .i_clk  (clk),
      .i_rst_n(if_valu.rst_n),
      .i_req  (if_valu.req),
      .o_rsp  (if_valu.rsp)
  );

  initial begin
    valu_test t_valu;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("per_shape=%d", per_shape)) per_shape = 40;
    if (!$value$plusargs("rand_items=%d", rand_items)) rand_items = 3000;
    void'($urandom(seed));
    $display("tb_valu: seed %0d", seed);
    t_valu = new(if_valu);
    t_valu.run(per_shape, rand_items);
    if (t_valu.errors == 0 && t_valu.n_checked > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the reference model", t_valu.errors);
    end
  end

endmodule
