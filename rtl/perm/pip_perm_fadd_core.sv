// pip_perm_fadd_core: floating-point addition of one element for the FP reduction engine of
// the permute unit (the PERM specification, "FP reductions: where the operations run").
// Function: a + c with one rounding in i_rm (RNE, RTZ, RDN, RUP, RMM), IEEE 754-2008 addition
//   (section 6.3 for the sign of an exact zero) on operands of one format (P-bit significand
//   with the hidden bit, EXP_W-bit exponent): subnormal inputs and outputs, canonical NaN
//   results, NV for a signalling NaN operand or inf - inf, OF and NX; a sum never underflows
//   (a tiny sum is exact), so UF and DZ stay 0. Flags {NV, DZ, OF, UF, NX}.
// Latency: 4, fixed, fully pipelined, never stalls: i_valid in cycle t gives o_valid, o_res and
//   o_flags in cycle t+4.
//   Stage 1: unpack, specials, exponent compare and swap, alignment shift with sticky.
//   Stage 2: add or subtract both ways, magnitude and sign select.
//   Stage 3: leading-zero count with the subnormal limit, normalization shift, exponent.
//   Stage 4: rounding, overflow, packing, flags, special results.
// Reset clears the valid flags only; datapath registers load when their stage is valid, each
//   stage's bank on a clock gate (pip_icg) enabled by the valid flag before it; i_scan_en
//   opens the gates.
module pip_perm_fadd_core #(
    parameter  int unsigned P     = 53,        // significand bits with the hidden bit
    parameter  int unsigned EXP_W = 11,        // exponent bits
    localparam int unsigned W     = EXP_W + P  // encoding width
) (
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_scan_en = 1'b0,
    // Operation (stage 1)
    input  logic         i_valid,
    input  logic [  2:0] i_rm,
    input  logic [W-1:0] i_a,
    input  logic [W-1:0] i_c,
    // Result (stage 4)
    output logic         o_valid,
    output logic [W-1:0] o_res,
    output logic [  4:0] o_flags            // {NV, DZ, OF, UF, NX}
);

  localparam int unsigned F = P - 1;  // fraction bits
  localparam int unsigned XW = P + 3;  // aligned significand: P bits, guard, round, sticky
  localparam int unsigned SH_W = $clog2(XW + 1);
  localparam int unsigned LZ_W = $clog2(XW + 1);
  localparam int unsigned EI_W = EXP_W + 2;  // internal exponent, unsigned
  localparam logic [EXP_W-1:0] EMAX = '1;  // exponent field of infinity and NaN
  localparam logic [2:0] RM_RTZ = 3'd1;
  localparam logic [2:0] RM_RDN = 3'd2;
  localparam logic [2:0] RM_RUP = 3'd3;
  localparam logic [2:0] RM_RMM = 3'd4;

  if (P < 8 || EXP_W < 4) begin : gen_param_check
    $error("pip_perm_fadd_core: P must be at least 8 and EXP_W at least 4");
  end

  // Controls that travel with the element to the rounding stage.
  typedef struct packed {
    logic [2:0] rm;
    logic       res_nan;   // special result: canonical NaN
    logic       nv;
    logic       res_inf;   // special result: infinity
    logic       inf_sign;
    logic       eff_sub;
    logic       sign_b;    // sign of the operand with the larger exponent
    logic       sign_s;    // sign of the other one
  } ctl_t;

  // Stage clocks: each stage's datapath registers load on a gated copy of i_clk enabled by the
  // valid flag before them (one clock gate per bank instead of a multiplexer per bit).
  logic v1_r;
  logic v2_r;
  logic v3_r;
  logic s1_clk;
  logic s2_clk;
  logic s3_clk;
  logic s4_clk;

  pip_icg u_icg_s1 (
      .i_clk    (i_clk),
      .i_en     (i_valid),
      .i_test_en(i_scan_en),
      .o_clk    (s1_clk)
  );

  pip_icg u_icg_s2 (
      .i_clk    (i_clk),
      .i_en     (v1_r),
      .i_test_en(i_scan_en),
      .o_clk    (s2_clk)
  );

  pip_icg u_icg_s3 (
      .i_clk    (i_clk),
      .i_en     (v2_r),
      .i_test_en(i_scan_en),
      .o_clk    (s3_clk)
  );

  pip_icg u_icg_s4 (
      .i_clk    (i_clk),
      .i_en     (v3_r),
      .i_test_en(i_scan_en),
      .o_clk    (s4_clk)
  );

  // ---------------------------------------------------------------------------------------
  // Stage 1: unpack, specials, swap on the exponent, alignment
  // ---------------------------------------------------------------------------------------
  logic [EXP_W-1:0] ea_f;
  logic [EXP_W-1:0] ec_f;
  logic [    F-1:0] fa;
  logic [    F-1:0] fc;
  logic             a_nan;
  logic             c_nan;
  logic             a_inf;
  logic             c_inf;
  logic [EXP_W-1:0] ea;  // effective exponent (1 for subnormals and zero)
  logic [EXP_W-1:0] ec;
  logic [    P-1:0] ma;
  logic [    P-1:0] mc;
  logic             swap;  // c has the larger exponent
  logic [EXP_W-1:0] d_ac;
  logic [EXP_W-1:0] d_ca;
  logic [EXP_W-1:0] dx;
  logic [ SH_W-1:0] sh;
  logic [    P-1:0] ms;
  logic [   XW-1:0] sx;  // smaller operand, aligned, sticky in bit 0
  logic [   XW-1:0] s_lost;
  ctl_t             ctl1;

  assign ea_f  = i_a[W-2-:EXP_W];
  assign ec_f  = i_c[W-2-:EXP_W];
  assign fa    = i_a[F-1:0];
  assign fc    = i_c[F-1:0];
  assign a_nan = (ea_f == EMAX) && (fa != '0);
  assign c_nan = (ec_f == EMAX) && (fc != '0);
  assign a_inf = (ea_f == EMAX) && (fa == '0);
  assign c_inf = (ec_f == EMAX) && (fc == '0);
  assign ea    = (ea_f == '0) ? EXP_W'(1) : ea_f;
  assign ec    = (ec_f == '0) ? EXP_W'(1) : ec_f;
  assign ma    = {ea_f != '0, fa};
  assign mc    = {ec_f != '0, fc};
  assign d_ac  = ea - ec;
  assign d_ca  = ec - ea;
  assign swap  = ec > ea;
  assign dx    = swap ? d_ca : d_ac;
  assign sh    = (dx > EXP_W'(XW)) ? SH_W'(XW) : SH_W'(dx);
  assign ms    = swap ? ma : mc;

  always_comb begin
    logic [XW-1:0] full;
    full   = {ms, 3'b000};
    sx     = full >> sh;
    s_lost = full & ~({XW{1'b1}} << sh);
    sx[0]  = sx[0] | (s_lost != '0);
  end

  assign ctl1.rm = i_rm;
  assign ctl1.res_nan = a_nan || c_nan || (a_inf && c_inf && (i_a[W-1] != i_c[W-1]));
  assign ctl1.nv       = (a_nan && !fa[F-1]) || (c_nan && !fc[F-1]) ||
      (a_inf && c_inf && (i_a[W-1] != i_c[W-1]));
  assign ctl1.res_inf = a_inf || c_inf;
  assign ctl1.inf_sign = a_inf ? i_a[W-1] : i_c[W-1];
  assign ctl1.eff_sub = i_a[W-1] != i_c[W-1];
  assign ctl1.sign_b = swap ? i_c[W-1] : i_a[W-1];
  assign ctl1.sign_s = swap ? i_a[W-1] : i_c[W-1];

  logic [   XW-1:0] bx1_r;  // larger-exponent operand, extended
  logic [   XW-1:0] sx1_r;
  logic [EXP_W-1:0] eb1_r;
  ctl_t             ctl1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) v1_r <= 1'b0;
    else v1_r <= i_valid;
  end

  always_ff @(posedge s1_clk) begin
    bx1_r  <= {swap ? mc : ma, 3'b000};
    sx1_r  <= sx;
    eb1_r  <= swap ? ec : ea;
    ctl1_r <= ctl1;
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: add, or subtract both ways (equal exponents can leave the other operand larger)
  // ---------------------------------------------------------------------------------------
  logic [  XW:0] sum2;
  logic [  XW:0] dif_bs;  // b - s, bit XW = borrow
  logic [XW-1:0] dif_sb;
  logic [  XW:0] mag2;  // bit XW: carry of an addition
  logic          sign2;

  assign sum2   = {1'b0, bx1_r} + {1'b0, sx1_r};
  assign dif_bs = {1'b0, bx1_r} - {1'b0, sx1_r};
  assign dif_sb = sx1_r - bx1_r;

  always_comb begin
    if (!ctl1_r.eff_sub) begin
      mag2  = sum2;
      sign2 = ctl1_r.sign_b;
    end else if (dif_bs[XW]) begin
      mag2  = {1'b0, dif_sb};
      sign2 = ctl1_r.sign_s;
    end else begin
      mag2  = {1'b0, dif_bs[XW-1:0]};
      sign2 = ctl1_r.sign_b;
    end
  end

  logic [     XW:0] mag2_r;
  logic             sign2_r;
  logic [EXP_W-1:0] eb2_r;
  ctl_t             ctl2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) v2_r <= 1'b0;
    else v2_r <= v1_r;
  end

  always_ff @(posedge s2_clk) begin
    mag2_r  <= mag2;
    sign2_r <= sign2;
    eb2_r   <= eb1_r;
    ctl2_r  <= ctl1_r;
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: normalization. A carry shifts right by one (exponent + 1); otherwise the
  // magnitude shifts left by its leading zeros, at most down to exponent 1 (subnormal).
  // ---------------------------------------------------------------------------------------
  logic [LZ_W-1:0] lz3;
  logic [EI_W-1:0] lim3;  // eb - 1: largest left shift that keeps the exponent at 1
  logic [LZ_W-1:0] shl3;
  logic [  XW-1:0] nx3;  // P significand bits, round bit, two sticky bits
  logic [EI_W-1:0] e3;  // exponent of nx3's hidden position
  logic            zero3;

  always_comb begin
    lz3 = LZ_W'(XW);
    for (int i = 0; i < XW; i++) begin
      if (mag2_r[i]) lz3 = LZ_W'(XW - 1 - i);
    end
  end

  assign lim3  = EI_W'(eb2_r) - EI_W'(1);
  assign shl3  = (EI_W'(lz3) > lim3) ? LZ_W'(lim3) : lz3;
  assign zero3 = (mag2_r == '0);

  always_comb begin
    if (mag2_r[XW]) begin
      nx3    = mag2_r[XW:1];
      nx3[0] = mag2_r[1] | mag2_r[0];
      e3     = EI_W'(eb2_r) + EI_W'(1);
    end else begin
      nx3 = mag2_r[XW-1:0] << shl3;
      e3  = EI_W'(eb2_r) - EI_W'(shl3);
    end
  end

  logic [  XW-1:0] nx3_r;
  logic [EI_W-1:0] e3_r;
  logic            zero3_r;
  logic            sign3_r;
  ctl_t            ctl3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) v3_r <= 1'b0;
    else v3_r <= v2_r;
  end

  always_ff @(posedge s3_clk) begin
    nx3_r   <= nx3;
    e3_r    <= e3;
    zero3_r <= zero3;
    sign3_r <= sign2_r;
    ctl3_r  <= ctl2_r;
  end

  // ---------------------------------------------------------------------------------------
  // Stage 4: rounding, overflow, special results
  // ---------------------------------------------------------------------------------------
  logic [   P-1:0] sig4;
  logic            rb4;
  logic            st4;
  logic            inc4;
  logic [     P:0] sr4;  // rounded significand, bit P: carry to 2.0
  logic [EI_W-1:0] e4;
  logic [   W-1:0] res4;
  logic [     4:0] fl4;
  logic            zsign4;

  assign sig4 = nx3_r[XW-1:3];
  assign rb4  = nx3_r[2];
  assign st4  = nx3_r[1] | nx3_r[0];

  always_comb begin
    case (ctl3_r.rm)
      RM_RTZ:  inc4 = 1'b0;
      RM_RDN:  inc4 = sign3_r && (rb4 || st4);
      RM_RUP:  inc4 = !sign3_r && (rb4 || st4);
      RM_RMM:  inc4 = rb4;
      default: inc4 = rb4 && (st4 || sig4[0]);
    endcase
  end

  assign sr4 = {1'b0, sig4} + (P + 1)'(inc4);
  assign e4 = sr4[P] ? e3_r + EI_W'(1) : e3_r;
  // An exact zero: +0, or -0 under RDN, for a difference; the operands' sign for a sum.
  assign zsign4 = ctl3_r.eff_sub ? (ctl3_r.rm == RM_RDN) : sign3_r;

  always_comb begin
    logic ovf;
    logic to_inf;
    ovf = (sr4[P] || sr4[P-1]) && (e4 >= EI_W'(EMAX));
    to_inf = !((ctl3_r.rm == RM_RTZ) || ((ctl3_r.rm == RM_RDN) && !sign3_r) ||
               ((ctl3_r.rm == RM_RUP) && sign3_r));
    fl4 = '0;
    if (ctl3_r.res_nan) begin
      res4   = {1'b0, EMAX, 1'b1, {(F - 1) {1'b0}}};
      fl4[4] = ctl3_r.nv;
    end else if (ctl3_r.res_inf) begin
      res4 = {ctl3_r.inf_sign, EMAX, {F{1'b0}}};
    end else if (zero3_r) begin
      res4 = {zsign4, {(W - 1) {1'b0}}};
    end else if (ovf) begin
      res4   = to_inf ? {sign3_r, EMAX, {F{1'b0}}} : {sign3_r, EMAX - EXP_W'(1), {F{1'b1}}};
      fl4[2] = 1'b1;
      fl4[0] = 1'b1;
    end else begin
      if (sr4[P]) res4 = {sign3_r, e4[EXP_W-1:0], sr4[P-1:1]};
      else res4 = {sign3_r, sr4[P-1] ? e4[EXP_W-1:0] : EXP_W'(0), sr4[F-1:0]};
      fl4[0] = rb4 || st4;
    end
  end

  logic         v4_r;
  logic [W-1:0] res4_r;
  logic [  4:0] fl4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) v4_r <= 1'b0;
    else v4_r <= v3_r;
  end

  always_ff @(posedge s4_clk) begin
    res4_r <= res4;
    fl4_r  <= fl4;
  end

  // The operand signs are used up in stage 2.
  logic unused;
  assign unused  = ^{ctl3_r.sign_b, ctl3_r.sign_s};

  assign o_valid = v4_r;
  assign o_res   = res4_r;
  assign o_flags = fl4_r;

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(i_valid))
  else $error("pip_perm_fadd_core: valid unknown");
  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    v3_r && !zero3_r && !nx3_r[XW-1] |-> (e3_r == EI_W'(1)))
  else $error("pip_perm_fadd_core: unnormalized magnitude above the minimum exponent");
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_valid |-> ##4 o_valid)
  else $error("pip_perm_fadd_core: no result four cycles after a request");
`endif

endmodule : pip_perm_fadd_core
