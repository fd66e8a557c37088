// Unit test of pip_ram_1r1w and pip_ram_1rw against the common-cells specification
// (common_ram_test). Geometries cover flop arrays (2x5, 16x72, 64x64 at the 4,096-bit limit)
// and macro models: 1R1W 128x64 (one fakeregfile_128x64) and 24x200 (five fakeregfile_32x46
// side by side); 1RW 128x64 (fakeram7_128x64), 300x40 (five fakeram_512x8) and 1000x39
// (fakeram7_2048x39).
// MBIST word narrower than the RAM word (common_ram_slice_test), on both sides of the
// flop/macro rule's threshold (common_ram_rule checks the rule and these sides): flops 8x34
// (MBIST_W 10, 4 slices, the last of 4 bits), 64x8 (3: 3 slices, the last of 2 bits), 6x140
// (128: 2 slices); macros 8x35 (7: 5 slices), 64x9 (3: 3 slices), 9x144 (128: 2 slices),
// 16x72 (32: 3 slices, the last of 8 bits), 24x200 (64: 4 slices, the last of 8 bits).
// Plusargs: +seed=<n>, +cycles=<n> (default 6000, after one write to every word).
module tb_common_ram;

  logic        clk;
  int unsigned seed;
  int unsigned cycles;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `define COMMON_RAM_1R1W(NAME, NW, W) \
    common_ram_if #(.ADDR_W($clog2(NW)), .WIDTH(W)) if_``NAME (.clk(clk)); \
    pip_ram_1r1w #( \
        .WORDS(NW), \
        .WIDTH(W) \
    ) u_``NAME ( \
        .i_clk        (clk), \
        .i_rst_n      (if_``NAME.rst_n), \
        .i_re         (if_``NAME.re), \
        .i_raddr      (if_``NAME.raddr), \
        .o_rdata      (if_``NAME.rdata), \
        .i_we         (if_``NAME.we), \
        .i_waddr      (if_``NAME.waddr), \
        .i_wdata      (if_``NAME.wdata), \
        .i_scan_en    (if_``NAME.scan_en), \
        .i_mbist_en   (if_``NAME.mbist_en), \
        .i_mbist_we   (if_``NAME.mbist_we), \
        .i_mbist_addr (if_``NAME.mbist_addr), \
        .i_mbist_wdata(if_``NAME.mbist_wdata), \
        .o_mbist_rdata(if_``NAME.mbist_rdata) \
    );

  `define COMMON_RAM_1RW(NAME, NW, W) \
    common_ram_if #(.ADDR_W($clog2(NW)), .WIDTH(W)) if_``NAME (.clk(clk)); \
    pip_ram_1rw #( \
        .WORDS(NW), \
        .WIDTH(W) \
    ) u_``NAME ( \
        .i_clk        (clk), \
        .i_rst_n      (if_``NAME.rst_n), \
        .i_req        (if_``NAME.req), \
        .i_we         (if_``NAME.we), \
        .i_addr       (if_``NAME.addr), \
        .i_wdata      (if_``NAME.wdata), \
        .o_rdata      (if_``NAME.rdata), \
        .i_scan_en    (if_``NAME.scan_en), \
        .i_mbist_en   (if_``NAME.mbist_en), \
        .i_mbist_we   (if_``NAME.mbist_we), \
        .i_mbist_addr (if_``NAME.mbist_addr), \
        .i_mbist_wdata(if_``NAME.mbist_wdata), \
        .o_mbist_rdata(if_``NAME.mbist_rdata) \
    );

  `define COMMON_RAM_SLICE(NAME, NW, W, MW) \
    common_ram_slice_if #( \
        .ADDR_W($clog2(NW)), \
        .WIDTH(W), \
        .MBIST_AW($clog2(NW) + $clog2((W + MW - 1) / MW)), \
        .MBIST_W(MW) \
    ) if_``NAME (.clk(clk)); \
    pip_ram_1r1w #( \
        .WORDS(NW), \
        .WIDTH(W), \
        .MBIST_W(MW) \
    ) u_``NAME ( \
        .i_clk        (clk), \
        .i_rst_n      (if_``NAME.rst_n), \
        .i_re         (if_``NAME.re), \
        .i_raddr      (if_``NAME.raddr), \
        .o_rdata      (if_``NAME.rdata), \
        .i_we         (if_``NAME.we), \
        .i_waddr      (if_``NAME.waddr), \
        .i_wdata      (if_``NAME.wdata), \
        .i_scan_en    (if_``NAME.scan_en), \
        .i_mbist_en   (if_``NAME.mbist_en), \
        .i_mbist_we   (if_``NAME.mbist_we), \
        .i_mbist_addr (if_``NAME.mbist_addr), \
        .i_mbist_wdata(if_``NAME.mbist_wdata), \
        .o_mbist_rdata(if_``NAME.mbist_rdata) \
    );

  `COMMON_RAM_1R1W(r2_2x5, 2, 5)
  `COMMON_RAM_1R1W(r2_16x72, 16, 72)
  `COMMON_RAM_1R1W(r2_64x64, 64, 64)
  `COMMON_RAM_1R1W(r2_128x64, 128, 64)
  `COMMON_RAM_1R1W(r2_24x200, 24, 200)
  `COMMON_RAM_1RW(r1_2x5, 2, 5)
  `COMMON_RAM_1RW(r1_16x72, 16, 72)
  `COMMON_RAM_1RW(r1_128x64, 128, 64)
  `COMMON_RAM_1RW(r1_300x40, 300, 40)
  `COMMON_RAM_1RW(r1_1000x39, 1000, 39)
  `COMMON_RAM_SLICE(s_8x34, 8, 34, 10)
  `COMMON_RAM_SLICE(s_64x8, 64, 8, 3)
  `COMMON_RAM_SLICE(s_6x140, 6, 140, 128)
  `COMMON_RAM_SLICE(s_8x35, 8, 35, 7)
  `COMMON_RAM_SLICE(s_64x9, 64, 9, 3)
  `COMMON_RAM_SLICE(s_9x144, 9, 144, 128)
  `COMMON_RAM_SLICE(s_16x72, 16, 72, 32)
  `COMMON_RAM_SLICE(s_24x200, 24, 200, 64)
  `undef COMMON_RAM_SLICE
  `undef COMMON_RAM_1R1W
  `undef COMMON_RAM_1RW

  initial begin
    common_ram_test #(2, 5, 1'b0)        t_r2_2x5;
    common_ram_test #(16, 72, 1'b0)      t_r2_16x72;
    common_ram_test #(64, 64, 1'b0)      t_r2_64x64;
    common_ram_test #(128, 64, 1'b0)     t_r2_128x64;
    common_ram_test #(24, 200, 1'b0)     t_r2_24x200;
    common_ram_test #(2, 5, 1'b1)        t_r1_2x5;
    common_ram_test #(16, 72, 1'b1)      t_r1_16x72;
    common_ram_test #(128, 64, 1'b1)     t_r1_128x64;
    common_ram_test #(300, 40, 1'b1)     t_r1_300x40;
    common_ram_test #(1000, 39, 1'b1)    t_r1_1000x39;
    common_ram_slice_test #(8, 34, 10)   t_s_8x34;
    common_ram_slice_test #(64, 8, 3)    t_s_64x8;
    common_ram_slice_test #(6, 140, 128) t_s_6x140;
    common_ram_slice_test #(8, 35, 7)    t_s_8x35;
    common_ram_slice_test #(64, 9, 3)    t_s_64x9;
    common_ram_slice_test #(9, 144, 128) t_s_9x144;
    common_ram_slice_test #(16, 72, 32)  t_s_16x72;
    common_ram_slice_test #(24, 200, 64) t_s_24x200;
    int unsigned                         rule_errors;
    // The sides of the rule's threshold the slice instances are meant to sit on
    static int unsigned                  side_words   [8] = '{8, 64, 6, 8, 64, 9, 16, 24};
    static int unsigned                  side_width   [8] = '{34, 8, 140, 35, 9, 144, 72, 200};
    static bit                           side_macro   [8] = '{0, 0, 0, 1, 1, 1, 1, 1};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 6000;
    void'($urandom(seed));
    $display("tb_common_ram: seed %0d, %0d cycles", seed, cycles);
    t_r2_2x5     = new("ram_1r1w_2x5", if_r2_2x5);
    t_r2_16x72   = new("ram_1r1w_16x72", if_r2_16x72);
    t_r2_64x64   = new("ram_1r1w_64x64", if_r2_64x64);
    t_r2_128x64  = new("ram_1r1w_128x64", if_r2_128x64);
    t_r2_24x200  = new("ram_1r1w_24x200", if_r2_24x200);
    t_r1_2x5     = new("ram_1rw_2x5", if_r1_2x5);
    t_r1_16x72   = new("ram_1rw_16x72", if_r1_16x72);
    t_r1_128x64  = new("ram_1rw_128x64", if_r1_128x64);
    t_r1_300x40  = new("ram_1rw_300x40", if_r1_300x40);
    t_r1_1000x39 = new("ram_1rw_1000x39", if_r1_1000x39);
    t_s_8x34     = new("ram_1r1w_8x34_mbist10", if_s_8x34);
    t_s_64x8     = new("ram_1r1w_64x8_mbist3", if_s_64x8);
    t_s_6x140    = new("ram_1r1w_6x140_mbist128", if_s_6x140);
    t_s_8x35     = new("ram_1r1w_8x35_mbist7", if_s_8x35);
    t_s_64x9     = new("ram_1r1w_64x9_mbist3", if_s_64x9);
    t_s_9x144    = new("ram_1r1w_9x144_mbist128", if_s_9x144);
    t_s_16x72    = new("ram_1r1w_16x72_mbist32", if_s_16x72);
    t_s_24x200   = new("ram_1r1w_24x200_mbist64", if_s_24x200);
    rule_errors  = common_ram_rule::check_all();
    foreach (side_words[i]) begin
      if (common_ram_rule::spec_macro(
              side_words[i], side_width[i]
          ) != side_macro[i] || pip_ram_pkg::ram_use_macro(
              side_words[i], side_width[i]
          ) != side_macro[i]) begin
        $display("rule: %0d x %0d is not built from %s", side_words[i], side_width[i],
                 side_macro[i] ? "macros" : "flops");
        rule_errors++;
      end
    end
    fork
      t_s_8x34.run(cycles);
      t_s_64x8.run(cycles);
      t_s_6x140.run(cycles);
      t_s_8x35.run(cycles);
      t_s_64x9.run(cycles);
      t_s_9x144.run(cycles);
      t_s_16x72.run(cycles);
      t_s_24x200.run(cycles);
      t_r2_2x5.run(cycles);
      t_r2_16x72.run(cycles);
      t_r2_64x64.run(cycles);
      t_r2_128x64.run(cycles);
      t_r2_24x200.run(cycles);
      t_r1_2x5.run(cycles);
      t_r1_16x72.run(cycles);
      t_r1_128x64.run(cycles);
      t_r1_300x40.run(cycles);
      t_r1_1000x39.run(cycles);
    join
    errors = t_r2_2x5.errors + t_r2_16x72.errors + t_r2_64x64.errors + t_r2_128x64.errors +
        t_r2_24x200.errors + t_r1_2x5.errors + t_r1_16x72.errors + t_r1_128x64.errors +
        t_r1_300x40.errors + t_r1_1000x39.errors + t_s_8x34.errors + t_s_64x8.errors +
        t_s_6x140.errors + t_s_8x35.errors + t_s_64x9.errors + t_s_9x144.errors +
        t_s_16x72.errors + t_s_24x200.errors + rule_errors;
    // $finish does not end the process at once: the failure branch must be an else.
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the RAM model or the rule", errors);
    end
  end

endmodule
