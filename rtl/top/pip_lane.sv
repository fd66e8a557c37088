// pip_lane: one 64-bit lane of Pipit-VPU: the lane's VRF slice and its functional units.
//
// Groups what physical design keeps together per lane: the four VRF banks with their SECDED
// decoders (pip_vrf_slice), the lane datapath of the ARITH0 channel (pip_valu_lane) and the
// lane's part of the shared arithmetic cluster behind ARITH1 and ARITH2 (pip_cluster_lane). The
// lane has no control of its own: bank control comes from pip_vrf_ctrl, micro-ops from the
// sequencers and scalar requests (lane 0 only; tied off in the other lanes) from the cluster's
// scalar port, all shared by the lanes.
// Clock: every flop of the lane runs on the output of the lane's clock gate (pip_icg), a gated
// copy of i_clk in the same domain: i_clk_en (pip_ctrl_cg, a flop, low whenever no instruction
// can need the lane and its LANE_CG.EN bit is set, high again from the next dispatch offered)
// decides the edge that ends its cycle, and i_scan_en forces the gate open. While the gate is
// closed the lane gets no VRF access and no micro-op, and its flops (bank contents included)
// hold their values.
// Latency: that of the instances (VRF read 2 cycles after the grant; VALU 2 cycles; ARITH1
// multiplier 3, divider iterative; ARITH2 5; scalar slots 5).
module pip_lane
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
  import pip_cluster_pkg::*;
(
    // Clock and reset
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // Functional enable of the lane's clock gate
    input  logic                                              i_clk_en,
    // Scan shift and MBIST (both also open the clock gates of the cluster units)
    input  logic                                              i_scan_en,
    input  logic                                              i_mbist_active,
    // VRF slice: bank reads, requester data, ECC report
    input  logic             [    NBANKS-1:0]                 i_vrf_re,
    input  logic             [    NBANKS-1:0][BANK_ROW_W-1:0] i_vrf_raddr,
    input  logic             [       NRQ-1:0][    BANK_W-1:0] i_vrf_rq_bank,
    output logic             [       NRQ-1:0][    LANE_W-1:0] o_vrf_rq_data,
    output logic             [    NBANKS-1:0]                 o_vrf_ecc_single,
    output logic             [    NBANKS-1:0]                 o_vrf_ecc_double,
    output logic             [    NBANKS-1:0][           7:0] o_vrf_ecc_syndrome,
    // VRF slice: bank writes
    input  logic             [    NBANKS-1:0]                 i_vrf_we,
    input  logic             [    NBANKS-1:0][BANK_ROW_W-1:0] i_vrf_waddr,
    input  logic             [    NBANKS-1:0][     ECC_W-1:0] i_vrf_wdata,
    // VRF slice: MBIST
    input  logic             [    NBANKS-1:0]                 i_mbist_en,
    input  logic                                              i_mbist_we,
    input  logic             [BANK_ROW_W-1:0]                 i_mbist_addr,
    input  logic             [     ECC_W-1:0]                 i_mbist_wdata,
    input  logic             [    BANK_W-1:0]                 i_mbist_rsel,
    output logic             [     ECC_W-1:0]                 o_mbist_rdata,
    // ARITH0 functional unit of this lane
    input  pip_fu_req_t                                       i_a0_req,
    output pip_fu_rsp_t                                       o_a0_rsp,
    // Shared cluster: micro-ops and scalar requests in, results out (scalar fields used in
    // lane 0 only)
    input  pip_cl_lane_in_t                                   i_cl,
    output pip_cl_lane_out_t                                  o_cl
);

  logic clk_lane;

  pip_icg u_icg (
      .i_clk    (i_clk),
      .i_en     (i_clk_en),
      .i_test_en(i_scan_en),
      .o_clk    (clk_lane)
  );

  pip_vrf_slice u_vrf_slice (
      .i_clk         (clk_lane),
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
      .i_clk  (clk_lane),
      .i_rst_n(i_rst_n),
      .i_req  (i_a0_req),
      .o_rsp  (o_a0_rsp)
  );

  pip_cluster_lane u_cluster_lane (
      .i_clk         (clk_lane),
      .i_rst_n       (i_rst_n),
      .i_unit_clk_en (i_cl.unit_clk_en),
      .i_scan_en     (i_scan_en),
      .i_mbist_en    (i_mbist_active),
      .i_a1_req      (i_cl.a1_req),
      .o_a1_rsp      (o_cl.a1_rsp),
      .o_a1_div_valid(o_cl.a1_div_valid),
      .o_a1_div_rsp  (o_cl.a1_div_rsp),
      .i_a1_div_ack  (i_cl.a1_div_ack),
      .o_a1_div_busy (o_cl.a1_div_busy),
      .i_a2_req      (i_cl.a2_req),
      .o_a2_rsp      (o_cl.a2_rsp),
      .i_s_sel       (i_cl.s_sel),
      .i_s_req       (i_cl.s_req),
      .o_s_rsp_valid (o_cl.s_rsp_valid),
      .o_s_rsp       (o_cl.s_rsp),
      .i_sd_valid    (i_cl.sd_valid),
      .o_sd_ready    (o_cl.sd_ready),
      .i_sd_req      (i_cl.sd_req),
      .o_sd_rsp_valid(o_cl.sd_rsp_valid),
      .i_sd_rsp_ready(i_cl.sd_rsp_ready),
      .o_sd_rsp      (o_cl.sd_rsp)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions (on the ungated clock): a closed gate sees no work and shows none
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic gate_closed;

  assign gate_closed = !i_clk_en && !i_scan_en;

  a_gated_no_vrf_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
                   gate_closed |-> ((i_vrf_re == '0) && (i_vrf_we == '0) && (i_mbist_en == '0)))
  else $error("pip_lane: VRF access while the lane clock is gated");
  a_gated_no_uop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
                   gate_closed |-> (!i_a0_req.valid && !i_cl.a1_req.valid && !i_cl.a2_req.valid
                                    && (i_cl.s_sel == '0) && !i_cl.sd_valid))
  else $error("pip_lane: micro-op or scalar request while the lane clock is gated");
  a_gated_no_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
                   gate_closed |-> (!o_a0_rsp.valid && !o_cl.a1_rsp.valid && !o_cl.a2_rsp.valid
                                    && !o_cl.a1_div_valid && !o_cl.a1_div_busy
                                    && !o_cl.s_rsp_valid && !o_cl.sd_rsp_valid
                                    && (o_vrf_ecc_single == '0) && (o_vrf_ecc_double == '0)))
  else $error("pip_lane: result or ECC report pending while the lane clock is gated");
  a_clk_en_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(i_clk_en))
  else $error("pip_lane: clock-gate enable unknown");
`endif

endmodule : pip_lane
