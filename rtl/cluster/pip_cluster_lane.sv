// pip_cluster_lane: the shared arithmetic cluster of one lane (the shared cluster
// specification, "Lane module"): pip_imul and pip_div behind ARITH1, pip_fma and pip_fpmisc
// behind ARITH2, and lane 0's scalar slots.
// Routing: an ARITH1 micro-op goes to pip_imul for MUL_MUL .. MUL_SMUL and to pip_div for
//   MUL_DIV .. MUL_FSQRT; an ARITH2 micro-op to pip_fma for FP_ADD .. FP_WNMSAC and to
//   pip_fpmisc otherwise. A scalar request (i_s_sel: one registered valid per pipelined unit,
//   lane 0 only) enters its unit in the cycle it is valid; the scalar port guarantees that the
//   unit's channel sends no vector micro-op in that cycle.
// Clock gates (pip_icg): a unit's clock is enabled by i_unit_clk_en (its channel's and, in
//   lane 0, the scalar port's activity, registered in pip_cluster_top), a pad stage's and a
//   unit's register bank's by its valid flag; i_scan_en (and i_mbist_en for units) opens them.
// Latency: ARITH1 multiplier 3 cycles; ARITH2 5 cycles for both units (pip_fpmisc's 3-cycle
//   result is delayed by 2 registers). Scalar results of every pipelined unit come back 5
//   cycles after i_s_valid (the multiplier's scalar result is delayed by 2): at most one per
//   cycle because the scalar port issues at most one scalar slot per cycle.
// Slot tagging: a tag pipeline per unit marks scalar slots; a tagged result leaves on o_s_rsp
//   only, an untagged one on the channel's response.
// Divider: vector port with o_a1_div_busy and a result held until i_a1_div_ack; scalar port
//   valid/ready on both sides (connected straight to pip_div). Reset clears valids and tags.
module pip_cluster_lane
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
  import pip_cluster_pkg::*;
(
    // Clock and reset
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Unit clock gates: functional enables (index CL_CG_*), scan shift and MBIST force them on
    input  logic        [  CL_NCG-1:0] i_unit_clk_en,
    input  logic                       i_scan_en,
    input  logic                       i_mbist_en,
    // ARITH1: multiplier result and the divider's held result
    input  pip_fu_req_t                i_a1_req,
    output pip_fu_rsp_t                o_a1_rsp,
    output logic                       o_a1_div_valid,
    output pip_fu_rsp_t                o_a1_div_rsp,
    input  logic                       i_a1_div_ack,
    output logic                       o_a1_div_busy,
    // ARITH2
    input  pip_fu_req_t                i_a2_req,
    output pip_fu_rsp_t                o_a2_rsp,
    // Scalar slot of a pipelined unit, one valid per unit (lane 0; tied off in the other lanes)
    input  logic        [CL_NSLOT-1:0] i_s_sel,
    input  pip_fu_req_t                i_s_req,
    output logic                       o_s_rsp_valid,
    output pip_fu_rsp_t                o_s_rsp,
    // Scalar divider port (lane 0; tied off in the other lanes)
    input  logic                       i_sd_valid,
    output logic                       o_sd_ready,
    input  pip_fu_req_t                i_sd_req,
    output logic                       o_sd_rsp_valid,
    input  logic                       i_sd_rsp_ready,
    output pip_fu_rsp_t                o_sd_rsp
);

  localparam int unsigned LAT = 5;  // ARITH2 latency and the scalar pick-off latency
  localparam int unsigned MUL_LAT = 3;
  localparam int unsigned MISC_LAT = 3;
  localparam int unsigned MISC_PAD = LAT - MISC_LAT;  // delay registers behind pip_fpmisc
  localparam int unsigned MUL_PAD = LAT - MUL_LAT;  // delay of the multiplier's scalar result

  // ---------------------------------------------------------------------------------------
  // Routing
  // ---------------------------------------------------------------------------------------
  logic        a1_div;  // ARITH1 micro-op is iterative
  logic        a2_misc;  // ARITH2 micro-op belongs to pip_fpmisc
  logic        v_mul;
  logic        v_div;
  logic        v_fma;
  logic        v_misc;
  logic        s_mul;
  logic        s_fma;
  logic        s_misc;
  pip_fu_req_t mul_req;
  pip_fu_req_t div_req;
  pip_fu_req_t fma_req;
  pip_fu_req_t misc_req;

  assign a1_div  = (i_a1_req.op >= 7'(MUL_DIV));
  assign a2_misc = (i_a2_req.op >= 7'(FP_MIN));
  assign v_mul   = i_a1_req.valid && !a1_div;
  assign v_div   = i_a1_req.valid && a1_div;
  assign v_fma   = i_a2_req.valid && !a2_misc;
  assign v_misc  = i_a2_req.valid && a2_misc;
  assign s_mul   = i_s_sel[CL_IMUL];
  assign s_fma   = i_s_sel[CL_FMA];
  assign s_misc  = i_s_sel[CL_FPMISC];

  // A scalar slot replaces the channel's vector micro-op (there is none in that cycle).
  always_comb begin
    mul_req        = s_mul ? i_s_req : i_a1_req;
    mul_req.valid  = v_mul || s_mul;
    div_req        = i_a1_req;
    div_req.valid  = v_div;
    fma_req        = s_fma ? i_s_req : i_a2_req;
    fma_req.valid  = v_fma || s_fma;
    misc_req       = s_misc ? i_s_req : i_a2_req;
    misc_req.valid = v_misc || s_misc;
  end

  // ---------------------------------------------------------------------------------------
  // Unit clock gates
  // ---------------------------------------------------------------------------------------
  logic [CL_NCG-1:0] unit_clk;

  for (genvar u = 0; u < CL_NCG; u++) begin : gen_unit_cg
    pip_icg u_icg (
        .i_clk    (i_clk),
        .i_en     (i_unit_clk_en[u] || i_mbist_en),
        .i_test_en(i_scan_en),
        .o_clk    (unit_clk[u])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------------------
  pip_fu_rsp_t mul_rsp;
  pip_fu_rsp_t fma_rsp;
  pip_fu_rsp_t misc_rsp;
  logic        div_rsp_valid;
  pip_fu_rsp_t div_rsp;

  pip_imul u_imul (
      .i_clk    (unit_clk[CL_CG_MUL]),
      .i_rst_n  (i_rst_n),
      .i_scan_en(i_scan_en),
      .i_req    (mul_req),
      .o_rsp    (mul_rsp)
  );

  pip_div u_div (
      .i_clk       (unit_clk[CL_CG_DIV]),
      .i_rst_n     (i_rst_n),
      .i_scan_en   (i_scan_en),
      .i_req       (div_req),
      .o_busy      (o_a1_div_busy),
      .o_rsp_valid (div_rsp_valid),
      .o_rsp       (div_rsp),
      .i_rsp_ack   (i_a1_div_ack),
      .i_sreq_valid(i_sd_valid),
      .o_sreq_ready(o_sd_ready),
      .i_sreq      (i_sd_req),
      .o_srsp_valid(o_sd_rsp_valid),
      .i_srsp_ready(i_sd_rsp_ready),
      .o_srsp      (o_sd_rsp)
  );

  pip_fma u_fma (
      .i_clk    (unit_clk[CL_CG_FMA]),
      .i_rst_n  (i_rst_n),
      .i_scan_en(i_scan_en),
      .i_req    (fma_req),
      .o_rsp    (fma_rsp)
  );

  pip_fpmisc u_fpmisc (
      .i_clk    (unit_clk[CL_CG_MISC]),
      .i_rst_n  (i_rst_n),
      .i_scan_en(i_scan_en),
      .i_req    (misc_req),
      .o_rsp    (misc_rsp)
  );

  // ---------------------------------------------------------------------------------------
  // Scalar slot tags, one pipeline per unit: tag[i] marks the request of i+1 cycles ago
  // ---------------------------------------------------------------------------------------
  logic [MUL_LAT-1:0] mul_tag_r;
  logic [    LAT-1:0] fma_tag_r;
  logic [    LAT-1:0] misc_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_tag_r  <= '0;
      fma_tag_r  <= '0;
      misc_tag_r <= '0;
    end else begin
      mul_tag_r  <= {mul_tag_r[MUL_LAT-2:0], s_mul};
      fma_tag_r  <= {fma_tag_r[LAT-2:0], s_fma};
      misc_tag_r <= {misc_tag_r[LAT-2:0], s_misc};
    end
  end

  // ---------------------------------------------------------------------------------------
  // pip_fpmisc result padded to 5 cycles; the multiplier's scalar result likewise
  // ---------------------------------------------------------------------------------------
  pip_fu_rsp_t misc_pad                                                      [MISC_PAD];
  logic        misc_pad_v_r                                                  [MISC_PAD];
  pip_fu_rsp_t mul_pad                                                       [ MUL_PAD];
  logic        mul_pad_v_r                                                   [ MUL_PAD];
  logic        mul_s_out;  // scalar multiplier result leaving the multiplier

  assign mul_s_out = mul_rsp.valid && mul_tag_r[MUL_LAT-1];

  for (genvar i = 0; i < MISC_PAD; i++) begin : gen_misc_pad
    logic        v_in;
    pip_fu_rsp_t d_in;
    if (i == 0) begin : gen_first
      assign v_in = misc_rsp.valid;
      assign d_in = misc_rsp;
    end else begin : gen_next
      assign v_in = misc_pad_v_r[i-1];
      assign d_in = misc_pad[i-1];
    end
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        misc_pad_v_r[i] <= 1'b0;
      end else begin
        misc_pad_v_r[i] <= v_in;
      end
    end
    // The stage loads on a clock gate (one gate instead of a multiplexer per register bit).
    logic pad_clk;
    pip_icg u_icg (
        .i_clk    (i_clk),
        .i_en     (v_in),
        .i_test_en(i_scan_en),
        .o_clk    (pad_clk)
    );
    pip_fu_rsp_t pad_r;
    always_ff @(posedge pad_clk) begin
      pad_r <= d_in;
    end
    assign misc_pad[i] = pad_r;
  end

  for (genvar i = 0; i < MUL_PAD; i++) begin : gen_mul_pad
    logic        v_in;
    pip_fu_rsp_t d_in;
    if (i == 0) begin : gen_first
      assign v_in = mul_s_out;
      assign d_in = mul_rsp;
    end else begin : gen_next
      assign v_in = mul_pad_v_r[i-1];
      assign d_in = mul_pad[i-1];
    end
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        mul_pad_v_r[i] <= 1'b0;
      end else begin
        mul_pad_v_r[i] <= v_in;
      end
    end
    // The stage loads on a clock gate (one gate instead of a multiplexer per register bit).
    logic pad_clk;
    pip_icg u_icg (
        .i_clk    (i_clk),
        .i_en     (v_in),
        .i_test_en(i_scan_en),
        .o_clk    (pad_clk)
    );
    pip_fu_rsp_t pad_r;
    always_ff @(posedge pad_clk) begin
      pad_r <= d_in;
    end
    assign mul_pad[i] = pad_r;
  end

  // ---------------------------------------------------------------------------------------
  // Result pick-off
  // ---------------------------------------------------------------------------------------
  pip_fu_rsp_t misc_out;
  logic        misc_out_v;
  logic        fma_s_out;
  logic        misc_s_out;
  logic        mul_s_pad;

  assign misc_out_v = misc_pad_v_r[MISC_PAD-1];
  assign misc_out   = misc_pad[MISC_PAD-1];
  assign fma_s_out  = fma_rsp.valid && fma_tag_r[LAT-1];
  assign misc_s_out = misc_out_v && misc_tag_r[LAT-1];
  assign mul_s_pad  = mul_pad_v_r[MUL_PAD-1];

  // Vector responses: untagged results. The two ARITH2 units never answer in the same cycle
  // (one ARITH2 request per cycle, same latency).
  always_comb begin
    o_a1_rsp       = mul_rsp;
    o_a1_rsp.valid = mul_rsp.valid && !mul_tag_r[MUL_LAT-1];
    if (misc_out_v && !misc_s_out) begin
      o_a2_rsp = misc_out;
    end else begin
      o_a2_rsp = fma_rsp;
    end
    o_a2_rsp.valid = (fma_rsp.valid && !fma_s_out) || (misc_out_v && !misc_s_out);
  end

  // Scalar response: the one tagged result of this cycle.
  always_comb begin
    if (fma_s_out) begin
      o_s_rsp = fma_rsp;
    end else if (misc_s_out) begin
      o_s_rsp = misc_out;
    end else begin
      o_s_rsp = mul_pad[MUL_PAD-1];
    end
    o_s_rsp.valid = fma_s_out || misc_s_out || mul_s_pad;
  end
  assign o_s_rsp_valid  = o_s_rsp.valid;

  assign o_a1_div_valid = div_rsp_valid;
  always_comb begin
    o_a1_div_rsp       = div_rsp;
    o_a1_div_rsp.valid = div_rsp_valid;
  end

`ifndef SYNTHESIS
  a_no_vector_in_scalar_slot_a1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) s_mul |-> !i_a1_req.valid)
  else $error("pip_cluster_lane: ARITH1 micro-op in a scalar multiply slot");
  a_no_vector_in_scalar_slot_a2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (s_fma || s_misc) |-> !i_a2_req.valid)
  else $error("pip_cluster_lane: ARITH2 micro-op in a scalar FP slot");
  a_route_a1_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) $onehot0(
      {v_mul, v_div, s_mul}
  ))
  else $error("pip_cluster_lane: ARITH1 request routed to more than one unit");
  a_route_a2_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) $onehot0(
      {v_fma, v_misc, s_fma, s_misc}
  ))
  else $error("pip_cluster_lane: ARITH2 request routed to more than one unit");
  a_scalar_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) $onehot0(i_s_sel))
  else $error("pip_cluster_lane: scalar slot selects more than one unit");
  // A closed unit clock gate sees no request and holds no work.
  logic [CL_NCG-1:0] cg_open;
  assign cg_open = i_unit_clk_en | {CL_NCG{i_mbist_en || i_scan_en}};
  a_gated_fma_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    !cg_open[CL_CG_FMA] |-> (!fma_req.valid && !fma_rsp.valid && (fma_tag_r == '0)))
  else $error("pip_cluster_lane: FMA request or result while its clock is gated");
  a_gated_misc_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    !cg_open[CL_CG_MISC] |-> (!misc_req.valid && !misc_rsp.valid))
  else $error("pip_cluster_lane: FP miscellaneous request or result while its clock is gated");
  a_gated_mul_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    !cg_open[CL_CG_MUL] |-> (!mul_req.valid && !mul_rsp.valid))
  else $error("pip_cluster_lane: multiplier request or result while its clock is gated");
  a_gated_div_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    !cg_open[CL_CG_DIV] |-> (!div_req.valid && !i_sd_valid && !o_a1_div_busy && !div_rsp_valid
                             && !o_sd_rsp_valid))
  else $error("pip_cluster_lane: divider request or result while its clock is gated");
  a_scalar_rsp_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) $onehot0(
      {fma_s_out, misc_s_out, mul_s_pad}
  ))
  else $error("pip_cluster_lane: two scalar results in one cycle");
  a_a2_rsp_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) $onehot0(
      {fma_rsp.valid && !fma_s_out, misc_out_v && !misc_s_out}
  ))
  else $error("pip_cluster_lane: both ARITH2 units answer in one cycle");
  // The tags predict the units' fixed latencies: a tagged slot has a result.
  a_fma_tag_has_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    fma_tag_r[LAT-1] |-> fma_rsp.valid)
  else $error("pip_cluster_lane: no FMA result for a scalar slot");
  a_misc_tag_has_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    misc_tag_r[LAT-1] |-> misc_out_v)
  else $error("pip_cluster_lane: no FP miscellaneous result for a scalar slot");
  a_mul_tag_has_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    mul_tag_r[MUL_LAT-1] |-> mul_rsp.valid)
  else $error("pip_cluster_lane: no multiplier result for a scalar slot");
  a_div_req_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) v_div |-> !o_a1_div_busy)
  else $error("pip_cluster_lane: divider micro-op sent while the divider is busy");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {
        i_a1_req.valid,
        i_a2_req.valid,
        i_s_sel,
        i_sd_valid,
        i_a1_div_ack,
        i_sd_rsp_ready,
        i_unit_clk_en
      }
  ))
  else $error("pip_cluster_lane: control input unknown");
`endif

endmodule : pip_cluster_lane
