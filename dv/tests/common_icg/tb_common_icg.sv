// Unit test of the behavioural pip_icg against the common-cells specification
// (common_icg_test). Plusargs: +seed=<n>, +cycles=<n> (default 5000).
module tb_common_icg;

  logic        clk;
  int unsigned seed;
  int unsigned cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  common_icg_if if_icg (.clk(clk));

  pip_icg u_icg (
      .i_clk    (clk),
      .i_en     (if_icg.en),
      .i_test_en(if_icg.test_en),
      .o_clk    (if_icg.gclk)
  );

  initial begin
    common_icg_test t_icg;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    void'($urandom(seed));
    $display("tb_common_icg: seed %0d, %0d cycles", seed, cycles);
    t_icg = new(if_icg);
    t_icg.run(cycles);
    // $finish does not end the process at once: the failure branch must be an else.
    if (t_icg.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d clock-gate errors", t_icg.errors);
    end
  end

endmodule
