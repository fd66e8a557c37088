// pip_seq: arithmetic sequencer of channel CH (the sequencer specification).
// Function: takes issued instructions in order, steps one EG micro-op per cycle over the body,
//   checks each with the scoreboard, runs the vs2, vs1 and vd operand streams ahead into their
//   queues, aligns operands across lanes, drives the lane functional units, packs and merges
//   their results and sends credit-reserved tokens to the writeback.
// Handshakes: issue valid/ready (ready registered); hazard request held until launch with
//   i_hz_ok in the same cycle, o_hz_nxt the request of the next cycle (look-ahead); VRF
//   requests held until granted, data VRF_RD_LAT cycles after the grant; FU requests
//   registered, i_fu_ready allows a request in the next cycle, responses
//   in order; o_res sent only with a result credit, one credit back per i_res_credit.
// Latency (no stalls): issue to first hazard request 2 cycles; hazard check to VRF request 1;
//   grant to FU request VRF_RD_LAT + 1; FU (2 for the VALU); response to o_res 1.
// Throughput: one micro-op per cycle and no bubble between instructions, when RES_CREDITS
//   covers the result-credit loop (FU latency + 3 + writeback credit delay).
// Datapath register banks load on clock gates (pip_icg) enabled by their load condition;
//   i_scan_en opens them.
module pip_seq
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
#(
    parameter int unsigned CH          = 0,
    // Launch credits of each operand stream and the micro-op queue's depth: a credit comes back
    // VRF_RD_LAT + 2 cycles after its launch plus up to 2 cycles of skew behind the other
    // streams (three streams starting in one bank). The data queues are smaller (see gen_opq).
    parameter int unsigned OPQ_DEPTH   = VRF_RD_LAT + 4,
    parameter int unsigned FU_LAT      = (CH == 0) ? 2 : ((CH == 1) ? 3 : 5),
    parameter int unsigned RES_CREDITS = resq_depth(CH)
) (
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_scan_en = 1'b0,
    // Issue from the scheduler
    input  logic                     i_iss_valid,
    output logic                     o_iss_ready,
    input  pip_iss_t                 i_iss,
    // Scoreboard hazard check
    output pip_hz_req_t              o_hz_req,
    output pip_hz_req_t              o_hz_nxt,
    input  logic                     i_hz_ok,
    // VRF read ports (index = role: vs2, vs1, vd)
    output pip_vrf_rreq_t            o_rreq          [NROLES],
    input  logic                     i_rgnt          [NROLES],
    input  pip_vrf_rrsp_t            i_rrsp          [NROLES],
    // Flop copy of v0
    input  logic          [VLEN-1:0] i_v0,
    // Functional-unit buses to and from the lanes
    output pip_fu_req_t              o_fu_req        [NLANES],
    input  logic                     i_fu_ready,
    input  pip_fu_rsp_t              i_fu_rsp        [NLANES],
    // Result tokens to the writeback
    output pip_res_t                 o_res,
    input  logic                     i_res_credit,
    // Status
    output logic                     o_idle
);

  // Micro-ops in the functional unit: fired in cycle a, answered in a + 1 + FU_LAT; the queue
  // takes a push in the cycle its head is popped, so FU_LAT + 1 entries cover the loop.
  localparam int unsigned MD_DEPTH = FU_LAT + 1;
  localparam int unsigned RC_CNT_W = $clog2(RES_CREDITS + 1);

  if (CH > 2) begin : gen_ch_check
    $error("pip_seq: CH must be 0, 1 or 2");
  end
  if (OPQ_DEPTH < 3) begin : gen_opq_check
    $error("pip_seq: OPQ_DEPTH must be at least 3");
  end
  if (FU_LAT < 2) begin : gen_lat_check
    $error("pip_seq: FU_LAT must be at least 2");
  end
  if (RES_CREDITS < 1) begin : gen_credit_check
    $error("pip_seq: RES_CREDITS must be at least 1");
  end
  if ((NLANES < 2) || ((NLANES & (NLANES - 1)) != 0)) begin : gen_lanes_check
    $error("pip_seq: NLANES must be a power of two of at least 2");
  end
  if ((EGS_PER_REG & (EGS_PER_REG - 1)) != 0) begin : gen_egs_check
    $error("pip_seq: EGS_PER_REG must be a power of two");
  end

  logic         [  NROLES-1:0] opq_avail;
  logic         [  NROLES-1:0] opq_push;
  pip_sbid_t                   opq_sb_id;
  pip_word_t                   opq_word      [NROLES];
  logic         [  NROLES-1:0] opd_valid;
  pip_eg_t                     opd           [NROLES];
  logic         [  NROLES-1:0] opd_pop;
  logic         [  NROLES-1:0] opq_empty;
  logic                        uop_valid;
  logic                        uop_pop;
  pip_seq_exe_t                uop;
  logic                        ctrl_idle;
  logic                        res_avail;
  logic                        res_take;
  logic         [RC_CNT_W-1:0] res_count;
  logic                        md_ready;
  logic                        md_push;
  pip_seq_md_t                 md_in;
  logic                        md_valid;
  logic                        md_pop;
  pip_seq_md_t                 md_head;
  logic                        md_empty;
  logic                        align_busy;
  logic                        res_busy;
  logic                        unused_status;

  // ---------------------------------------------------------------------------------------
  // Instruction queue, stepping, hazard stage, launch
  // ---------------------------------------------------------------------------------------
  pip_seq_ctrl #(
      .CH        (CH),
      .UOPQ_DEPTH(OPQ_DEPTH)
  ) u_ctrl (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_scan_en  (i_scan_en),
      .i_iss_valid(i_iss_valid),
      .o_iss_ready(o_iss_ready),
      .i_iss      (i_iss),
      .o_hz_req   (o_hz_req),
      .o_hz_nxt   (o_hz_nxt),
      .i_hz_ok    (i_hz_ok),
      .i_opq_avail(opq_avail),
      .o_opq_push (opq_push),
      .o_opq_sb_id(opq_sb_id),
      .o_opq_word (opq_word),
      .i_v0       (i_v0),
      .o_uop_valid(uop_valid),
      .i_uop_pop  (uop_pop),
      .o_uop      (uop),
      .o_idle     (ctrl_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Operand streams
  // ---------------------------------------------------------------------------------------
  for (genvar r = 0; r < NROLES; r++) begin : gen_opq
    // Data queue: a data credit taken at the grant returns VRF_RD_LAT + 1 + w cycles later, w
    // the cycles the data waits at the head for the other operands. Equal ages go to the lower
    // requester index in the VRF arbiter (vs2, vs1, vd), so w <= 2 for vs2 and w <= 1 for vs1
    // and vd; a stream granted later waits as a request instead, under its launch credit.
    pip_seq_opq #(
        .DEPTH     (OPQ_DEPTH),
        .DATA_DEPTH(VRF_RD_LAT + ((r == 0) ? 3 : 2)),
        .ROLE      (pip_role_e'(r))
    ) u_opq (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (opq_push[r]),
        .i_sb_id(opq_sb_id),
        .i_word (opq_word[r]),
        .o_avail(opq_avail[r]),
        .o_rreq (o_rreq[r]),
        .i_rgnt (i_rgnt[r]),
        .i_rrsp (i_rrsp[r]),
        .o_valid(opd_valid[r]),
        .o_data (opd[r]),
        .i_pop  (opd_pop[r]),
        .o_empty(opq_empty[r])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Alignment stage and result credits
  // ---------------------------------------------------------------------------------------
  pip_credit_cnt #(
      .CREDITS(RES_CREDITS),
      .GIVE_W (1)
  ) u_res_credit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (res_take),
      .i_give (i_res_credit),
      .o_avail(res_avail),
      .o_count(res_count)
  );

  pip_seq_align #(
      .CH(CH)
  ) u_align (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_scan_en  (i_scan_en),
      .i_uop_valid(uop_valid),
      .i_uop      (uop),
      .o_uop_pop  (uop_pop),
      .i_opd_valid(opd_valid),
      .i_opd      (opd),
      .o_opd_pop  (opd_pop),
      .i_res_avail(res_avail),
      .o_res_take (res_take),
      .i_fu_ready (i_fu_ready),
      .o_fu_req   (o_fu_req),
      .i_md_ready (md_ready),
      .o_md_push  (md_push),
      .o_md       (md_in),
      .o_busy     (align_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Metadata of micro-ops in the functional unit, popped by their responses
  // ---------------------------------------------------------------------------------------
  pip_seq_mdq #(
      .DEPTH(MD_DEPTH),
      .T    (pip_seq_md_t)
  ) u_mdq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (md_push),
      .i_push_data(md_in),
      .o_ready    (md_ready),
      .o_valid    (md_valid),
      .o_data     (md_head),
      .i_pop      (md_pop),
      .o_empty    (md_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Result stage
  // ---------------------------------------------------------------------------------------
  pip_seq_res #(
      .CH(CH)
  ) u_res (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_scan_en (i_scan_en),
      .i_fu_rsp  (i_fu_rsp),
      .i_md_valid(md_valid),
      .i_md      (md_head),
      .o_md_pop  (md_pop),
      .o_res     (o_res),
      .o_busy    (res_busy)
  );

  assign o_idle = ctrl_idle && (&opq_empty) && md_empty && !align_busy && !res_busy;
  // res_count is read by the assertions only.
  assign unused_status = ^res_count;

`ifndef SYNTHESIS
  a_res_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) res_take |-> res_avail)
  else $error("pip_seq: result launched without a credit");
  a_res_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_res_credit |-> (res_count < RC_CNT_W'(RES_CREDITS)) || res_take)
  else $error("pip_seq: more result credits returned than taken");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {i_iss_valid, i_hz_ok, i_fu_ready, i_res_credit}
  ))
  else $error("pip_seq: control input unknown");
`endif

endmodule
