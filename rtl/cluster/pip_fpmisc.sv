// pip_fpmisc: FP miscellaneous unit of one lane of the shared cluster (the FP miscellaneous
// unit specification; operations FP_MIN .. FP_NCVT_ROD_F_F of pip_fp_op_e, the shared
// cluster specification).
// Function: on a 64-bit lane word at SEW 32 (two elements) or 64 (one): minimumNumber /
//   maximumNumber, sign injection, compares (one bit per element in o_rsp.ebit), classify,
//   merge, scalar move, vfrec7, vfrsqrt7 and every single-width, widening and narrowing
//   conversion. fflags are the OR over active elements (eact); narrowing results are packed
//   in o_rsp.data[31:0].
// Latency: 3, fixed, fully pipelined, no stall: i_req.valid in cycle t gives o_rsp.valid in
//   cycle t+3. Stage 1: operation decode, compare / min-max / sign injection / classify /
//   merge results, conversion unpack. Stage 2: conversion shift and normalization. Stage 3:
//   rounding, saturation, estimate tables, packing, flags, into the output register.
// Reset clears the three valid flags only. The result word, the non-conversion results and the
//   conversion slices' stage registers load on clock gates (pip_icg) enabled by their stage's
//   load condition; i_scan_en opens them.
module pip_fpmisc
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
  import pip_fpmisc_pkg::*;
(
    // Clock and reset; scan shift opens the stage clock gates (low when not connected)
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_scan_en = 1'b0,
    // Micro-op (ARITH2 lane request or lane 0 scalar request)
    input  pip_fu_req_t i_req,
    // Result, three cycles later
    output pip_fu_rsp_t o_rsp
);

  // The datapath below is written for 64-bit lane words with eight element slots.
  if (LANE_W != 64 || EL_SLOTS != 8) begin : gen_width_check
    $error("pip_fpmisc: the datapath needs LANE_W = 64 and EL_SLOTS = 8");
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: operation class
  // ---------------------------------------------------------------------------------------
  pip_fp_op_e op;
  logic       sew64;
  logic       is_cvt;  // estimate or conversion: the conversion slices produce the result
  logic       is_wcvt;  // widening conversion: sources at half width in a[31:0]
  logic       en_cvt0;
  logic       en_cvt1;

  assign op      = pip_fp_op_e'(i_req.op);
  assign sew64   = (i_req.sew == 2'd3);
  assign is_cvt  = (op >= FP_RSQRT7) && (op <= FP_NCVT_ROD_F_F);
  assign is_wcvt = (op >= FP_WCVT_XU_F) && (op <= FP_WCVT_F_F);
  assign en_cvt0 = i_req.valid && is_cvt;
  assign en_cvt1 = i_req.valid && is_cvt && !sew64;

  // ---------------------------------------------------------------------------------------
  // Stage 1: compare, min/max, sign injection, classify, merge, move
  // ---------------------------------------------------------------------------------------
  logic [63:0] cmp_data;
  logic [ 7:0] cmp_bits;
  logic [ 1:0] cmp_nv;
  logic        nv_act;

  pip_fpmisc_cmp u_cmp (
      .i_op  (op),
      .i_sew (i_req.sew),
      .i_a   (i_req.a),
      .i_b   (i_req.b),
      .i_ebit(i_req.ebit),
      .o_data(cmp_data),
      .o_cmp (cmp_bits),
      .o_nv  (cmp_nv)
  );

  assign nv_act = ((cmp_nv & i_req.eact[1:0] & f_slots(i_req.sew) [1:0]) != '0);

  // ---------------------------------------------------------------------------------------
  // Stage 1: element sources of the two conversion slices
  // ---------------------------------------------------------------------------------------
  // Element 0 handles every format; element 1 exists at SEW 32 only. Widening sources are
  // the half-width elements of a[31:0] (16-bit at SEW 32, 32-bit at SEW 64).
  logic [63:0] x0;
  logic [63:0] x1;

  always_comb begin
    if (is_wcvt) begin
      x0 = sew64 ? {32'd0, i_req.a[31:0]} : {48'd0, i_req.a[15:0]};
      x1 = {48'd0, i_req.a[31:16]};
    end else begin
      x0 = sew64 ? i_req.a : {32'd0, i_req.a[31:0]};
      x1 = {32'd0, i_req.a[63:32]};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1 registers
  // ---------------------------------------------------------------------------------------
  logic              s1_valid_r;
  pip_fp_op_e        s1_op_r;
  logic              s1_sew64_r;
  logic              s1_cvt_r;
  logic       [ 1:0] s1_eact_r;
  logic       [63:0] s1_data_r;
  logic       [ 1:0] s1_cmp_r;
  logic              s1_nv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_req.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req.valid) begin
      s1_op_r    <= op;
      s1_sew64_r <= sew64;
      s1_cvt_r   <= is_cvt;
      s1_eact_r  <= i_req.eact[1:0] & f_slots(i_req.sew)[1:0];
    end
  end

  // The non-conversion result is only loaded for non-conversion operations, on a clock gate
  // (one gate instead of a multiplexer per register bit).
  logic s1_misc_clk;

  pip_icg u_icg_s1_misc (
      .i_clk    (i_clk),
      .i_en     (i_req.valid && !is_cvt),
      .i_test_en(i_scan_en),
      .o_clk    (s1_misc_clk)
  );

  always_ff @(posedge s1_misc_clk) begin
    s1_data_r <= cmp_data;
    s1_cmp_r  <= cmp_bits[1:0];
    s1_nv_r   <= nv_act;
  end

  // ---------------------------------------------------------------------------------------
  // Conversion slices (stages 1 to 3)
  // ---------------------------------------------------------------------------------------
  logic        en1_cvt0;
  logic        en1_cvt1;
  logic [63:0] r0;
  logic [63:0] r1;
  logic [ 4:0] fl0;
  logic [ 4:0] fl1;

  assign en1_cvt0 = s1_valid_r && s1_cvt_r;
  assign en1_cvt1 = s1_valid_r && s1_cvt_r && !s1_sew64_r;

  pip_fpmisc_cvt #(
      .ELEM64(1'b1)
  ) u_cvt0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en0    (en_cvt0),
      .i_en1    (en1_cvt0),
      .i_scan_en(i_scan_en),
      .i_op     (op),
      .i_sew    (i_req.sew),
      .i_frm    (i_req.frm),
      .i_x      (x0),
      .o_res    (r0),
      .o_flags  (fl0)
  );

  pip_fpmisc_cvt #(
      .ELEM64(1'b0)
  ) u_cvt1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en0    (en_cvt1),
      .i_en1    (en1_cvt1),
      .i_scan_en(i_scan_en),
      .i_op     (op),
      .i_sew    (2'd2),
      .i_frm    (i_req.frm),
      .i_x      (x1),
      .o_res    (r1),
      .o_flags  (fl1)
  );

  // ---------------------------------------------------------------------------------------
  // Stage 2 registers (the non-conversion result passes through)
  // ---------------------------------------------------------------------------------------
  logic              s2_valid_r;
  pip_fp_op_e        s2_op_r;
  logic              s2_sew64_r;
  logic              s2_cvt_r;
  logic       [ 1:0] s2_eact_r;
  logic       [63:0] s2_data_r;
  logic       [ 1:0] s2_cmp_r;
  logic              s2_nv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_op_r    <= s1_op_r;
      s2_sew64_r <= s1_sew64_r;
      s2_cvt_r   <= s1_cvt_r;
      s2_eact_r  <= s1_eact_r;
    end
  end

  logic s2_misc_clk;

  pip_icg u_icg_s2_misc (
      .i_clk    (i_clk),
      .i_en     (s1_valid_r && !s1_cvt_r),
      .i_test_en(i_scan_en),
      .o_clk    (s2_misc_clk)
  );

  always_ff @(posedge s2_misc_clk) begin
    s2_data_r <= s1_data_r;
    s2_cmp_r  <= s1_cmp_r;
    s2_nv_r   <= s1_nv_r;
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: result select and output register
  // ---------------------------------------------------------------------------------------
  logic               is_ncvt;  // narrowing: packed in data[31:0]
  logic               is_mcmp;  // compare: result bits in ebit
  logic        [63:0] data3;
  logic        [ 7:0] ebit3;
  logic        [ 4:0] flags3;
  logic               rsp_valid_r;
  pip_fu_rsp_t        rsp_r;

  assign is_ncvt = (s2_op_r >= FP_NCVT_XU_F) && (s2_op_r <= FP_NCVT_ROD_F_F);
  assign is_mcmp = (s2_op_r >= FP_MEQ) && (s2_op_r <= FP_MGE);

  always_comb begin
    if (!s2_cvt_r) begin
      data3 = s2_data_r;
    end else if (is_ncvt) begin
      data3 = s2_sew64_r ? {32'd0, r0[31:0]} : {32'd0, r1[15:0], r0[15:0]};
    end else begin
      data3 = s2_sew64_r ? r0 : {r1[31:0], r0[31:0]};
    end
  end

  assign ebit3 = (!s2_cvt_r && is_mcmp) ? {6'd0, s2_cmp_r & {!s2_sew64_r, 1'b1}} : '0;

  always_comb begin
    if (s2_cvt_r) begin
      flags3 = (fl0 & {5{s2_eact_r[0]}}) | (fl1 & {5{s2_eact_r[1] && !s2_sew64_r}});
    end else begin
      flags3 = '0;
      flags3[FL_NV] = s2_nv_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= s2_valid_r;
    end
  end

  logic rsp_clk;

  pip_icg u_icg_rsp (
      .i_clk    (i_clk),
      .i_en     (s2_valid_r),
      .i_test_en(i_scan_en),
      .o_clk    (rsp_clk)
  );

  always_ff @(posedge rsp_clk) begin
    rsp_r.valid  <= 1'b1;
    rsp_r.data   <= data3;
    rsp_r.ebit   <= ebit3;
    rsp_r.vxsat  <= '0;
    rsp_r.fflags <= flags3;
  end

  always_comb begin
    o_rsp       = rsp_r;
    o_rsp.valid = rsp_valid_r;
  end

  // Request fields of other units: c (accumulator), vxrm, ebase; slots above element 1 of
  // eact (FP elements are 32 or 64 bits); b_ext (no operation reads a narrow b); a_ext
  // follows from the operation (checked below); the upper half of element 1's result (an
  // FP32 or narrower value).
  logic unused_req;
  assign unused_req = ^{i_req.c, i_req.vxrm, i_req.ebase, i_req.eact[7:2], i_req.a_ext,
                        i_req.b_ext, cmp_bits[7:2], r1[63:32], rsp_r.valid};

`ifndef SYNTHESIS
  // Operation and element width combinations the unit implements: FP32 and FP64 elements;
  // widening to FP64 / 64-bit integers from FP32 / 32-bit integers, and from 16-bit
  // integers to FP32; narrowing to FP32 from FP64 / 64-bit integers, and to 16-bit integers
  // from FP32.
  function automatic logic f_supported(input pip_fp_op_e o, input logic [1:0] s);
    if (o < FP_MIN || o > FP_NCVT_ROD_F_F) return 1'b0;
    if (s < 2'd2) return 1'b0;
    case (o)
      FP_WCVT_XU_F, FP_WCVT_X_F, FP_WCVT_RTZ_XU_F, FP_WCVT_RTZ_X_F, FP_WCVT_F_F,
      FP_NCVT_F_XU, FP_NCVT_F_X, FP_NCVT_F_F, FP_NCVT_ROD_F_F:
      return (s == 2'd3);
      default: return 1'b1;
    endcase
  endfunction

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(i_req.valid))
  else $error("pip_fpmisc: request valid unknown");
  a_op_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_req.valid |-> f_supported(
      op, i_req.sew
  ))
  else $error("pip_fpmisc: operation or element width not implemented");
  a_a_ext :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_req.valid |-> (i_req.a_ext == {1'b0, is_wcvt}))
  else $error("pip_fpmisc: operand extension does not match the operation");
  a_ebit_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    o_rsp.valid |-> (o_rsp.ebit[7:2] == '0))
  else $error("pip_fpmisc: compare bit set in a slot past the last element");
  a_no_vxsat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    o_rsp.valid |-> (o_rsp.vxsat == '0))
  else $error("pip_fpmisc: vxsat set by an FP operation");
`endif

endmodule
