// Unit test of pip_credit_cnt against the common-cells specification. Four instances
// (CREDITS/GIVE_W 1/1, 4/1, 7/3 and 24/2) take and return credits at random legal rates with
// a reset in the middle; count and avail are checked every cycle (common_credit_test).
// Plusargs: +seed=<n>, +cycles=<n> (default 5000).
module tb_common_credit;

  logic        clk;
  int unsigned seed;
  int unsigned cycles;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  common_credit_if #(
      .GIVE_W(1),
      .CNT_W (1)
  ) if_c1 (
      .clk(clk)
  );
  common_credit_if #(
      .GIVE_W(1),
      .CNT_W (3)
  ) if_c4 (
      .clk(clk)
  );
  common_credit_if #(
      .GIVE_W(3),
      .CNT_W (3)
  ) if_c7 (
      .clk(clk)
  );
  common_credit_if #(
      .GIVE_W(2),
      .CNT_W (5)
  ) if_c24 (
      .clk(clk)
  );

  `define COMMON_CREDIT_DUT(NAME, C, G, IF) \
    pip_credit_cnt #( \
        .CREDITS(C), \
        .GIVE_W (G) \
    ) NAME ( \
        .i_clk  (clk), \
        .i_rst_n(IF.rst_n), \
        .i_take (IF.take), \
        .i_give (IF.give), \
        .o_avail(IF.avail), \
        .o_count(IF.count) \
    );

  `COMMON_CREDIT_DUT(u_c1, 1, 1, if_c1)
  `COMMON_CREDIT_DUT(u_c4, 4, 1, if_c4)
  `COMMON_CREDIT_DUT(u_c7, 7, 3, if_c7)
  `COMMON_CREDIT_DUT(u_c24, 24, 2, if_c24)
  `undef COMMON_CREDIT_DUT

  initial begin
    common_credit_test #(1, 1)  t_c1;
    common_credit_test #(4, 1)  t_c4;
    common_credit_test #(7, 3)  t_c7;
    common_credit_test #(24, 2) t_c24;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    void'($urandom(seed));
    $display("tb_common_credit: seed %0d, %0d cycles", seed, cycles);
    t_c1  = new("credits1", if_c1);
    t_c4  = new("credits4", if_c4);
    t_c7  = new("credits7_give3", if_c7);
    t_c24 = new("credits24_give2", if_c24);
    fork
      t_c1.run(cycles);
      t_c4.run(cycles);
      t_c7.run(cycles);
      t_c24.run(cycles);
    join
    errors = t_c1.errors + t_c4.errors + t_c7.errors + t_c24.errors;
    // $finish does not end the process at once: the failure branch must be an else.
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the credit model", errors);
    end
  end

endmodule
