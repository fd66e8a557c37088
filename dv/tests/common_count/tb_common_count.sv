// Unit test of pip_popcount (WIDTH 1, 7, 12, 64) and pip_lzc (WIDTH 1, 5, 12, 64, leading
// and trailing) against the common-cells specification: exhaustive at small widths, walking
// and random patterns at 64 bits (common_popcount_test, common_lzc_test).
// Plusargs: +seed=<n>, +vectors=<n> (default 3000 random words per 64-bit instance).
module tb_common_count;

  int unsigned seed;
  int unsigned vectors;
  int unsigned errors;

  `define COMMON_POPCOUNT(NAME, W) \
    common_count_if #(.WIDTH(W), .CNT_W($clog2(W + 1))) if_``NAME (); \
    assign if_``NAME.zero = 1'b0; \
    pip_popcount #( \
        .WIDTH(W) \
    ) u_``NAME ( \
        .i_data (if_``NAME.data), \
        .o_count(if_``NAME.count) \
    );

  `define COMMON_LZC(NAME, W, TR) \
    common_count_if #(.WIDTH(W), .CNT_W((W > 1) ? $clog2(W) : 1)) if_``NAME (); \
    pip_lzc #( \
        .WIDTH   (W), \
        .TRAILING(TR) \
    ) u_``NAME ( \
        .i_data (if_``NAME.data), \
        .o_count(if_``NAME.count), \
        .o_zero (if_``NAME.zero) \
    );

  `COMMON_POPCOUNT(pop1, 1)
  `COMMON_POPCOUNT(pop7, 7)
  `COMMON_POPCOUNT(pop12, 12)
  `COMMON_POPCOUNT(pop64, 64)
  `COMMON_LZC(lzc1, 1, 1'b0)
  `COMMON_LZC(lzc5, 5, 1'b0)
  `COMMON_LZC(lzc12, 12, 1'b0)
  `COMMON_LZC(lzc64, 64, 1'b0)
  `COMMON_LZC(tzc1, 1, 1'b1)
  `COMMON_LZC(tzc5, 5, 1'b1)
  `COMMON_LZC(tzc12, 12, 1'b1)
  `COMMON_LZC(tzc64, 64, 1'b1)
  `undef COMMON_POPCOUNT
  `undef COMMON_LZC

  initial begin
    common_popcount_test #(1)   t_pop1;
    common_popcount_test #(7)   t_pop7;
    common_popcount_test #(12)  t_pop12;
    common_popcount_test #(64)  t_pop64;
    common_lzc_test #(1, 1'b0)  t_lzc1;
    common_lzc_test #(5, 1'b0)  t_lzc5;
    common_lzc_test #(12, 1'b0) t_lzc12;
    common_lzc_test #(64, 1'b0) t_lzc64;
    common_lzc_test #(1, 1'b1)  t_tzc1;
    common_lzc_test #(5, 1'b1)  t_tzc5;
    common_lzc_test #(12, 1'b1) t_tzc12;
    common_lzc_test #(64, 1'b1) t_tzc64;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%d", vectors)) vectors = 3000;
    void'($urandom(seed));
    $display("tb_common_count: seed %0d, %0d vectors", seed, vectors);
    t_pop1  = new("popcount1", if_pop1);
    t_pop7  = new("popcount7", if_pop7);
    t_pop12 = new("popcount12", if_pop12);
    t_pop64 = new("popcount64", if_pop64);
    t_lzc1  = new("lzc1", if_lzc1);
    t_lzc5  = new("lzc5", if_lzc5);
    t_lzc12 = new("lzc12", if_lzc12);
    t_lzc64 = new("lzc64", if_lzc64);
    t_tzc1  = new("tzc1", if_tzc1);
    t_tzc5  = new("tzc5", if_tzc5);
    t_tzc12 = new("tzc12", if_tzc12);
    t_tzc64 = new("tzc64", if_tzc64);
    t_pop1.run(vectors);
    t_pop7.run(vectors);
    t_pop12.run(vectors);
    t_pop64.run(vectors);
    t_lzc1.run(vectors);
    t_lzc5.run(vectors);
    t_lzc12.run(vectors);
    t_lzc64.run(vectors);
    t_tzc1.run(vectors);
    t_tzc5.run(vectors);
    t_tzc12.run(vectors);
    t_tzc64.run(vectors);
    errors = t_pop1.errors + t_pop7.errors + t_pop12.errors + t_pop64.errors + t_lzc1.errors +
        t_lzc5.errors + t_lzc12.errors + t_lzc64.errors + t_tzc1.errors + t_tzc5.errors +
        t_tzc12.errors + t_tzc64.errors;
    // $finish does not end the process at once: the failure branch must be an else.
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches", errors);
    end
  end

endmodule
