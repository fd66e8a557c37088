// pip_perm: permute and reduction unit (the PERM specification).
// Function: slides, vrgather / vrgatherei16, vcompress, integer and FP reductions, vcpop,
//   vfirst, vmsbf / vmsif / vmsof, viota, vmv.x.s and vfmv.f.s. Issued instructions are turned
//   into steps (one VRF read or none each), checked with the scoreboard, read through the
//   requester RQ_PERM and executed by one datapath per class; tokens leave in step order with
//   a result credit taken at launch.
// Handshakes: issue valid/ready (ready registered); hazard request held until launch, i_hz_ok
//   in the same cycle, o_hz_nxt the request of the next cycle (look-ahead port); VRF request
//   held until granted, data VRF_RD_LAT cycles after the grant;
//   o_res only with a credit, one credit back per i_res_credit.
// Latency: acceptance in cycle 0, first hazard check in cycle 2, first data cycle D0 in cycle 5
//   with an immediate check and grant, token on o_res Lc cycles after D0 (slides and vcompress
//   5, gathers 2, vmsbf/vmsif/vmsof 2, vcpop/vfirst 3, viota 4, reduction results, scalar moves
//   and completions 2).
// Throughput: one step per cycle; no bubble between instructions except where a shorter
//   datapath follows a longer one (token order) and where a FIN waits for its reduction.
// Datapath register banks load on clock gates (pip_icg) enabled by their load condition;
//   i_scan_en opens them.
module pip_perm
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_perm_pkg::*;
#(
    parameter int unsigned RES_CREDITS = resq_depth(32'(UNIT_PERM)),
    parameter int unsigned RDQ_DEPTH   = 2,
    parameter int unsigned OLDQ_DEPTH  = 4,
    parameter int unsigned FBUF_DEPTH  = 6
) (
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_scan_en = 1'b0,
    // Issue from the scheduler
    input  logic                     i_iss_valid,
    output logic                     o_iss_ready,
    input  pip_iss_t                 i_iss,
    // Scoreboard hazard check (port HZ_PERM)
    output pip_hz_req_t              o_hz_req,
    output pip_hz_req_t              o_hz_nxt,
    input  logic                     i_hz_ok,
    // VRF read (requester RQ_PERM)
    output pip_vrf_rreq_t            o_rreq,
    input  logic                     i_rgnt,
    input  pip_vrf_rrsp_t            i_rrsp,
    // Flop copy of v0
    input  logic          [VLEN-1:0] i_v0,
    // Result tokens to the writeback (source UNIT_PERM)
    output pip_res_t                 o_res,
    input  logic                     i_res_credit,
    // Status
    output logic                     o_idle
);

  if (RES_CREDITS < 1) begin : gen_credit_check
    $error("pip_perm: RES_CREDITS must be at least 1");
  end
  if ((NLANES < 2) || ((NLANES & (NLANES - 1)) != 0)) begin : gen_lanes_check
    $error("pip_perm: NLANES must be a power of two of at least 2");
  end
  if ((EGS_PER_REG & (EGS_PER_REG - 1)) != 0) begin : gen_egs_check
    $error("pip_perm: EGS_PER_REG must be a power of two");
  end
  if (LANE_W != 64) begin : gen_lane_check
    $error("pip_perm: the datapaths need LANE_W = 64");
  end

  // ---------------------------------------------------------------------------------------
  // Steps, launch, credits
  // ---------------------------------------------------------------------------------------
  logic                                       launch;
  pip_perm_step_t                             step;
  logic                                       rdq_ready;
  logic                                       res_avail;
  logic                                       res_take;
  logic                                       old_avail;
  logic                                       old_take;
  logic                                       old_give;
  logic                                       fb_avail;
  logic                                       fb_take;
  logic                                       fb_give;
  logic                                       refund;
  logic                                       step_idle;
  logic                                       cmp_done;
  logic           [                    J_W:0] cmp_d;
  logic           [$clog2(RES_CREDITS+1)-1:0] res_count;
  logic           [ $clog2(OLDQ_DEPTH+1)-1:0] old_count;
  logic           [ $clog2(FBUF_DEPTH+1)-1:0] fb_count;

  pip_perm_step u_step (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_scan_en  (i_scan_en),
      .i_iss_valid(i_iss_valid),
      .o_iss_ready(o_iss_ready),
      .i_iss      (i_iss),
      .o_hz_req   (o_hz_req),
      .o_hz_nxt   (o_hz_nxt),
      .i_hz_ok    (i_hz_ok),
      .o_launch   (launch),
      .o_step     (step),
      .i_rdq_ready(rdq_ready),
      .i_res_avail(res_avail),
      .o_res_take (res_take),
      .i_old_avail(old_avail),
      .o_old_take (old_take),
      .i_fb_avail (fb_avail),
      .o_fb_take  (fb_take),
      .i_cmp_done (cmp_done),
      .i_cmp_d    (cmp_d),
      .o_idle     (step_idle)
  );

  pip_credit_cnt #(
      .CREDITS(RES_CREDITS),
      .GIVE_W (2)
  ) u_res_cc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (res_take),
      .i_give (2'(i_res_credit) + 2'(refund)),
      .o_avail(res_avail),
      .o_count(res_count)
  );

  pip_credit_cnt #(
      .CREDITS(OLDQ_DEPTH),
      .GIVE_W (1)
  ) u_old_cc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (old_take),
      .i_give (old_give),
      .o_avail(old_avail),
      .o_count(old_count)
  );

  pip_credit_cnt #(
      .CREDITS(FBUF_DEPTH),
      .GIVE_W (1)
  ) u_fb_cc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (fb_take),
      .i_give (fb_give),
      .o_avail(fb_avail),
      .o_count(fb_count)
  );

  // ---------------------------------------------------------------------------------------
  // Launched steps, VRF request, delay line
  // ---------------------------------------------------------------------------------------
  logic           red_ready;
  logic           fred_ready;
  logic           gnt_valid;
  // The grant is decoded for FIN steps only.
  /* verilator lint_off UNUSEDSIGNAL */
  pip_perm_step_t gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           pre_valid;
  pip_perm_step_t pre_step;
  logic           d0_valid;
  pip_perm_step_t d0;
  logic           rdq_empty;

  pip_perm_rdq #(
      .RDQ_DEPTH(RDQ_DEPTH)
  ) u_rdq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (launch),
      .i_step      (step),
      .o_ready     (rdq_ready),
      .o_rreq      (o_rreq),
      .i_rgnt      (i_rgnt),
      .i_red_ready (red_ready),
      .i_fred_ready(fred_ready),
      .o_gnt_valid (gnt_valid),
      .o_gnt       (gnt),
      .o_pre_valid (pre_valid),
      .o_pre       (pre_step),
      .o_d0_valid  (d0_valid),
      .o_d0        (d0),
      .o_empty     (rdq_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Data cycle D0: read data; v0 bits of the step's EG (element layout) and mask word,
  // selected one cycle before D0 (the step in the last delay register) and registered, so
  // that i_v0 reaches a register through the bit select only.
  // ---------------------------------------------------------------------------------------
  pip_eg_t                    d0_data;
  logic    [  DB-1:0]         v0b;
  logic    [DLEN-1:0]         v0w;
  logic    [  DB-1:0]         v0b_nxt;
  logic    [DLEN-1:0]         v0w_nxt;
  logic    [     3:0][DB-1:0] v0b_u;
  logic                       old_push;
  logic                       red_fin_take;
  logic                       fred_fin_take;

  assign d0_data = d0.rd_en ? i_rrsp.data : '0;

  // v0 bits [vj * EPE(u) +: EPE(u)] at each width u
  for (genvar u = 0; u < 4; u++) begin : gen_v0
    localparam int unsigned EPE = DB >> u;
    localparam int unsigned NV = VLEN / EPE;
    logic [NV-1:0][EPE-1:0] view;
    assign view = i_v0;
    always_comb begin
      v0b_u[u] = '0;
      for (int unsigned i = 0; i < NV; i++) begin
        if (32'(pre_step.vj) == i) v0b_u[u] = DB'(view[i]);
      end
    end
  end

  assign v0b_nxt = v0b_u[pre_step.eew];

  always_comb begin
    v0w_nxt = '0;
    for (int unsigned k = 0; k < EGS_PER_REG; k++) begin
      if (32'(pre_step.vj) == k) v0w_nxt = i_v0[k*DLEN+:DLEN];
    end
  end

  // Datapath registers: loaded for every step one cycle before its D0.
  logic v0b_clk;

  pip_icg u_icg_v0b (
      .i_clk    (i_clk),
      .i_en     (pre_valid),
      .i_test_en(i_scan_en),
      .o_clk    (v0b_clk)
  );

  always_ff @(posedge v0b_clk) begin
    v0b <= v0b_nxt;
    v0w <= v0w_nxt;
  end

  assign old_push = d0_valid && d0.rd_en && (d0.role == ROLE_VS3) && (d0.kind != K_TAIL);
  assign red_fin_take = gnt_valid && (gnt.kind == K_FIN) && (gnt.path == PATH_RED);
  assign fred_fin_take = gnt_valid && (gnt.kind == K_FIN) && (gnt.path == PATH_FRED);

  // ---------------------------------------------------------------------------------------
  // Datapaths
  // ---------------------------------------------------------------------------------------
  pip_perm_pre_t pre       [NPATHS];
  logic          red_idle;
  logic          fred_idle;

  pip_perm_slide u_slide (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_scan_en  (i_scan_en),
      .i_pre_valid(pre_valid),
      .i_pre      (pre_step),
      .i_d0_valid (d0_valid),
      .i_d0       (d0),
      .i_data     (d0_data),
      .i_v0b      (v0b),
      .o_pre      (pre[PATH_SLIDE]),
      .o_refund   (refund),
      .o_cmp_done (cmp_done),
      .o_cmp_d    (cmp_d)
  );

  pip_perm_gather u_gather (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_scan_en (i_scan_en),
      .i_d0_valid(d0_valid),
      .i_d0      (d0),
      .i_data    (d0_data),
      .i_v0b     (v0b),
      .o_pre     (pre[PATH_GATHER])
  );

  pip_perm_red u_red (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_scan_en (i_scan_en),
      .i_d0_valid(d0_valid),
      .i_d0      (d0),
      .i_data    (d0_data),
      .i_v0b     (v0b),
      .i_fin_take(red_fin_take),
      .o_ready   (red_ready),
      .o_pre     (pre[PATH_RED]),
      .o_idle    (red_idle)
  );

  pip_perm_fred #(
      .FBUF_DEPTH(FBUF_DEPTH)
  ) u_fred (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_scan_en (i_scan_en),
      .i_d0_valid(d0_valid),
      .i_d0      (d0),
      .i_data    (d0_data),
      .i_v0b     (v0b),
      .i_fin_take(fred_fin_take),
      .o_ready   (fred_ready),
      .o_fb_give (fb_give),
      .o_pre     (pre[PATH_FRED]),
      .o_idle    (fred_idle)
  );

  pip_perm_mask u_mask (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_scan_en (i_scan_en),
      .i_d0_valid(d0_valid),
      .i_d0      (d0),
      .i_data    (d0_data),
      .i_v0b     (v0b),
      .i_v0w     (v0w),
      .o_pre     (pre[PATH_MASK])
  );

  // ---------------------------------------------------------------------------------------
  // Result stage
  // ---------------------------------------------------------------------------------------
  logic res_busy;

  pip_perm_res #(
      .OLDQ_DEPTH(OLDQ_DEPTH)
  ) u_res (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_scan_en (i_scan_en),
      .i_pre     (pre),
      .i_old_push(old_push),
      .i_old_data(i_rrsp.data),
      .o_old_give(old_give),
      .o_res     (o_res),
      .o_busy    (res_busy)
  );

  // Credit counts are for the assertions of the counters only.
  logic unused;
  assign unused = ^{res_count, old_count, fb_count};

  assign o_idle = step_idle && rdq_empty && red_idle && fred_idle && !res_busy;

`ifndef SYNTHESIS
  a_data_with_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_rrsp.valid == (d0_valid && d0.rd_en))
  else $error("pip_perm: read data not in the data cycle of a reading step");
  a_word_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    o_res.valid && !o_res.last && (o_res.lane_we != '0) ##1 o_res.valid &&
    (o_res.sb_id == $past(
      o_res.sb_id
  )) && (o_res.lane_we != '0) |-> (o_res.word > $past(
      o_res.word
  )))
  else $error("pip_perm: tokens of an instruction out of word order");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {o_iss_ready, o_hz_req.valid, o_rreq.valid, o_res.valid, o_idle}
  ))
  else $error("pip_perm: control output unknown");
`endif

endmodule : pip_perm
