// pip_lane: one 64-bit lane of Pipit-VPU: the lane's VRF slice and its functional units.
//
// Groups what physical design keeps together per lane: the four VRF banks with their SECDED
// decoders (pip_vrf_slice) and the lane datapath of the ARITH0 channel (pip_valu_lane). The
// lane has no control of its own: bank control comes from pip_vrf_ctrl and micro-ops from the
// sequencer, both shared by all lanes.
// Latency: that of the instances (VRF read 2 cycles after the grant; VALU 2 cycles).
module pip_lane
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
(
    // Clock and reset
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // Scan shift
    input  logic                                         i_scan_en,
    // VRF slice: bank reads, requester data, ECC report
    input  logic        [    NBANKS-1:0]                 i_vrf_re,
    input  logic        [    NBANKS-1:0][BANK_ROW_W-1:0] i_vrf_raddr,
    input  logic        [       NRQ-1:0][    BANK_W-1:0] i_vrf_rq_bank,
    output logic        [       NRQ-1:0][    LANE_W-1:0] o_vrf_rq_data,
    output logic        [    NBANKS-1:0]                 o_vrf_ecc_single,
    output logic        [    NBANKS-1:0]                 o_vrf_ecc_double,
    output logic        [    NBANKS-1:0][           7:0] o_vrf_ecc_syndrome,
    // VRF slice: bank writes
    input  logic        [    NBANKS-1:0]                 i_vrf_we,
    input  logic        [    NBANKS-1:0][BANK_ROW_W-1:0] i_vrf_waddr,
    input  logic        [    NBANKS-1:0][     ECC_W-1:0] i_vrf_wdata,
    // VRF slice: MBIST
    input  logic        [    NBANKS-1:0]                 i_mbist_en,
    input  logic                                         i_mbist_we,
    input  logic        [BANK_ROW_W-1:0]                 i_mbist_addr,
    input  logic        [     ECC_W-1:0]                 i_mbist_wdata,
    input  logic        [    BANK_W-1:0]                 i_mbist_rsel,
    output logic        [     ECC_W-1:0]                 o_mbist_rdata,
    // ARITH0 functional unit of this lane
    input  pip_fu_req_t                                  i_a0_req,
    output pip_fu_rsp_t                                  o_a0_rsp
);

  pip_vrf_slice u_vrf_slice (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_scan_en     (i_scan_en),
      .i_re          (i_vrf_re),
      .i_raddr       (i_vrf_raddr),
      .i_rq_bank     (i_vrf_rq_bank),
      .o_rq_data     (o_vrf_rq_data),
      .o_ecc_single  (o_vrf_ecc_single),
      .o_ecc_double  (o_vrf_ecc_double),
      .o_ecc_syndrome(o_vrf_ecc_syndrome),
      .i_we          (i_vrf_we),
      .i_waddr       (i_vrf_waddr),
      .i_wdata       (i_vrf_wdata),
      .i_mbist_en    (i_mbist_en),
      .i_mbist_we    (i_mbist_we),
      .i_mbist_addr  (i_mbist_addr),
      .i_mbist_wdata (i_mbist_wdata),
      .i_mbist_rsel  (i_mbist_rsel),
      .o_mbist_rdata (o_mbist_rdata)
  );

  pip_valu_lane u_valu_lane (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_a0_req),
      .o_rsp  (o_a0_rsp)
  );

endmodule : pip_lane
