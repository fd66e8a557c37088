// pip_fma: fused multiply-add unit of one lane of the shared cluster (the FMA specification;
// the shared cluster specification, section "Operations").
// Function: FP_ADD .. FP_WNMSAC of pip_fp_op_e on a 64-bit lane word (a = vs2, b = vs1 or
//   the scalar, c = vd): sew = 3 one binary64 element, sew = 2 two binary32 elements
//   (element e in bits [32e +: 32]); widening forms at sew = 3 with a_ext = 1 / b_ext = 1
//   marking a binary32 a[31:0] / b[31:0] (a_ext = 0: the .wv/.wf form). Every operation is
//   b * y + z with one rounding: y = 1.0 for the additions, z = none for the products. A
//   binary64-capable core computes the binary64 element or binary32 element 0; a binary32
//   core computes element 1. fflags: OR over the active elements (eact); inactive elements
//   raise nothing and their data is don't-care.
// Latency: 5, fixed, fully pipelined, never stalls: i_req.valid in cycle t gives o_rsp.valid
//   in cycle t+5 with that micro-op's result; one micro-op per cycle. Stages: see
//   pip_fma_core.
// o_rsp.ebit and o_rsp.vxsat are 0. Reset clears the valid flags only.
module pip_fma
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
(
    // Clock and reset; scan shift opens the cores' stage clock gates (low when not connected)
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_scan_en = 1'b0,
    // Micro-op from the sequencer or the scalar port
    input  pip_fu_req_t i_req,
    // Result, five cycles later
    output pip_fu_rsp_t o_rsp
);

  // The element split below is written for 64-bit lane words with eight element slots.
  if (LANE_W != 64 || EL_SLOTS != 8) begin : gen_width_check
    $error("pip_fma: the FMA needs LANE_W = 64 and EL_SLOTS = 8");
  end

  localparam int unsigned LATENCY = 5;
  localparam logic [1:0] SEW_32 = 2'd2;
  localparam logic [1:0] SEW_64 = 2'd3;
  localparam logic [1:0] EXT_HALF = 2'd1;  // a_ext: elements of half the micro-op width

  // ---------------------------------------------------------------------------------------
  // Operation decode: operand roles of b * y + z (the FMA specification, section
  // "Operations")
  // ---------------------------------------------------------------------------------------
  pip_fp_op_e op;
  logic       c_y_one;  // y = 1.0 (additions)
  logic       c_y_c;  // y = c (MADD forms); else y = a
  logic       c_z_c;  // z = c (MACC forms)
  logic       c_z_none;  // no addend (products); else z = a
  logic       c_neg_p;  // negated product
  logic       c_neg_z;  // negated addend

  assign op = pip_fp_op_e'(i_req.op);

  always_comb begin
    c_y_one  = 1'b0;
    c_y_c    = 1'b0;
    c_z_c    = 1'b0;
    c_z_none = 1'b0;
    c_neg_p  = 1'b0;
    c_neg_z  = 1'b0;
    case (op)
      FP_ADD, FP_WADD: c_y_one = 1'b1;  // b * 1 + a
      FP_SUB, FP_WSUB: begin  // -(b * 1) + a
        c_y_one = 1'b1;
        c_neg_p = 1'b1;
      end
      FP_RSUB: begin  // b * 1 - a
        c_y_one = 1'b1;
        c_neg_z = 1'b1;
      end
      FP_MUL, FP_WMUL: c_z_none = 1'b1;  // b * a
      FP_MADD: c_y_c = 1'b1;  // b * c + a
      FP_NMADD: begin
        c_y_c   = 1'b1;
        c_neg_p = 1'b1;
        c_neg_z = 1'b1;
      end
      FP_MSUB: begin
        c_y_c   = 1'b1;
        c_neg_z = 1'b1;
      end
      FP_NMSUB: begin
        c_y_c   = 1'b1;
        c_neg_p = 1'b1;
      end
      FP_MACC, FP_WMACC: c_z_c = 1'b1;  // b * a + c
      FP_NMACC, FP_WNMACC: begin
        c_z_c   = 1'b1;
        c_neg_p = 1'b1;
        c_neg_z = 1'b1;
      end
      FP_MSAC, FP_WMSAC: begin
        c_z_c   = 1'b1;
        c_neg_z = 1'b1;
      end
      FP_NMSAC, FP_WNMSAC: begin
        c_z_c   = 1'b1;
        c_neg_p = 1'b1;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Element 0 (binary64, or binary32 at sew = 2) and element 1 (binary32 at sew = 2)
  // ---------------------------------------------------------------------------------------
  logic        sew32;
  logic        e0_valid;
  logic        e1_valid;
  logic        e0_out_valid;
  logic        e1_out_valid;
  logic [63:0] e0_res;
  logic [31:0] e1_res;
  logic [ 4:0] e0_flags;
  logic [ 4:0] e1_flags;

  assign sew32    = (i_req.sew == SEW_32);
  assign e0_valid = i_req.valid && i_req.eact[0];
  assign e1_valid = i_req.valid && sew32 && i_req.eact[1];

  pip_fma_core #(
      .P     (53),
      .EXP_W (11),
      .NARROW(1'b1)
  ) u_core64 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_scan_en(i_scan_en),
      .i_valid  (e0_valid),
      .i_narrow (sew32),
      .i_rm     (i_req.frm),
      .i_y_one  (c_y_one),
      .i_y_c    (c_y_c),
      .i_z_c    (c_z_c),
      .i_z_none (c_z_none),
      .i_neg_p  (c_neg_p),
      .i_neg_z  (c_neg_z),
      .i_a      (i_req.a),
      .i_b      (i_req.b),
      .i_c      (i_req.c),
      .i_a_f32  (sew32 || (i_req.a_ext == EXT_HALF)),
      .i_b_f32  (sew32 || i_req.b_ext),
      .i_c_f32  (sew32),
      .o_valid  (e0_out_valid),
      .o_res    (e0_res),
      .o_flags  (e0_flags)
  );

  pip_fma_core #(
      .P     (24),
      .EXP_W (8),
      .NARROW(1'b0)
  ) u_core32 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_scan_en(i_scan_en),
      .i_valid  (e1_valid),
      .i_narrow (1'b0),
      .i_rm     (i_req.frm),
      .i_y_one  (c_y_one),
      .i_y_c    (c_y_c),
      .i_z_c    (c_z_c),
      .i_z_none (c_z_none),
      .i_neg_p  (c_neg_p),
      .i_neg_z  (c_neg_z),
      .i_a      (i_req.a[63:32]),
      .i_b      (i_req.b[63:32]),
      .i_c      (i_req.c[63:32]),
      .i_a_f32  (1'b0),
      .i_b_f32  (1'b0),
      .i_c_f32  (1'b0),
      .o_valid  (e1_out_valid),
      .o_res    (e1_res),
      .o_flags  (e1_flags)
  );

  // ---------------------------------------------------------------------------------------
  // Response: valid and element width travel beside the cores (a micro-op without active
  // elements still answers).
  // ---------------------------------------------------------------------------------------
  logic [LATENCY-1:0] valid_r;
  logic [LATENCY-1:0] sew32_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_req.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req.valid) begin
      sew32_r[0] <= sew32;
    end
  end

  for (genvar s = 1; s < LATENCY; s++) begin : gen_sew_pipe
    always_ff @(posedge i_clk) begin
      if (valid_r[s-1]) begin
        sew32_r[s] <= sew32_r[s-1];
      end
    end
  end

  always_comb begin
    o_rsp        = '0;
    o_rsp.valid  = valid_r[LATENCY-1];
    o_rsp.data   = sew32_r[LATENCY-1] ? {e1_res, e0_res[31:0]} : e0_res;
    o_rsp.fflags = (e0_out_valid ? e0_flags : '0) | (e1_out_valid ? e1_flags : '0);
  end

  // Request fields of other functional units.
  logic unused_req;
  assign unused_req = ^{i_req.ebit, i_req.eact[EL_SLOTS-1:2], i_req.ebase, i_req.vxrm,
                        i_req.a_ext[1]};

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(i_req.valid))
  else $error("pip_fma: request valid unknown");
  a_op_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_req.valid |-> (i_req.op <= 7'(FP_WNMSAC)))
  else $error("pip_fma: operation code is not an FMA operation");
  a_sew_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_req.valid |-> (i_req.sew == SEW_32) || (i_req.sew == SEW_64))
  else $error("pip_fma: element width is not 32 or 64 bits");
  a_frm_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_req.valid && (i_req.eact != '0) |-> (i_req.frm <= 3'd4))
  else $error("pip_fma: rounding mode is not RNE, RTZ, RDN, RUP or RMM");
  a_eact_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_req.valid |-> ((i_req.eact & ~f_slots(
      i_req.sew
  )) == '0))
  else $error("pip_fma: active element in a slot past the last element");
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_req.valid |-> ##5 o_rsp.valid)
  else $error("pip_fma: no response five cycles after a request");
  a_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) o_rsp.valid |-> $past(
      i_req.valid, 5
  ))
  else $error("pip_fma: response without a request five cycles earlier");
`endif

endmodule
