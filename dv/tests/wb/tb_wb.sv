// Unit test of pip_wb (doc/units/wb.rst) against a cycle model (wb_test, wb_model) with an
// independent SECDED encoder (secded_model). Plusargs: +seed=<n>, +cycles=<n> (default 20000).
module tb_wb;

  logic        clk;
  int unsigned seed;
  int unsigned cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  wb_if if_wb (.clk(clk));
  /* verilator lint_off UNUSEDSIGNAL */
  logic [pip_pkg::MBIST_W-1:0] unused_mbist_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .i_scan_en     (1'b0),
      .i_mbist_en    ('0),
      .i_mbist_we    (1'b0),
      .i_mbist_addr  ('0),
      .i_mbist_wdata ('0),
      .o_mbist_rdata (unused_mbist_rdata)
  );

  initial begin
    wb_test t_wb;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    $display("tb_wb: seed %0d, %0d cycles", seed, cycles);
    t_wb = new(if_wb);
    t_wb.run(cycles);
    if (t_wb.errors == 0 && t_wb.n_cpl > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the writeback model", t_wb.errors);
    end
  end

endmodule
