// pip_fpmisc_cvt: one conversion element of the FP miscellaneous unit: FP to integer,
// integer to FP, FP32 <-> FP64, vfrec7 and vfrsqrt7 (the FP miscellaneous unit
// specification, sections "Conversions" and "Estimates").
// Function: i_x holds the element's source in its low bits (16, 32 or 64 bits as the
//   operation and i_sew give); o_res the result in its low bits (16, 32 or 64), o_flags its
//   fflags {NV, DZ, OF, UF, NX}. ELEM64 = 0 builds the FP32-only slice of element 1: its
//   controls are forced to 32-bit formats so that synthesis drops the 64-bit paths.
// Latency: stage 1 (i_en0 cycle): decode, unpack, integer magnitude, shift amounts, into the
//   stage 1 register. Stage 2 (i_en1 cycle, the next one): leading-zero count and normalizing
//   left shift, or right shift with guard and sticky, into the stage 2 register. Stage 3
//   (combinational, pip_fpmisc_rnd): o_res and o_flags, registered by the parent. No stall;
//   the registers load on clock gates (pip_icg) enabled by i_en0 / i_en1 (i_scan_en opens
//   them) and have no reset (the parent holds the valid flags).
module pip_fpmisc_cvt
  import pip_pkg::*;
  import pip_fpmisc_pkg::*;
#(
    parameter bit ELEM64 = 1'b1  // 1: FP64 and 64-bit integer formats are built
) (
    // Clock and reset (reset only qualifies the assertions: the slice has no control state)
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Stage enables: request of this element in stage 1, its successor in stage 2; scan shift
    // opens the stage clock gates
    input  logic              i_en0,
    input  logic              i_en1,
    input  logic              i_scan_en,
    // Element request (stage 1)
    input  pip_fp_op_e        i_op,
    input  logic       [ 1:0] i_sew,
    input  logic       [ 2:0] i_frm,
    input  logic       [63:0] i_x,
    // Result (stage 3, combinational from the stage 2 register)
    output logic       [63:0] o_res,
    output logic       [ 4:0] o_flags
);

  // ---------------------------------------------------------------------------------------
  // Stage 1: decode
  // ---------------------------------------------------------------------------------------
  logic          sew64;
  pip_fpm_kind_e kind;
  logic          src_int;  // integer source
  pip_fpm_iw_e   src_iw;  // its width
  logic          src_sgn;  // its signedness
  logic          src64;  // FP64 source (else FP32)
  logic          dst64;  // FP64 result (else FP32)
  pip_fpm_iw_e   iw;  // integer result width
  logic          isgn;  // signed integer result
  logic          rtz;  // RTZ form: frm ignored
  logic          rod;  // round to odd

  assign sew64 = ELEM64 && (i_sew == 2'd3);

  always_comb begin
    kind    = CV_TOF;
    src_int = 1'b0;
    src_iw  = sew64 ? IW_64 : IW_32;
    src_sgn = 1'b0;
    src64   = sew64;
    dst64   = sew64;
    iw      = sew64 ? IW_64 : IW_32;
    isgn    = 1'b0;
    rtz     = 1'b0;
    rod     = 1'b0;
    case (i_op)
      FP_REC7:   kind = CV_REC7;
      FP_RSQRT7: kind = CV_RSQRT7;
      // Single width: source and result at SEW.
      FP_CVT_XU_F, FP_CVT_X_F, FP_CVT_RTZ_XU_F, FP_CVT_RTZ_X_F: begin
        kind = CV_F2I;
        isgn = (i_op == FP_CVT_X_F) || (i_op == FP_CVT_RTZ_X_F);
        rtz  = (i_op == FP_CVT_RTZ_XU_F) || (i_op == FP_CVT_RTZ_X_F);
      end
      FP_CVT_F_XU, FP_CVT_F_X: begin
        src_int = 1'b1;
        src_sgn = (i_op == FP_CVT_F_X);
      end
      // Widening (SEW = result width): FP32 to 64-bit integer, 16/32-bit integer to FP,
      // FP32 to FP64.
      FP_WCVT_XU_F, FP_WCVT_X_F, FP_WCVT_RTZ_XU_F, FP_WCVT_RTZ_X_F: begin
        kind  = CV_F2I;
        src64 = 1'b0;
        iw    = IW_64;
        isgn  = (i_op == FP_WCVT_X_F) || (i_op == FP_WCVT_RTZ_X_F);
        rtz   = (i_op == FP_WCVT_RTZ_XU_F) || (i_op == FP_WCVT_RTZ_X_F);
      end
      FP_WCVT_F_XU, FP_WCVT_F_X: begin
        src_int = 1'b1;
        src_iw  = sew64 ? IW_32 : IW_16;
        src_sgn = (i_op == FP_WCVT_F_X);
      end
      FP_WCVT_F_F: begin
        src64 = 1'b0;
        dst64 = 1'b1;
      end
      // Narrowing (SEW = source width): FP to 16/32-bit integer, 64-bit integer to FP32,
      // FP64 to FP32.
      FP_NCVT_XU_F, FP_NCVT_X_F, FP_NCVT_RTZ_XU_F, FP_NCVT_RTZ_X_F: begin
        kind = CV_F2I;
        iw   = sew64 ? IW_32 : IW_16;
        isgn = (i_op == FP_NCVT_X_F) || (i_op == FP_NCVT_RTZ_X_F);
        rtz  = (i_op == FP_NCVT_RTZ_XU_F) || (i_op == FP_NCVT_RTZ_X_F);
      end
      FP_NCVT_F_XU, FP_NCVT_F_X: begin
        src_int = 1'b1;
        src_iw  = IW_64;
        src_sgn = (i_op == FP_NCVT_F_X);
        dst64   = 1'b0;
      end
      FP_NCVT_F_F, FP_NCVT_ROD_F_F: begin
        src64 = 1'b1;
        dst64 = 1'b0;
        rod   = (i_op == FP_NCVT_ROD_F_F);
      end
      default:   ;
    endcase
    // Element 1 exists at SEW 32 only: no 64-bit format reaches it.
    if (!ELEM64) begin
      src64 = 1'b0;
      dst64 = 1'b0;
      if (iw == IW_64) iw = IW_32;
      if (src_iw == IW_64) src_iw = IW_32;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: unpack
  // ---------------------------------------------------------------------------------------
  logic [63:0] x;
  logic        f_sign;
  logic [10:0] f_ef;  // biased exponent field
  logic [51:0] f_fr;  // fraction, FP32 fractions at the top
  logic        f_emax;
  logic        f_ezero;
  logic        f_frzero;
  logic [10:0] f_ef_eff;  // exponent of the hidden bit: 1 for subnormals
  logic [63:0] f_mag;
  logic [63:0] i_sext;  // integer source extended to 64 bits
  logic        i_neg;
  logic [63:0] i_mag;

  assign x = ELEM64 ? i_x : {32'd0, i_x[31:0]};

  always_comb begin
    if (src64) begin
      f_sign = x[63];
      f_ef   = x[62:52];
      f_fr   = x[51:0];
      f_emax = &x[62:52];
    end else begin
      f_sign = x[31];
      f_ef   = {3'd0, x[30:23]};
      f_fr   = {x[22:0], 29'd0};
      f_emax = &x[30:23];
    end
  end

  assign f_ezero  = (f_ef == '0);
  assign f_frzero = (f_fr == '0);
  assign f_ef_eff = f_ezero ? 11'd1 : f_ef;
  assign f_mag    = {!f_ezero, f_fr, 11'd0};

  always_comb begin
    case (src_iw)
      IW_16:   i_sext = {{48{src_sgn && x[15]}}, x[15:0]};
      IW_32:   i_sext = {{32{src_sgn && x[31]}}, x[31:0]};
      default: i_sext = x;
    endcase
  end

  // Two's complement magnitude: one 64-bit increment.
  assign i_neg = src_sgn && i_sext[63];
  assign i_mag = (i_sext ^ {64{i_neg}}) + 64'(i_neg);

  // ---------------------------------------------------------------------------------------
  // Stage 1: exponent, path and shift amounts
  // ---------------------------------------------------------------------------------------
  // Exponents are formed as one constant minus the exponent field.
  pip_fpm_exp_t ef_s;  // f_ef_eff as a signed exponent
  pip_fpm_exp_t exp_f;  // unbiased exponent of the hidden bit: field - bias
  pip_fpm_exp_t rsh_f2i;  // 63 - exp_f
  pip_fpm_exp_t rsh_nar;  // -126 - exp_f (FP64 to FP32 denormalization)
  pip_fpm_exp_t est_rec;  // vfrec7: 2*bias - 1 - field, before the normalization count
  pip_fpm_exp_t est_rsq;  // vfrsqrt7: 3*bias - 1 - field, before the normalization count
  pip_fpm_exp_t rsh_sel;
  logic         narrow_f;  // FP64 to FP32
  pip_fpm_ctl_t ctl;
  pip_fpm_s1_t  s1_nxt;

  assign ef_s    = pip_fpm_exp_t'(f_ef_eff);
  assign exp_f   = ef_s - (src64 ? pip_fpm_exp_t'(1023) : pip_fpm_exp_t'(127));
  assign rsh_f2i = (src64 ? pip_fpm_exp_t'(63 + 1023) : pip_fpm_exp_t'(63 + 127)) - ef_s;
  assign rsh_nar = pip_fpm_exp_t'(1023 - 126) - ef_s;
  assign est_rec = (src64 ? pip_fpm_exp_t'(2 * 1023 - 1) : pip_fpm_exp_t'(2 * 127 - 1)) - ef_s;
  assign est_rsq = (src64 ? pip_fpm_exp_t'(3 * 1023 - 1) : pip_fpm_exp_t'(3 * 127 - 1)) - ef_s;
  assign narrow_f = (kind == CV_TOF) && !src_int && src64 && !dst64;
  assign rsh_sel = (kind == CV_F2I) ? rsh_f2i : rsh_nar;

  always_comb begin
    ctl       = '0;
    ctl.kind  = kind;
    ctl.dst64 = dst64;
    ctl.iw    = iw;
    ctl.isgn  = isgn;
    ctl.rm    = (rtz || rod) ? FRM_RTZ : i_frm;
    ctl.rod   = rod;
    ctl.right = (kind == CV_F2I) || narrow_f;
    ctl.sign  = src_int ? i_neg : f_sign;
    if (!src_int) begin
      ctl.is_nan  = f_emax && !f_frzero;
      ctl.is_snan = f_emax && !f_frzero && !f_fr[51];
      ctl.is_inf  = f_emax && f_frzero;
      ctl.is_zero = f_ezero && f_frzero;
      ctl.is_sub  = f_ezero && !f_frzero;
    end
    ctl.int_ovf = (kind == CV_F2I) && (rsh_f2i < 0);
    ctl.ovf = narrow_f && (exp_f > 127);
    ctl.emax = narrow_f && (exp_f == 127);
    ctl.tiny = narrow_f && (rsh_nar > 0);
    ctl.tiny1 = narrow_f && (rsh_nar == 1);
  end

  always_comb begin
    s1_nxt     = '0;
    s1_nxt.ctl = ctl;
    // The FP32-only slice places its (at most 32-bit) integer magnitudes in the upper half,
    // like its FP32 significands, so that mag[31:0] is constant zero there.
    if (!src_int) begin
      s1_nxt.mag = f_mag;
    end else if (ELEM64) begin
      s1_nxt.mag = i_mag;
    end else begin
      s1_nxt.mag = {i_mag[31:0], 32'd0};
    end
    if (src_int) begin
      s1_nxt.exp = ELEM64 ? pip_fpm_exp_t'(63) : pip_fpm_exp_t'(31);
    end else if (ctl.tiny) begin
      s1_nxt.exp = pip_fpm_exp_t'(-126);
    end else begin
      s1_nxt.exp = exp_f;
    end
    // Right shift: CV_F2I always (integer part at bit 0), FP64 to FP32 below the FP32 normal
    // range only (subnormal result).
    if ((kind == CV_F2I && !ctl.int_ovf) || ctl.tiny) begin
      s1_nxt.rsh_all = (rsh_sel > 64);
      s1_nxt.rsh = (rsh_sel > 64) ? 7'd64 : rsh_sel[6:0];
    end
    s1_nxt.est_c = (kind == CV_RSQRT7) ? est_rsq : est_rec;
  end

  // Stage clocks: a clock gate per register instead of a multiplexer per register bit.
  logic        s1_clk;
  logic        s2_clk;
  pip_fpm_s1_t s1_r;

  pip_icg u_icg_s1 (
      .i_clk    (i_clk),
      .i_en     (i_en0),
      .i_test_en(i_scan_en),
      .o_clk    (s1_clk)
  );

  pip_icg u_icg_s2 (
      .i_clk    (i_clk),
      .i_en     (i_en1),
      .i_test_en(i_scan_en),
      .o_clk    (s2_clk)
  );

  always_ff @(posedge s1_clk) begin
    s1_r <= s1_nxt;
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: normalization (left) or alignment (right)
  // ---------------------------------------------------------------------------------------
  logic         [ 5:0] lz;
  logic                mag_zero;
  logic         [63:0] norm;
  logic         [63:0] shr;
  logic         [63:0] grd_sel;  // the bit at rsh - 1
  logic         [63:0] stk_sel;  // the bits below rsh - 1
  logic                r_grd;
  logic                r_stk;
  pip_fpm_exp_t        exp_n;  // exponent of w[63] after normalization
  pip_fpm_exp_t        be0;
  pip_fpm_exp_t        oex_sum;
  pip_fpm_s2_t         s2_nxt;

  pip_lzc #(
      .WIDTH   (64),
      .TRAILING(1'b0)
  ) u_lzc (
      .i_data (s1_r.mag),
      .o_count(lz),
      .o_zero (mag_zero)
  );

  assign norm = s1_r.mag << lz;
  assign shr  = s1_r.mag >> s1_r.rsh;

  always_comb begin
    for (int unsigned i = 0; i < 64; i++) begin
      grd_sel[i] = (7'(i) + 7'd1 == s1_r.rsh);
      stk_sel[i] = (7'(i) + 7'd1 < s1_r.rsh);
    end
  end

  assign r_grd = !s1_r.rsh_all && ((s1_r.mag & grd_sel) != '0);
  assign r_stk = s1_r.rsh_all ? (s1_r.mag != '0) : ((s1_r.mag & stk_sel) != '0);

  assign exp_n = s1_r.ctl.right ? s1_r.exp : (s1_r.exp - pip_fpm_exp_t'(lz));
  assign be0 = exp_n + (s1_r.ctl.dst64 ? pip_fpm_exp_t'(1023) : pip_fpm_exp_t'(127));
  assign oex_sum = s1_r.est_c + pip_fpm_exp_t'(lz);

  always_comb begin
    s2_nxt     = '0;
    s2_nxt.ctl = s1_r.ctl;
    s2_nxt.w   = s1_r.ctl.right ? shr : norm;
    if (s1_r.ctl.kind == CV_F2I) begin
      s2_nxt.grd = r_grd;
      s2_nxt.stk = r_stk;
    end else begin
      // CV_TOF rounds at a fixed position of w: every bit shifted out is sticky.
      s2_nxt.stk = s1_r.ctl.right && (r_grd || r_stk);
    end
    s2_nxt.be0 = be0[11:0];
    s2_nxt.lz3 = (lz >= 6'd3);
    s2_nxt.oex = (s1_r.ctl.kind == CV_RSQRT7) ? (oex_sum >>> 1) : oex_sum;
    // Normalized biased exponent exp + bias - lz: the bias is odd.
    s2_nxt.par = !(s1_r.exp[0] ^ lz[0]);
  end

  pip_fpm_s2_t s2_r;

  always_ff @(posedge s2_clk) begin
    s2_r <= s2_nxt;
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: rounding, saturation, estimates, pack
  // ---------------------------------------------------------------------------------------
  pip_fpmisc_rnd u_rnd (
      .i_s2   (s2_r),
      .o_res  (o_res),
      .o_flags(o_flags)
  );

  // Exponent bits above the 12 kept: be0 is in 1 .. 2047 + 63 whenever it is used.
  logic unused_s1;
  assign unused_s1 = ^{be0[EXP_W-1:12]};

`ifndef SYNTHESIS
  // i_en1 marks the cycles in which the stage 1 register holds a valid element.
  a_rsh_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_en1 |-> (s1_r.rsh <= 7'd64))
  else $error("pip_fpmisc_cvt: right-shift amount above 64");
  a_norm_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_en1 && !s1_r.ctl.right |-> (norm[63] == !mag_zero))
  else $error("pip_fpmisc_cvt: normalization left the top bit clear");
  a_rod_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_en1 && s1_r.ctl.rod |-> (s1_r.ctl.kind == CV_TOF) && !s1_r.ctl.dst64)
  else $error("pip_fpmisc_cvt: round to odd outside FP64 to FP32");
  a_elem1_fp32 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_en1 && !ELEM64 |-> !s1_r.ctl.dst64 && (s1_r.ctl.iw != IW_64))
  else $error("pip_fpmisc_cvt: a 64-bit format in the FP32-only slice");
`endif

endmodule
