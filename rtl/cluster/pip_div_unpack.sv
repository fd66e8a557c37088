// pip_div_unpack: operand unpack and normalization of the divide / square-root unit, two
// register stages.
// Stage 1 (admitted element): integer operands sign-extended and made magnitudes, quotient
//   and remainder signs, divide by zero; FP operands split into sign, exponent and
//   significand (left-aligned in 64 bits), classified, and the special results (NaN,
//   infinity, zero) with their NV and DZ flags chosen.
// Stage 2: leading-zero counts of both operands; integer: the number of radix-4 quotient
//   digits, ceil((lz(|divisor|) - lz(|dividend|) + 1) / 2), 0 when the dividend is smaller,
//   zero, or the divisor is zero; FP: significands shifted until bit 63 is set (subnormals)
//   and exponents adjusted.
// Handshakes: i_elem_valid loads stage 1 (the sequencer admits only while o_busy is low);
//   stage 1 moves to stage 2 when stage 2 is free; stage 2 is held until i_opd_ready.
// Latency: an element admitted at the end of cycle t is on o_opd in cycle t+2.
// Reset clears the two valid flags; the stage records load on clock gates (pip_icg, opened by
//   i_scan_en) enabled by their load condition, and have no reset.
module pip_div_unpack
  import pip_pkg::*;
  import pip_div_pkg::*;
(
    // Clock and reset
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_scan_en,
    // Admitted element
    input  logic          i_elem_valid,
    input  pip_div_elem_t i_elem,
    output logic          o_busy,        // an element is in stage 1 or stage 2
    // Prepared operands to the recurrence
    output logic          o_opd_valid,
    output pip_div_opd_t  o_opd,
    input  logic          i_opd_ready
);

  localparam int unsigned DIG_INT_MAX = DV_W / 2;  // radix-4 digits of a 64-bit quotient

  // FP operand fields and class
  typedef struct packed {
    logic             sign;
    logic [DV_W-1:0]  sig;      // {hidden bit, fraction}, left-aligned
    logic [EXP_W-1:0] exp;      // exponent of sig bit 63: max(field, 1) - bias
    logic             is_zero;
    logic             is_inf;
    logic             is_nan;
    logic             is_snan;
  } pip_div_fp_t;

  // One FP operand at sew 2 (FP32 in bits 31:0) or sew 3 (FP64).
  function automatic pip_div_fp_t f_fp_unpack(input logic [DV_W-1:0] v, input logic is_d);
    pip_div_fp_t        r;
    logic        [10:0] ef;
    logic        [51:0] fr;
    logic               e_max;
    if (is_d) begin
      r.sign = v[63];
      ef     = v[62:52];
      fr     = v[51:0];
      e_max  = &v[62:52];
    end else begin
      r.sign = v[31];
      ef     = {3'b0, v[30:23]};
      fr     = {v[22:0], 29'b0};
      e_max  = &v[30:23];
    end
    r.sig = {ef != '0, fr, 11'b0};
    r.exp = ((ef == '0) ? EXP_W'(1) : EXP_W'(ef)) - f_bias(is_d);
    r.is_zero = (ef == '0) && (fr == '0);
    r.is_inf = e_max && (fr == '0);
    r.is_nan = e_max && (fr != '0);
    r.is_snan = e_max && (fr != '0) && !fr[51];
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stage 1
  // ---------------------------------------------------------------------------------------
  logic                    s1_valid_r;
  logic                    s1_valid_nxt;
  pip_div_pre_t            s1_r;
  pip_div_pre_t            s1_nxt;
  logic                    s1_move;  // stage 1 moves to stage 2

  logic                    fp64;
  logic                    x_neg;
  logic                    y_neg;
  logic         [DV_W-1:0] x_ext;
  logic         [DV_W-1:0] y_ext;
  logic         [DV_W-1:0] ext_mask;  // bits above the element
  pip_div_fp_t             fx;
  pip_div_fp_t             fy;

  assign fp64 = i_elem.ctx.sew == 2'd3;

  // Integer operands: sign bit of the element, sign extension to 64 bits.
  always_comb begin
    case (i_elem.ctx.sew)
      2'd0: begin
        ext_mask = {{56{1'b1}}, 8'b0};
        x_neg    = i_elem.x[7];
        y_neg    = i_elem.y[7];
      end
      2'd1: begin
        ext_mask = {{48{1'b1}}, 16'b0};
        x_neg    = i_elem.x[15];
        y_neg    = i_elem.y[15];
      end
      2'd2: begin
        ext_mask = {{32{1'b1}}, 32'b0};
        x_neg    = i_elem.x[31];
        y_neg    = i_elem.y[31];
      end
      default: begin
        ext_mask = '0;
        x_neg    = i_elem.x[63];
        y_neg    = i_elem.y[63];
      end
    endcase
    x_neg = x_neg && i_elem.ctx.sgn;
    y_neg = y_neg && i_elem.ctx.sgn;
    x_ext = x_neg ? (i_elem.x | ext_mask) : i_elem.x;
    y_ext = y_neg ? (i_elem.y | ext_mask) : i_elem.y;
  end

  assign fx = f_fp_unpack(i_elem.x, fp64);
  assign fy = f_fp_unpack(i_elem.y, fp64);

  // Stage 1 record. Special FP results: RISC-V "F" and IEEE 754-2008, sections 6.1, 6.2 and
  // 7.2 to 7.3 (invalid operations, division by zero).
  always_comb begin
    s1_nxt        = '0;
    s1_nxt.ctx    = i_elem.ctx;
    s1_nxt.neg_q  = x_neg ^ y_neg;
    s1_nxt.neg_r  = x_neg;
    s1_nxt.y_zero = i_elem.y == '0;
    s1_nxt.ex     = fx.exp;
    s1_nxt.ey     = fy.exp;
    if (i_elem.ctx.kind == DK_INT) begin
      s1_nxt.x = x_neg ? (~x_ext + DV_W'(1)) : x_ext;
      s1_nxt.y = y_neg ? (~y_ext + DV_W'(1)) : y_ext;
    end else begin
      s1_nxt.x = fx.sig;
      s1_nxt.y = fy.sig;
    end
    if (i_elem.ctx.kind == DK_FSQRT) begin
      s1_nxt.sign = fx.sign;
      if (fx.is_nan) begin
        s1_nxt.sp    = SP_QNAN;
        s1_nxt.sp_nv = fx.is_snan;
      end else if (fx.is_zero) begin
        s1_nxt.sp = SP_ZERO;  // sqrt(+-0) = +-0
      end else if (fx.sign) begin
        s1_nxt.sp    = SP_QNAN;
        s1_nxt.sp_nv = 1'b1;
      end else if (fx.is_inf) begin
        s1_nxt.sp = SP_INF;
      end
    end else if (i_elem.ctx.kind == DK_FDIV) begin
      s1_nxt.sign = fx.sign ^ fy.sign;
      if (fx.is_nan || fy.is_nan) begin
        s1_nxt.sp    = SP_QNAN;
        s1_nxt.sp_nv = fx.is_snan || fy.is_snan;
      end else if (fx.is_inf && fy.is_inf) begin
        s1_nxt.sp    = SP_QNAN;
        s1_nxt.sp_nv = 1'b1;
      end else if (fx.is_inf) begin
        s1_nxt.sp = SP_INF;
      end else if (fy.is_inf) begin
        s1_nxt.sp = SP_ZERO;
      end else if (fy.is_zero) begin
        if (fx.is_zero) begin
          s1_nxt.sp    = SP_QNAN;
          s1_nxt.sp_nv = 1'b1;
        end else begin
          s1_nxt.sp    = SP_INF;
          s1_nxt.sp_dz = 1'b1;
        end
      end else if (fx.is_zero) begin
        s1_nxt.sp = SP_ZERO;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2
  // ---------------------------------------------------------------------------------------
  logic                      s2_valid_r;
  logic                      s2_valid_nxt;
  pip_div_opd_t              s2_r;
  pip_div_opd_t              s2_nxt;
  logic                      s2_free;
  logic         [ SHA_W-1:0] lz_x;
  logic         [ SHA_W-1:0] lz_y;
  logic                      x_zero;
  logic                      y_zero;
  logic signed  [       7:0] qbits;  // integer quotient bits: lz(|y|) - lz(|x|) + 1
  logic         [DCNT_W-1:0] digits;

  pip_lzc #(
      .WIDTH   (DV_W),
      .TRAILING(1'b0)
  ) u_lzc_x (
      .i_data (s1_r.x),
      .o_count(lz_x),
      .o_zero (x_zero)
  );

  pip_lzc #(
      .WIDTH   (DV_W),
      .TRAILING(1'b0)
  ) u_lzc_y (
      .i_data (s1_r.y),
      .o_count(lz_y),
      .o_zero (y_zero)
  );

  // |x| < 2^(64 - lz_x) and |y| >= 2^(63 - lz_y): the quotient has at most qbits bits.
  always_comb begin
    qbits  = 8'(lz_y) - 8'(lz_x) + 8'sd1;
    digits = '0;
    if (!x_zero && !y_zero && qbits > 8'sd0) begin
      digits = DCNT_W'((qbits + 8'sd1) >>> 1);
    end
  end

  always_comb begin
    s2_nxt        = '0;
    s2_nxt.ctx    = s1_r.ctx;
    s2_nxt.neg_q  = s1_r.neg_q;
    s2_nxt.neg_r  = s1_r.neg_r;
    s2_nxt.y_zero = s1_r.y_zero;
    s2_nxt.sign   = s1_r.sign;
    s2_nxt.sp     = s1_r.sp;
    s2_nxt.sp_nv  = s1_r.sp_nv;
    s2_nxt.sp_dz  = s1_r.sp_dz;
    s2_nxt.digits = digits;
    s2_nxt.align  = SHA_W'(DIG_INT_MAX) - SHA_W'(digits);
    s2_nxt.ex     = s1_r.ex - EXP_W'(lz_x);
    s2_nxt.ey     = s1_r.ey - EXP_W'(lz_y);
    if (s1_r.ctx.kind == DK_INT) begin
      s2_nxt.x = s1_r.x;
      s2_nxt.y = s1_r.y;
    end else begin
      s2_nxt.x = s1_r.x << lz_x;
      s2_nxt.y = s1_r.y << lz_y;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Flow control and registers
  // ---------------------------------------------------------------------------------------
  assign s2_free = !s2_valid_r || i_opd_ready;
  assign s1_move = s1_valid_r && s2_free;

  always_comb begin
    s1_valid_nxt = s1_valid_r;
    if (i_elem_valid) begin
      s1_valid_nxt = 1'b1;
    end else if (s1_move) begin
      s1_valid_nxt = 1'b0;
    end
  end

  always_comb begin
    s2_valid_nxt = s2_valid_r;
    if (s1_move) begin
      s2_valid_nxt = 1'b1;
    end else if (i_opd_ready) begin
      s2_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s1_valid_nxt;
      s2_valid_r <= s2_valid_nxt;
    end
  end

  logic s1_clk;

  pip_icg u_icg_s1 (
      .i_clk    (i_clk),
      .i_en     (i_elem_valid),
      .i_test_en(i_scan_en),
      .o_clk    (s1_clk)
  );

  always_ff @(posedge s1_clk) begin
    s1_r <= s1_nxt;
  end

  logic s2_clk;

  pip_icg u_icg_s2 (
      .i_clk    (i_clk),
      .i_en     (s1_move),
      .i_test_en(i_scan_en),
      .o_clk    (s2_clk)
  );

  always_ff @(posedge s2_clk) begin
    s2_r <= s2_nxt;
  end

  assign o_busy      = s1_valid_r || s2_valid_r;
  assign o_opd_valid = s2_valid_r;
  assign o_opd       = s2_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_admit_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_elem_valid |-> !o_busy)
  else $error("pip_div_unpack: element admitted while a stage holds one");
  a_opd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (o_opd_valid && !i_opd_ready) |=> (o_opd_valid && $stable(
      o_opd
  )))
  else $error("pip_div_unpack: prepared operands dropped or changed while held");
  a_digits_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (s1_valid_r && s1_r.ctx.kind == DK_INT) |-> digits <= DCNT_W'(DIG_INT_MAX))
  else $error("pip_div_unpack: integer digit count above 32");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {i_elem_valid, i_opd_ready}
  ))
  else $error("pip_div_unpack: control input unknown");
`endif

endmodule
