// pip_seq_align: alignment stage of the arithmetic sequencer (the sequencer specification,
// section "Alignment stage").
// Fire: the micro-op at the head of the micro-op queue fires when every operand it uses is at
//   its stream's head (data may arrive in this cycle), a result credit is available if it
//   emits a token, the functional unit is ready and the metadata queue has space. Firing pops
//   the micro-op and the operands it is the last user of, takes the credit, loads the lane
//   request registers and pushes the micro-op's metadata (with the old destination word).
// Alignment (fixed, per lane L): vs2 full word, or the (q*NLANES + L)-th chunk of 64 >> r2
//   bits; vs1 full word, the 32-bit chunk (q1*NLANES + L), or the scalar pattern; element
//   slots [L*n, (L+1)*n) of ebit and eact; ebase + L*n.
// Latency: o_fu_req is valid in the cycle after the fire.
// ARITH1 (CH = 1): the stage does not fire in the cycle after it fired an iterative micro-op
//   (MUL_DIV .. MUL_FSQRT); from the cycle after that request the cluster holds i_fu_ready
//   low until the dividers' results are taken (shared cluster specification, "Divider and
//   ARITH1 control").
module pip_seq_align
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
#(
    parameter int unsigned CH = 0
) (
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_scan_en = 1'b0,
    // Micro-op queue head
    input  logic                      i_uop_valid,
    input  pip_seq_exe_t              i_uop,
    output logic                      o_uop_pop,
    // Operand stream heads (index = role)
    input  logic         [NROLES-1:0] i_opd_valid,
    input  pip_eg_t                   i_opd           [NROLES],
    output logic         [NROLES-1:0] o_opd_pop,
    // Result credits
    input  logic                      i_res_avail,
    output logic                      o_res_take,
    // Functional unit
    input  logic                      i_fu_ready,
    output pip_fu_req_t               o_fu_req        [NLANES],
    // Metadata queue
    input  logic                      i_md_ready,
    output logic                      o_md_push,
    output pip_seq_md_t               o_md,
    // Status: a request is in the lane request registers
    output logic                      o_busy
);

  logic                                        opd_ok;
  logic                                        fire;
  pip_eg_t                                     d2;
  pip_eg_t                                     d1;
  pip_eg_t                                     d3;
  pip_fu_req_t                                 req         [NLANES];
  logic                                        fu_valid_r;
  logic        [3:0][NLANES-1:0][EL_SLOTS-1:0] bit_ls;
  logic        [3:0][NLANES-1:0][EL_SLOTS-1:0] act_ls;
  pip_fu_req_t                                 fu_req_r    [NLANES];

  logic                                        iter;
  logic                                        iter_hold_r;

  assign opd_ok = (!i_uop.use2 || i_opd_valid[ROLE_VS2]) &&
                  (!i_uop.use1 || i_opd_valid[ROLE_VS1]) &&
                  (!i_uop.use3 || i_opd_valid[ROLE_VS3]);
  assign iter = (CH == 1) && (i_uop.op >= 7'(MUL_DIV));
  assign fire = i_uop_valid && opd_ok && (!i_uop.emit || i_res_avail) && i_fu_ready &&
      i_md_ready && !iter_hold_r;

  // The cycle after an iterative micro-op fired, i_fu_ready does not yet show the divider
  // busy (it is registered from the request): hold the stage for that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iter_hold_r <= 1'b0;
    end else begin
      iter_hold_r <= fire && iter;
    end
  end

  assign o_uop_pop = fire;
  assign o_opd_pop[ROLE_VS2] = fire && i_uop.pop2;
  assign o_opd_pop[ROLE_VS1] = fire && i_uop.pop1;
  assign o_opd_pop[ROLE_VS3] = fire && i_uop.use3;
  assign o_res_take = fire && i_uop.emit;
  assign o_md_push = fire;

  // Operands not used by the micro-op are zero (no unknown data into the lanes).
  assign d2 = i_uop.use2 ? i_opd[ROLE_VS2] : '0;
  assign d1 = i_uop.use1 ? i_opd[ROLE_VS1] : '0;
  assign d3 = i_uop.use3 ? i_opd[ROLE_VS3] : '0;

  // Element status of the micro-op, from the v0 bits it took at launch and its body range.
  logic [DLEN_BYTES-1:0] el_new;
  logic [DLEN_BYTES-1:0] el_one;
  logic [DLEN_BYTES-1:0] el_bit;
  logic [DLEN_BYTES-1:0] el_act;

  pip_seq_elem u_elem (
      .i_empty    (i_uop.empty),
      .i_lo_c     (i_uop.lo_c),
      .i_hi_c     (i_uop.hi_c),
      .i_mask_en  (i_uop.mask_en),
      .i_ebit_mode(i_uop.ebit_mode),
      .i_vma      (i_uop.vma),
      .i_vta      (i_uop.vta),
      .i_v0sl     (i_uop.el_v0),
      .o_new      (el_new),
      .o_one      (el_one),
      .o_bit      (el_bit),
      .o_act      (el_act)
  );

  // ---------------------------------------------------------------------------------------
  // Per-lane alignment
  // ---------------------------------------------------------------------------------------
  // Element slots of lane l: [l*n, (l+1)*n) of the micro-op's elements, n = 8 >> s.
  for (genvar s = 0; s < 4; s++) begin : gen_slots
    localparam int unsigned N = EL_SLOTS >> s;
    logic [NLANES-1:0][N-1:0] vbit;
    logic [NLANES-1:0][N-1:0] vact;
    assign vbit = el_bit[NLANES*N-1:0];
    assign vact = el_act[NLANES*N-1:0];
    for (genvar l = 0; l < NLANES; l++) begin : gen_l
      if (s == 0) begin : gen_full
        assign bit_ls[s][l] = vbit[l];
        assign act_ls[s][l] = vact[l];
      end else begin : gen_part
        assign bit_ls[s][l] = {{(EL_SLOTS - N) {1'b0}}, vbit[l]};
        assign act_ls[s][l] = {{(EL_SLOTS - N) {1'b0}}, vact[l]};
      end
    end
  end

  for (genvar l = 0; l < NLANES; l++) begin : gen_lane
    logic [         3:0][  LANE_W-1:0] a_r;  // vs2 operand for r2 = 0..3
    logic [  LANE_W-1:0]               b_vec;
    logic [2*NLANES-1:0][LANE_W/2-1:0] view1;

    assign a_r[0] = d2[l];
    for (genvar r = 1; r < 4; r++) begin : gen_r
      localparam int unsigned CW = LANE_W >> r;
      logic [(NLANES<<r)-1:0][CW-1:0] view;
      logic [          r-1:0]         q;
      assign view   = d2;
      assign q      = i_uop.q2[r-1:0];
      assign a_r[r] = LANE_W'(view[{q, NLANES_L2'(l)}]);
    end

    // vs1: 32-bit chunk (q1*NLANES + l) when r1 is set.
    assign view1 = d1;
    assign b_vec = i_uop.r1 ? LANE_W'(view1[{i_uop.q1, NLANES_L2'(l)}]) : d1[l];

    always_comb begin
      req[l]       = '0;
      req[l].valid = 1'b1;
      req[l].op    = i_uop.op;
      req[l].sew   = i_uop.eew;
      req[l].a_ext = i_uop.r2;
      req[l].b_ext = i_uop.r1;
      req[l].a     = a_r[i_uop.r2];
      req[l].b     = i_uop.b_scalar ? i_uop.scalar : b_vec;
      // The VALU (ARITH0) reads neither an accumulator nor a rounding mode.
      req[l].c     = (CH == 0) ? '0 : d3[l];
      req[l].ebit  = bit_ls[i_uop.eew][l];
      req[l].eact  = act_ls[i_uop.eew][l];
      req[l].ebase = i_uop.ebase | (pip_vl_t'(l) << (2'd3 - i_uop.eew));
      req[l].vxrm  = i_uop.vxrm;
      req[l].frm   = (CH == 0) ? '0 : i_uop.frm;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lane request registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fu_valid_r <= 1'b0;
    end else begin
      fu_valid_r <= fire;
    end
  end

  // One clock gate for the request registers of every lane, enabled by fire.
  logic req_clk;

  pip_icg u_icg_req (
      .i_clk    (i_clk),
      .i_en     (fire),
      .i_test_en(i_scan_en),
      .o_clk    (req_clk)
  );

  for (genvar l = 0; l < NLANES; l++) begin : gen_req_r
    always_ff @(posedge req_clk) begin
      fu_req_r[l] <= req[l];
    end
    always_comb begin
      o_fu_req[l]       = fu_req_r[l];
      o_fu_req[l].valid = fu_valid_r;
    end
  end

  assign o_busy = fu_valid_r;

  // ---------------------------------------------------------------------------------------
  // Metadata for the result stage
  // ---------------------------------------------------------------------------------------
  always_comb begin
    o_md            = '0;
    o_md.sb_id      = i_uop.sb_id;
    o_md.mode       = i_uop.mode;
    o_md.empty      = i_uop.empty;
    o_md.eew        = i_uop.eew;
    o_md.emit       = i_uop.emit;
    o_md.last       = i_uop.last;
    o_md.word_first = i_uop.word_first;
    o_md.wd         = i_uop.wd;
    o_md.seg        = i_uop.seg;
    o_md.el_new     = el_new;
    o_md.el_one     = el_one;
    o_md.lo_c       = i_uop.lo_c;
    o_md.hi_c       = i_uop.hi_c;
    o_md.vta        = i_uop.vta;
    o_md.old        = d3;
  end

`ifndef SYNTHESIS
  a_pop_only_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_uop_valid |-> (!i_uop.pop2 || i_uop.use2) && (!i_uop.pop1 || i_uop.use1))
  else $error("pip_seq_align: operand popped by a micro-op that does not use it");
  a_take_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) o_res_take |-> i_res_avail)
  else $error("pip_seq_align: result credit taken while none is available");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {i_uop_valid, i_opd_valid, i_res_avail, i_fu_ready, i_md_ready}
  ))
  else $error("pip_seq_align: control input unknown");
  a_iter_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) fire && iter |=> !fire)
  else $error("pip_seq_align: micro-op fired in the cycle after an iterative one");
`endif

endmodule
