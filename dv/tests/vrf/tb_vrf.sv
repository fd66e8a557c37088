// Unit test of the VRF (doc/units/vrf.rst): pip_vrf_ctrl with one pip_vrf_slice per lane,
// connected as in pip_top, against a port-level model (vrf_test, vrf_model, secded_model).
// Plusargs: +seed=<n>, +mode=random|conflict|ecc|mbist|reset, +cycles=<n> (conflict: patterns).
module tb_vrf;
  import pip_cfg_pkg::*;
  import pip_pkg::*;

  logic        clk;
  int unsigned seed;
  int unsigned cycles;
  string       mode;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  vrf_if if_vrf (.clk(clk));

  logic [    NBANKS-1:0]                 slc_re          [NLANES];
  logic [    NBANKS-1:0][BANK_ROW_W-1:0] slc_raddr       [NLANES];
  logic [       NRQ-1:0][    BANK_W-1:0] slc_rq_bank     [NLANES];
  logic [       NRQ-1:0][    LANE_W-1:0] slc_rq_data     [NLANES];
  logic [    NBANKS-1:0]                 slc_ecc_single  [NLANES];
  logic [    NBANKS-1:0]                 slc_ecc_double  [NLANES];
  logic [    NBANKS-1:0][           7:0] slc_ecc_syndrome[NLANES];
  logic [    NBANKS-1:0]                 slc_we          [NLANES];
  logic [    NBANKS-1:0][BANK_ROW_W-1:0] slc_waddr       [NLANES];
  logic [    NBANKS-1:0][     ECC_W-1:0] slc_wdata       [NLANES];
  logic [    NBANKS-1:0]                 slc_mbist_en    [NLANES];
  logic                                  slc_mbist_we    [NLANES];
  logic [BANK_ROW_W-1:0]                 slc_mbist_addr  [NLANES];
  logic [     ECC_W-1:0]                 slc_mbist_wdata [NLANES];
  logic [    BANK_W-1:0]                 slc_mbist_rsel  [NLANES];
  logic [     ECC_W-1:0]                 slc_mbist_rdata [NLANES];

  pip_vrf_ctrl u_ctrl (
      .i_clk              (clk),
      .i_rst_n            (if_vrf.rst_n),
      .i_rreq             (if_vrf.rreq),
      .o_rgnt             (if_vrf.rgnt),
      .o_rrsp             (if_vrf.rrsp),
      .i_sb_head          (if_vrf.sb_head),
      .o_rprog            (if_vrf.rprog),
      .i_wr               (if_vrf.wr),
      .o_init_done        (if_vrf.init_done),
      .o_v0               (if_vrf.v0),
      .o_ecc_evt          (if_vrf.ecc_evt),
      .o_ecc_single_cnt   (if_vrf.ecc_single_cnt),
      .o_ecc_double_cnt   (if_vrf.ecc_double_cnt),
      .o_bank_conflict_cnt(if_vrf.bank_conflict_cnt),
      .i_einj_valid       (if_vrf.einj_valid),
      .i_einj_lane        (if_vrf.einj_lane),
      .i_einj_bank        (if_vrf.einj_bank),
      .i_einj_flip        (if_vrf.einj_flip),
      .o_einj_done        (if_vrf.einj_done),
      .i_mbist_en         (if_vrf.mbist_en),
      .i_mbist_sel        (if_vrf.mbist_sel),
      .i_mbist_we         (if_vrf.mbist_we),
      .i_mbist_addr       (if_vrf.mbist_addr),
      .i_mbist_wdata      (if_vrf.mbist_wdata),
      .o_mbist_rdata      (if_vrf.mbist_rdata),
      .o_slc_re           (slc_re),
      .o_slc_raddr        (slc_raddr),
      .o_slc_rq_bank      (slc_rq_bank),
      .i_slc_rq_data      (slc_rq_data),
      .i_slc_ecc_single   (slc_ecc_single),
      .i_slc_ecc_double   (slc_ecc_double),
      .i_slc_ecc_syndrome (slc_ecc_syndrome),
      .o_slc_we           (slc_we),
      .o_slc_waddr        (slc_waddr),
      .o_slc_wdata        (slc_wdata),
      .o_slc_mbist_en     (slc_mbist_en),
      .o_slc_mbist_we     (slc_mbist_we),
      .o_slc_mbist_addr   (slc_mbist_addr),
      .o_slc_mbist_wdata  (slc_mbist_wdata),
      .o_slc_mbist_rsel   (slc_mbist_rsel),
      .i_slc_mbist_rdata  (slc_mbist_rdata)
  );

  for (genvar l = 0; l < NLANES; l++) begin : g_lane
    pip_vrf_slice u_slice (
        .i_clk         (clk),
        .i_rst_n       (if_vrf.rst_n),
        .i_scan_en     (1'b0),
        .i_re          (slc_re[l]),
        .i_raddr       (slc_raddr[l]),
        .i_rq_bank     (slc_rq_bank[l]),
        .o_rq_data     (slc_rq_data[l]),
        .o_ecc_single  (slc_ecc_single[l]),
        .o_ecc_double  (slc_ecc_double[l]),
        .o_ecc_syndrome(slc_ecc_syndrome[l]),
        .i_we          (slc_we[l]),
        .i_waddr       (slc_waddr[l]),
        .i_wdata       (slc_wdata[l]),
        .i_mbist_en    (slc_mbist_en[l]),
        .i_mbist_we    (slc_mbist_we[l]),
        .i_mbist_addr  (slc_mbist_addr[l]),
        .i_mbist_wdata (slc_mbist_wdata[l]),
        .i_mbist_rsel  (slc_mbist_rsel[l]),
        .o_mbist_rdata (slc_mbist_rdata[l])
    );
  end

  initial begin
    vrf_test t_vrf;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    $display("tb_vrf: seed %0d, mode %s, %0d cycles", seed, mode, cycles);
    if (mode == "reset") begin : reset_mode
      // vrf_reset_test: rounds of random traffic, each followed by a reset
      vrf_reset_test t_rst;
      t_vrf = new(if_vrf, "random");
      t_rst = new(if_vrf);
      t_rst.run(t_vrf, 4, cycles);
      if (t_rst.errors == 0 && t_rst.n_checked > 0 && t_vrf.errors == 0 &&
          t_vrf.n_reads_checked > 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $fatal(1, "TEST FAILED: %0d errors after reset, %0d against the VRF model", t_rst.errors,
               t_vrf.errors);
      end
    end else begin
      t_vrf = new(if_vrf, mode);
      t_vrf.run(cycles);
      if (t_vrf.errors == 0 && t_vrf.n_reads_checked > 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $fatal(1, "TEST FAILED: %0d mismatches against the VRF model", t_vrf.errors);
      end
    end
  end

endmodule
