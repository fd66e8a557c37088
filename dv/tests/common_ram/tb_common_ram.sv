// Unit test of pip_ram_1r1w and pip_ram_1rw against the common-cells specification
// (common_ram_test). Geometries cover flop arrays (2x5, 16x72, 64x64 at the 4,096-bit limit)
// and macro models: 1R1W 128x64 (one fakeregfile_128x64) and 24x200 (five fakeregfile_32x46
// side by side); 1RW 128x64 (fakeram7_128x64), 300x40 (five fakeram_512x8) and 1000x39
// (fakeram7_2048x39).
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
  `undef COMMON_RAM_1R1W
  `undef COMMON_RAM_1RW

  initial begin
    common_ram_test #(2, 5, 1'b0)     t_r2_2x5;
    common_ram_test #(16, 72, 1'b0)   t_r2_16x72;
    common_ram_test #(64, 64, 1'b0)   t_r2_64x64;
    common_ram_test #(128, 64, 1'b0)  t_r2_128x64;
    common_ram_test #(24, 200, 1'b0)  t_r2_24x200;
    common_ram_test #(2, 5, 1'b1)     t_r1_2x5;
    common_ram_test #(16, 72, 1'b1)   t_r1_16x72;
    common_ram_test #(128, 64, 1'b1)  t_r1_128x64;
    common_ram_test #(300, 40, 1'b1)  t_r1_300x40;
    common_ram_test #(1000, 39, 1'b1) t_r1_1000x39;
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
    fork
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
        t_r1_300x40.errors + t_r1_1000x39.errors;
    // $finish does not end the process at once: the failure branch must be an else.
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the RAM model", errors);
    end
  end

endmodule
