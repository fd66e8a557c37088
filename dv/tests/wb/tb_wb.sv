// Unit test of pip_wb (doc/units/wb.rst) against a cycle model (wb_test, wb_model) with an
// independent SECDED encoder (secded_model). With +mbist=1 the MBIST test of the result queue
// bodies (wb_mbist_test) runs first, on the idle unit, and the traffic test after its reset.
// Plusargs: +seed=<n>, +cycles=<n> (default 20000), +mbist=<0|1> (default 0).
module tb_wb;

  logic        clk;
  int unsigned seed;
  int unsigned cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  wb_if if_wb (.clk(clk));

  pip_wb u_dut (
      .i_clk         (clk),
      .i_rst_n       (if_wb.rst_n),
      .i_res         (if_wb.res),
      .o_res_credit  (if_wb.res_credit),
      .o_vrf_wr      (if_wb.vrf_wr),
      .o_wprog       (if_wb.wprog),
      .i_alloc       (if_wb.alloc),
      .i_sb_head     (if_wb.sb_head),
      .o_retire_valid(if_wb.retire_valid),
      .o_retire_sb   (if_wb.retire_sb),
      .o_cpl_valid   (if_wb.cpl_valid),
      .o_cpl         (if_wb.cpl),
      .i_scan_en     (if_wb.scan_en),
      .i_mbist_en    (if_wb.mbist_en),
      .i_mbist_we    (if_wb.mbist_we),
      .i_mbist_addr  (if_wb.mbist_addr),
      .i_mbist_wdata (if_wb.mbist_wdata),
      .o_mbist_rdata (if_wb.mbist_rdata)
  );

  initial begin
    wb_test t_wb;
    wb_mbist_test t_mbist;
    int unsigned mbist;
    int unsigned mbist_errors;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("mbist=%d", mbist)) mbist = 0;
    void'($urandom(seed));
    $display("tb_wb: seed %0d, %0d cycles, MBIST %0d", seed, cycles, mbist);
    mbist_errors = 0;
    if (mbist != 0) begin
      t_mbist = new(if_wb);
      t_mbist.run();
      mbist_errors = t_mbist.errors;
    end
    t_wb = new(if_wb);
    t_wb.run(cycles);
    if (t_wb.errors == 0 && mbist_errors == 0 && t_wb.n_cpl > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the writeback model, %0d in MBIST",
             t_wb.errors, mbist_errors);
    end
  end

endmodule
