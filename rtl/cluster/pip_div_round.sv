// pip_div_round: result stages of the divide / square-root unit: integer sign and special
// results, FP normalization, denormalization, rounding and packing, flags.
// Stage 1 (element from the recurrence): integer: quotient or remainder chosen with its
//   sign; FP: the quotient or root shifted so that its leading one is at bit 63 (a fixed
//   shift per format and quotient length), sticky bit from the final remainder, biased
//   exponent and the right shift of a subnormal result.
// Stage 2: integer: negation, all ones for a divide by zero; FP: right shift by
//   1 - exponent for subnormal results (sticky from the bits shifted out), overflow limit.
// Result (combinational from stage 2): rounding increment in the rounding mode, packing,
//   overflow to infinity or the largest finite number, NaN, infinity and zero results, and
//   the flags {NV, DZ, OF, UF, NX}; UF is raised for a tiny inexact result.
// Tininess and overflow: a quotient of two p-bit significands below 1 is at most
//   1 - 1/my < 1 - 2^-p, and one below 2 is at most 2 - 2^(1-p): rounding at full precision
//   never carries to the next power of two, so tininess after rounding equals tininess
//   before rounding (IEEE 754-2008, section 7.5) and overflow is decided by the exponent
//   alone. A square root is never tiny and never overflows.
// Handshakes: none; the stages never stall. An element on i_fin_valid is on o_res_valid two
//   cycles later.
// Reset clears the two valid flags; the stage records load on clock gates (pip_icg, opened by
//   i_scan_en) enabled by their load condition, and have no reset.
module pip_div_round
  import pip_pkg::*;
  import pip_div_pkg::*;
(
    // Clock and reset
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_scan_en,
    // Finished element from the recurrence
    input  logic                    i_fin_valid,
    input  pip_div_fin_t            i_fin,
    input  logic         [DV_W-1:0] i_quo,
    input  logic         [DV_W-1:0] i_rem,
    // Element result to the sequencer
    output logic                    o_res_valid,
    output pip_div_res_t            o_res
);

  typedef struct packed {
    pip_div_ctx_t     ctx;
    logic [DV_W-1:0]  val;     // integer: unsigned result; FP: significand, leading one at 63
    logic             neg;     // integer: negate
    logic             ones;    // integer: quotient of a divide by zero
    logic             sticky;  // FP: nonzero bits below val
    logic [EXP_W-1:0] expb;    // FP: biased exponent of val bit 63
    logic [EXP_W-1:0] shd;     // FP: 1 - expb, right shift of a subnormal result
    logic             sign;
    pip_div_sp_e      sp;
    logic             sp_nv;
    logic             sp_dz;
  } pip_div_r1_t;

  typedef struct packed {
    pip_div_ctx_t      ctx;
    logic [DV_W-1:0]   val;    // integer: result; FP: significand at the emin scale if subnormal
    logic              lost;   // FP: sticky bit of everything below val
    logic              sub;    // FP: subnormal range before rounding (expb <= 0)
    logic              ovf;    // FP: overflow (exponent above the largest field)
    logic [EXPF_D-1:0] e_n;    // FP: exponent field without a rounding carry
    logic [EXPF_D-1:0] e_n1;   // FP: exponent field with a rounding carry
    logic              sign;
    pip_div_sp_e       sp;
    logic              sp_nv;
    logic              sp_dz;
  } pip_div_r2_t;

  logic        r1_valid_r;
  pip_div_r1_t r1_r;
  pip_div_r1_t r1_nxt;
  logic        r2_valid_r;
  pip_div_r2_t r2_r;
  pip_div_r2_t r2_nxt;

  // ---------------------------------------------------------------------------------------
  // Stage 1
  // ---------------------------------------------------------------------------------------
  logic        r1_fp64;
  logic        r1_div;
  logic        r1_hi;  // divide: the quotient has its full length (x significand >= y significand)

  assign r1_fp64 = i_fin.ctx.sew == 2'd3;
  assign r1_div  = i_fin.ctx.kind == DK_FDIV;
  assign r1_hi   = r1_fp64 ? i_quo[55] : i_quo[25];

  always_comb begin
    r1_nxt        = '0;
    r1_nxt.ctx    = i_fin.ctx;
    r1_nxt.sign   = i_fin.sign;
    r1_nxt.sp     = i_fin.sp;
    r1_nxt.sp_nv  = i_fin.sp_nv;
    r1_nxt.sp_dz  = i_fin.sp_dz;
    r1_nxt.sticky = i_rem != '0;
    r1_nxt.expb   = i_fin.ebase - EXP_W'(r1_div && !r1_hi);
    r1_nxt.shd    = EXP_W'(1) - r1_nxt.expb;
    case (i_fin.ctx.kind)
      // Quotient of 2 * 28 (FP64) or 2 * 13 (FP32) bits, leading one at 55 / 54 or 25 / 24.
      DK_FDIV: begin
        if (r1_fp64) r1_nxt.val = r1_hi ? (i_quo << 8) : (i_quo << 9);
        else r1_nxt.val = r1_hi ? (i_quo << 38) : (i_quo << 39);
      end
      // Root of 54 (FP64) or 26 (FP32) bits, leading one at 53 or 25.
      DK_FSQRT: r1_nxt.val = r1_fp64 ? (i_quo << 10) : (i_quo << 38);
      default: begin
        r1_nxt.val  = i_fin.ctx.rem ? i_rem : i_quo;
        r1_nxt.neg  = i_fin.ctx.rem ? i_fin.neg_r : i_fin.neg_q;
        r1_nxt.ones = !i_fin.ctx.rem && i_fin.y_zero;
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2
  // ---------------------------------------------------------------------------------------
  logic             r2_fp64;
  logic             r2_sub;
  logic [SHA_W-1:0] r2_sh;
  logic [ DV_W-1:0] r2_low_mask;  // bits shifted out

  assign r2_fp64 = r1_r.ctx.sew == 2'd3;
  assign r2_sub  = $signed(r1_r.expb) <= $signed(EXP_W'(0));

  always_comb begin
    r2_sh = '0;
    if (r2_sub) begin
      r2_sh = ($signed(r1_r.shd) > $signed(EXP_W'(DV_W - 1))) ? SHA_W'(DV_W - 1) : SHA_W'(r1_r.shd);
    end
  end

  assign r2_low_mask = ~({DV_W{1'b1}} << r2_sh);

  always_comb begin
    r2_nxt       = '0;
    r2_nxt.ctx   = r1_r.ctx;
    r2_nxt.sign  = r1_r.sign;
    r2_nxt.sp    = r1_r.sp;
    r2_nxt.sp_nv = r1_r.sp_nv;
    r2_nxt.sp_dz = r1_r.sp_dz;
    r2_nxt.sub   = r2_sub;
    r2_nxt.lost  = ((r1_r.val & r2_low_mask) != '0) || r1_r.sticky;
    r2_nxt.ovf   = $signed(r1_r.expb) >= $signed(f_emaxf(r2_fp64));
    r2_nxt.e_n   = r1_r.expb[EXPF_D-1:0];
    r2_nxt.e_n1  = r1_r.expb[EXPF_D-1:0] + EXPF_D'(1);
    if (r1_r.ctx.kind == DK_INT) begin
      if (r1_r.ones) r2_nxt.val = '1;
      else if (r1_r.neg) r2_nxt.val = ~r1_r.val + DV_W'(1);
      else r2_nxt.val = r1_r.val;
    end else begin
      r2_nxt.val = r1_r.val >> r2_sh;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Result: round and pack
  // ---------------------------------------------------------------------------------------
  logic                f_fp64;
  logic [   SIG_D-1:0] f_mant;
  logic                f_g;
  logic                f_st;
  logic                f_inc;
  logic [     SIG_D:0] f_mant_r;
  logic                f_carry;  // rounding carried out of the significand
  logic                f_promote;  // a subnormal rounded up to the smallest normal number
  logic                f_ovf;
  logic                f_inexact;
  logic [  EXPF_D-1:0] f_exp;
  logic [    DV_W-1:0] f_value;
  logic [FFLAGS_W-1:0] f_flags;

  assign f_fp64 = r2_r.ctx.sew == 2'd3;

  always_comb begin
    // Significand right-aligned in f_mant, round bit, sticky bit.
    if (f_fp64) begin
      f_mant = r2_r.val[DV_W-1-:SIG_D];
      f_g    = r2_r.val[DV_W-1-SIG_D];
      f_st   = (r2_r.val[DV_W-2-SIG_D:0] != '0) || r2_r.lost;
    end else begin
      f_mant = SIG_D'(r2_r.val[DV_W-1-:SIG_S]);
      f_g    = r2_r.val[DV_W-1-SIG_S];
      f_st   = (r2_r.val[DV_W-2-SIG_S:0] != '0) || r2_r.lost;
    end
    f_inc     = f_round_inc(r2_r.ctx.rm, r2_r.sign, f_mant[0], f_g, f_st);
    f_mant_r  = {1'b0, f_mant} + (SIG_D + 1)'(f_inc);
    f_carry   = f_fp64 ? f_mant_r[SIG_D] : f_mant_r[SIG_S];
    f_promote = f_fp64 ? f_mant_r[SIG_D-1] : f_mant_r[SIG_S-1];
    f_inexact = f_g || f_st;
    f_ovf     = r2_r.ovf;
    if (r2_r.sub) f_exp = EXPF_D'(f_promote);
    else f_exp = f_carry ? r2_r.e_n1 : r2_r.e_n;
  end

  always_comb begin
    f_value = '0;
    f_flags = '0;
    case (r2_r.sp)
      SP_QNAN: f_value = f_qnan(f_fp64);
      SP_INF:  f_value = f_inf(f_fp64, r2_r.sign);
      SP_ZERO: f_value = f_fp64 ? {r2_r.sign, 63'b0} : {32'b0, r2_r.sign, 31'b0};
      default: begin
        if (f_ovf) begin
          // Infinity, or the largest finite number: the infinity's pattern minus one.
          f_value = f_inf(f_fp64, r2_r.sign) - DV_W'(!f_ovf_inf(r2_r.ctx.rm, r2_r.sign));
        end else if (f_fp64) begin
          f_value = {r2_r.sign, f_exp, f_mant_r[SIG_D-2:0]};
        end else begin
          f_value = {32'b0, r2_r.sign, f_exp[EXPF_S-1:0], f_mant_r[SIG_S-2:0]};
        end
        f_flags = {2'b00, f_ovf, r2_r.sub && f_inexact, f_inexact || f_ovf};
      end
    endcase
    if (r2_r.sp != SP_NONE) begin
      f_flags = {r2_r.sp_nv, r2_r.sp_dz, 3'b000};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= i_fin_valid;
      r2_valid_r <= r1_valid_r;
    end
  end

  logic r1_clk;

  pip_icg u_icg_r1 (
      .i_clk    (i_clk),
      .i_en     (i_fin_valid),
      .i_test_en(i_scan_en),
      .o_clk    (r1_clk)
  );

  always_ff @(posedge r1_clk) begin
    r1_r <= r1_nxt;
  end

  logic r2_clk;

  pip_icg u_icg_r2 (
      .i_clk    (i_clk),
      .i_en     (r1_valid_r),
      .i_test_en(i_scan_en),
      .o_clk    (r2_clk)
  );

  always_ff @(posedge r2_clk) begin
    r2_r <= r2_nxt;
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    o_res.ctx    = r2_r.ctx;
    o_res.value  = r2_r.val;
    o_res.fflags = '0;
    if (r2_r.ctx.kind != DK_INT) begin
      o_res.value  = f_value;
      o_res.fflags = f_flags;
    end
  end

  assign o_res_valid = r2_valid_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The recurrence delivers a quotient or root with its leading one where stage 1 expects.
  a_fp_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (r1_valid_r && r1_r.ctx.kind != DK_INT && r1_r.sp == SP_NONE) |-> r1_r.val[DV_W-1])
  else $error("pip_div_round: FP quotient or root not normalized");
  a_sub_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (r2_valid_r && r2_r.ctx.kind != DK_INT && r2_r.sp == SP_NONE && r2_r.sub) |-> !f_carry)
  else $error("pip_div_round: rounding carry out of a subnormal significand");
  // The tininess and overflow rule of the header: a quotient never rounds up to the next
  // power of two at full precision.
  a_div_no_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (r2_valid_r && r2_r.ctx.kind == DK_FDIV && r2_r.sp == SP_NONE) |-> !f_carry)
  else $error("pip_div_round: rounding carry out of a quotient significand");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown({i_fin_valid}))
  else $error("pip_div_round: control input unknown");
`endif

endmodule
