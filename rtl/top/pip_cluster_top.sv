// pip_cluster_top: control of the shared arithmetic cluster in pip_top: the ARITH1 and ARITH2
// sequencers (pip_seq #(1), #(2)), the ARITH1 control (pip_cluster_a1) and the host scalar
// port (pip_cluster_sport). The cluster's datapath sits in the lanes (pip_cluster_lane in
// pip_lane); this module drives their requests and takes their responses, one bundle per lane
// and direction (pip_cluster_pkg). Scalar requests use lane 0 only: the other lanes' scalar
// inputs are zero and their scalar outputs are not read.
// Handshakes: those of pip_seq (issue, hazard check, VRF reads, result tokens with credits)
// per channel, and the host scalar port (request valid/ready, response never back-pressured).
// Latency: ARITH1 multiplier 3 and divider iterative, ARITH2 5 (pip_seq FU_LAT 3 and 5);
// result credits pip_pkg::resq_depth of each channel; scalar fmadd.d at most 9 cycles from its
// request handshake to its response under full vector FMA load.
// Unit clock gates: o_cl_lane[l].unit_clk_en (flops) open the FMA and FP miscellaneous gates
// while ARITH2 holds work, the multiplier and divider gates while ARITH1 does, and every gate
// of lane 0 while the scalar port does or a scalar request is offered; reset opens them all.
module pip_cluster_top
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
  import pip_cluster_pkg::*;
(
    // Clock and reset; scan shift opens the sequencers' register bank clock gates
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_scan_en,
    // Issue from the scheduler (one payload, one valid per channel)
    input  logic                                      i_a1_iss_valid,
    output logic                                      o_a1_iss_ready,
    input  logic                                      i_a2_iss_valid,
    output logic                                      o_a2_iss_ready,
    input  pip_iss_t                                  i_iss,
    // Scoreboard hazard checks
    output pip_hz_req_t                               o_a1_hz_req,
    output pip_hz_req_t                               o_a1_hz_nxt,
    input  logic                                      i_a1_hz_ok,
    output pip_hz_req_t                               o_a2_hz_req,
    output pip_hz_req_t                               o_a2_hz_nxt,
    input  logic                                      i_a2_hz_ok,
    // VRF reads (index = role: vs2, vs1, vd) and the flop copy of v0
    output pip_vrf_rreq_t                             o_a1_rreq      [NROLES],
    input  logic                                      i_a1_rgnt      [NROLES],
    input  pip_vrf_rrsp_t                             i_a1_rrsp      [NROLES],
    output pip_vrf_rreq_t                             o_a2_rreq      [NROLES],
    input  logic                                      i_a2_rgnt      [NROLES],
    input  pip_vrf_rrsp_t                             i_a2_rrsp      [NROLES],
    input  logic             [  VLEN-1:0]             i_v0,
    // Lanes: micro-ops and lane 0's scalar requests, results
    output pip_cl_lane_in_t                           o_cl_lane      [NLANES],
    input  pip_cl_lane_out_t                          i_cl_lane      [NLANES],
    // Result tokens to the writeback
    output pip_res_t                                  o_a1_res,
    input  logic                                      i_a1_res_credit,
    output pip_res_t                                  o_a2_res,
    input  logic                                      i_a2_res_credit,
    // Host scalar arithmetic port
    input  logic                                      i_sreq_valid,
    output logic                                      o_sreq_ready,
    input  pip_sreq_t                                 i_sreq,
    output logic                                      o_srsp_valid,
    output pip_srsp_t                                 o_srsp,
    // Status: both sequencers and the scalar port hold nothing; both sequencers hold nothing;
    // unit clock-gate enables
    output logic                                      o_idle,
    output logic                                      o_vec_idle,
    output logic             [NLANES-1:0][CL_NCG-1:0] o_unit_clk_en
);

  logic                       a1_fu_ready;
  pip_fu_req_t                a1_fu_req      [NLANES];
  pip_fu_rsp_t                a1_fu_rsp      [NLANES];
  pip_fu_rsp_t                a1_mul_rsp     [NLANES];
  logic                       a1_div_valid   [NLANES];
  pip_fu_rsp_t                a1_div_rsp     [NLANES];
  logic                       a1_div_busy    [NLANES];
  logic                       a1_div_ack;
  logic                       a2_fu_ready;
  pip_fu_req_t                a2_fu_req      [NLANES];
  pip_fu_rsp_t                a2_fu_rsp      [NLANES];
  logic                       s_mul_hold;
  logic        [CL_NSLOT-1:0] s_sel;
  pip_fu_req_t                s_req;
  logic                       sd_valid;
  pip_fu_req_t                sd_req;
  logic                       sd_rsp_ready;
  logic                       a1_idle;
  logic                       a2_idle;
  logic                       sport_idle;

  // ---------------------------------------------------------------------------------------
  // Unit clock-gate enables. A sequencer is busy from the cycle after it accepts an
  // instruction, at least two cycles before its first micro-op reaches a unit, and until the
  // results of its last micro-op have left the units; the scalar port is busy from the cycle
  // after a request is offered (its slot is one cycle later at the earliest) until the
  // result is out. The enables are registered: each opens one cycle after its source turns
  // busy and closes one cycle after it turns idle.
  // ---------------------------------------------------------------------------------------
  logic        [  CL_NCG-1:0] vec_clk_en_nxt;
  logic        [  CL_NCG-1:0] vec_clk_en_r;
  logic        [  CL_NCG-1:0] s0_clk_en_nxt;
  logic        [  CL_NCG-1:0] s0_clk_en_r;

  always_comb begin
    vec_clk_en_nxt             = '0;
    vec_clk_en_nxt[CL_CG_FMA]  = !a2_idle;
    vec_clk_en_nxt[CL_CG_MISC] = !a2_idle;
    vec_clk_en_nxt[CL_CG_MUL]  = !a1_idle;
    vec_clk_en_nxt[CL_CG_DIV]  = !a1_idle;
    s0_clk_en_nxt              = vec_clk_en_nxt | {CL_NCG{i_sreq_valid || !sport_idle}};
  end

  // Reset opens every gate from its first edge, so the units see the later reset edges.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vec_clk_en_r <= '1;
      s0_clk_en_r  <= '1;
    end else begin
      vec_clk_en_r <= vec_clk_en_nxt;
      s0_clk_en_r  <= s0_clk_en_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lane bundles
  // ---------------------------------------------------------------------------------------
  for (genvar l = 0; l < NLANES; l++) begin : gen_lane
    localparam bit SCALAR = (l == 0);
    always_comb begin
      o_cl_lane[l]              = '0;
      o_cl_lane[l].a1_req       = a1_fu_req[l];
      o_cl_lane[l].a1_div_ack   = a1_div_ack;
      o_cl_lane[l].a2_req       = a2_fu_req[l];
      o_cl_lane[l].s_sel        = SCALAR ? s_sel : '0;
      o_cl_lane[l].s_req        = SCALAR ? s_req : '0;
      o_cl_lane[l].sd_valid     = SCALAR && sd_valid;
      o_cl_lane[l].sd_req       = SCALAR ? sd_req : '0;
      o_cl_lane[l].sd_rsp_ready = SCALAR && sd_rsp_ready;
      o_cl_lane[l].unit_clk_en  = SCALAR ? s0_clk_en_r : vec_clk_en_r;
    end
    assign o_unit_clk_en[l] = SCALAR ? s0_clk_en_r : vec_clk_en_r;
    assign a1_mul_rsp[l]   = i_cl_lane[l].a1_rsp;
    assign a1_div_valid[l] = i_cl_lane[l].a1_div_valid;
    assign a1_div_rsp[l]   = i_cl_lane[l].a1_div_rsp;
    assign a1_div_busy[l]  = i_cl_lane[l].a1_div_busy;
    assign a2_fu_rsp[l]    = i_cl_lane[l].a2_rsp;
    if (l != 0) begin : gen_no_scalar
      logic unused_scalar;
      assign unused_scalar = ^{i_cl_lane[l].s_rsp_valid, i_cl_lane[l].s_rsp,
                               i_cl_lane[l].sd_ready, i_cl_lane[l].sd_rsp_valid,
                               i_cl_lane[l].sd_rsp};
    end
  end

  // ---------------------------------------------------------------------------------------
  // ARITH1: integer multiply (3 cycles), iterative divide and square root
  // ---------------------------------------------------------------------------------------
  pip_seq #(
      .CH         (32'(UNIT_ARITH1)),
      .FU_LAT     (3),
      .RES_CREDITS(resq_depth(32'(UNIT_ARITH1)))
  ) u_seq_a1 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_scan_en   (i_scan_en),
      .i_iss_valid (i_a1_iss_valid),
      .o_iss_ready (o_a1_iss_ready),
      .i_iss       (i_iss),
      .o_hz_req    (o_a1_hz_req),
      .o_hz_nxt    (o_a1_hz_nxt),
      .i_hz_ok     (i_a1_hz_ok),
      .o_rreq      (o_a1_rreq),
      .i_rgnt      (i_a1_rgnt),
      .i_rrsp      (i_a1_rrsp),
      .i_v0        (i_v0),
      .o_fu_req    (a1_fu_req),
      .i_fu_ready  (a1_fu_ready),
      .i_fu_rsp    (a1_fu_rsp),
      .o_res       (o_a1_res),
      .i_res_credit(i_a1_res_credit),
      .o_idle      (a1_idle)
  );

  pip_cluster_a1 u_cluster_a1 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_fu_req    (a1_fu_req),
      .o_fu_ready  (a1_fu_ready),
      .o_fu_rsp    (a1_fu_rsp),
      .i_s_mul_hold(s_mul_hold),
      .i_mul_rsp   (a1_mul_rsp),
      .i_div_valid (a1_div_valid),
      .i_div_rsp   (a1_div_rsp),
      .i_div_busy  (a1_div_busy),
      .o_div_ack   (a1_div_ack)
  );

  // ---------------------------------------------------------------------------------------
  // ARITH2: FMA and FP miscellaneous, one fixed latency of 5 cycles
  // ---------------------------------------------------------------------------------------
  pip_seq #(
      .CH         (32'(UNIT_ARITH2)),
      .FU_LAT     (5),
      .RES_CREDITS(resq_depth(32'(UNIT_ARITH2)))
  ) u_seq_a2 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_scan_en   (i_scan_en),
      .i_iss_valid (i_a2_iss_valid),
      .o_iss_ready (o_a2_iss_ready),
      .i_iss       (i_iss),
      .o_hz_req    (o_a2_hz_req),
      .o_hz_nxt    (o_a2_hz_nxt),
      .i_hz_ok     (i_a2_hz_ok),
      .o_rreq      (o_a2_rreq),
      .i_rgnt      (i_a2_rgnt),
      .i_rrsp      (i_a2_rrsp),
      .i_v0        (i_v0),
      .o_fu_req    (a2_fu_req),
      .i_fu_ready  (a2_fu_ready),
      .i_fu_rsp    (a2_fu_rsp),
      .o_res       (o_a2_res),
      .i_res_credit(i_a2_res_credit),
      .o_idle      (a2_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Host scalar port: slots of lane 0's units, lane 0's divider
  // ---------------------------------------------------------------------------------------
  pip_cluster_sport u_sport (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sreq_valid  (i_sreq_valid),
      .o_sreq_ready  (o_sreq_ready),
      .i_sreq        (i_sreq),
      .o_srsp_valid  (o_srsp_valid),
      .o_srsp        (o_srsp),
      .o_a1_mul_hold (s_mul_hold),
      .o_a2_fu_ready (a2_fu_ready),
      .o_s_sel       (s_sel),
      .o_s_req       (s_req),
      .i_s_rsp_valid (i_cl_lane[0].s_rsp_valid),
      .i_s_rsp       (i_cl_lane[0].s_rsp),
      .o_sd_valid    (sd_valid),
      .i_sd_ready    (i_cl_lane[0].sd_ready),
      .o_sd_req      (sd_req),
      .i_sd_rsp_valid(i_cl_lane[0].sd_rsp_valid),
      .o_sd_rsp_ready(sd_rsp_ready),
      .i_sd_rsp      (i_cl_lane[0].sd_rsp),
      .o_idle        (sport_idle)
  );

  assign o_idle     = a1_idle && a2_idle && sport_idle;
  assign o_vec_idle = a1_idle && a2_idle;

endmodule : pip_cluster_top
