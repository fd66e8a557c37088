// Unit test of pip_arb_rr and pip_arb_age against the common-cells specification.
// Round-robin: N = 1, 3, 4 and 5 advancing on every grant, N = 2, 5 and 8 advancing on
// accept, with random and persistent requesters and a reset in the middle (common_arb_rr_test).
// Oldest-first: N = 1, 4, 6 and 8 with 1- to 4-bit ages (common_arb_age_test).
// Plusargs: +seed=<n>, +cycles=<n> (default 5000).
module tb_common_arb;

  logic        clk;
  int unsigned seed;
  int unsigned cycles;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `define COMMON_ARB_RR(NAME, NR, ADV_R) \
    common_arb_rr_if #(.N(NR), .IDX_W((NR > 1) ? $clog2(NR) : 1)) if_``NAME (.clk(clk)); \
    pip_arb_rr #( \
        .N                (NR), \
        .ADVANCE_ON_ACCEPT(ADV_R) \
    ) u_``NAME ( \
        .i_clk      (clk), \
        .i_rst_n    (if_``NAME.rst_n), \
        .i_req      (if_``NAME.req), \
        .i_accept   (if_``NAME.accept), \
        .o_grant    (if_``NAME.grant), \
        .o_grant_idx(if_``NAME.grant_idx), \
        .o_valid    (if_``NAME.valid) \
    );

  `define COMMON_ARB_AGE(NAME, NR, AW) \
    common_arb_age_if #(.N(NR), .AGE_W(AW), .IDX_W((NR > 1) ? $clog2(NR) : 1)) if_``NAME ( \
        .clk(clk) \
    ); \
    pip_arb_age #( \
        .N    (NR), \
        .AGE_W(AW) \
    ) u_``NAME ( \
        .i_clk      (clk), \
        .i_rst_n    (if_``NAME.rst_n), \
        .i_req      (if_``NAME.req), \
        .i_age      (if_``NAME.age), \
        .o_grant    (if_``NAME.grant), \
        .o_grant_idx(if_``NAME.grant_idx), \
        .o_valid    (if_``NAME.valid) \
    );

  `COMMON_ARB_RR(rr1, 1, 1'b0)
  `COMMON_ARB_RR(rr3, 3, 1'b0)
  `COMMON_ARB_RR(rr4, 4, 1'b0)
  `COMMON_ARB_RR(rr5, 5, 1'b0)
  `COMMON_ARB_RR(rr2_acc, 2, 1'b1)
  `COMMON_ARB_RR(rr5_acc, 5, 1'b1)
  `COMMON_ARB_RR(rr8_acc, 8, 1'b1)
  `COMMON_ARB_AGE(age1, 1, 3)
  `COMMON_ARB_AGE(age4, 4, 3)
  `COMMON_ARB_AGE(age6, 6, 1)
  `COMMON_ARB_AGE(age8, 8, 4)
  `undef COMMON_ARB_RR
  `undef COMMON_ARB_AGE

  initial begin
    common_arb_rr_test #(1, 1'b0) t_rr1;
    common_arb_rr_test #(3, 1'b0) t_rr3;
    common_arb_rr_test #(4, 1'b0) t_rr4;
    common_arb_rr_test #(5, 1'b0) t_rr5;
    common_arb_rr_test #(2, 1'b1) t_rr2_acc;
    common_arb_rr_test #(5, 1'b1) t_rr5_acc;
    common_arb_rr_test #(8, 1'b1) t_rr8_acc;
    common_arb_age_test #(1, 3)   t_age1;
    common_arb_age_test #(4, 3)   t_age4;
    common_arb_age_test #(6, 1)   t_age6;
    common_arb_age_test #(8, 4)   t_age8;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    void'($urandom(seed));
    $display("tb_common_arb: seed %0d, %0d cycles", seed, cycles);
    t_rr1     = new("rr_n1", if_rr1);
    t_rr3     = new("rr_n3", if_rr3);
    t_rr4     = new("rr_n4", if_rr4);
    t_rr5     = new("rr_n5", if_rr5);
    t_rr2_acc = new("rr_n2_accept", if_rr2_acc);
    t_rr5_acc = new("rr_n5_accept", if_rr5_acc);
    t_rr8_acc = new("rr_n8_accept", if_rr8_acc);
    t_age1    = new("age_n1", if_age1);
    t_age4    = new("age_n4", if_age4);
    t_age6    = new("age_n6_w1", if_age6);
    t_age8    = new("age_n8_w4", if_age8);
    fork
      t_rr1.run(cycles);
      t_rr3.run(cycles);
      t_rr4.run(cycles);
      t_rr5.run(cycles);
      t_rr2_acc.run(cycles);
      t_rr5_acc.run(cycles);
      t_rr8_acc.run(cycles);
      t_age1.run(cycles);
      t_age4.run(cycles);
      t_age6.run(cycles);
      t_age8.run(cycles);
    join
    errors = t_rr1.errors + t_rr3.errors + t_rr4.errors + t_rr5.errors + t_rr2_acc.errors +
        t_rr5_acc.errors + t_rr8_acc.errors + t_age1.errors + t_age4.errors + t_age6.errors +
        t_age8.errors;
    // $finish does not end the process at once: the failure branch must be an else.
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the arbiter models", errors);
    end
  end

endmodule
