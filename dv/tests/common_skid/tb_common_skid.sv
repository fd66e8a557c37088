// Unit test of pip_skid against the common-cells specification: two instances (8 and 67 bits)
// with random valid/ready traffic, full-rate phases and a reset in the middle, checked cycle
// by cycle against a model of the output and skid registers (common_skid_test).
// Plusargs: +seed=<n>, +cycles=<n> (default 5000).
module tb_common_skid;

  logic        clk;
  int unsigned seed;
  int unsigned cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  common_skid_if #(.WIDTH(8)) if_w8 (.clk(clk));
  common_skid_if #(.WIDTH(67)) if_w67 (.clk(clk));

  pip_skid #(
      .WIDTH(8)
  ) u_w8 (
      .i_clk  (clk),
      .i_rst_n(if_w8.rst_n),
      .i_valid(if_w8.in_valid),
      .o_ready(if_w8.in_ready),
      .i_data (if_w8.in_data),
      .o_valid(if_w8.out_valid),
      .i_ready(if_w8.out_ready),
      .o_data (if_w8.out_data)
  );

  pip_skid #(
      .WIDTH(67)
  ) u_w67 (
      .i_clk  (clk),
      .i_rst_n(if_w67.rst_n),
      .i_valid(if_w67.in_valid),
      .o_ready(if_w67.in_ready),
      .i_data (if_w67.in_data),
      .o_valid(if_w67.out_valid),
      .i_ready(if_w67.out_ready),
      .o_data (if_w67.out_data)
  );

  initial begin
    common_skid_test #(8)  t_w8;
    common_skid_test #(67) t_w67;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    void'($urandom(seed));
    $display("tb_common_skid: seed %0d, %0d cycles", seed, cycles);
    t_w8  = new("width8", if_w8);
    t_w67 = new("width67", if_w67);
    fork
      t_w8.run(cycles);
      t_w67.run(cycles);
    join
    // $finish does not end the process at once: the failure branch must be an else.
    if (t_w8.errors + t_w67.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the model", t_w8.errors + t_w67.errors);
    end
  end

endmodule
