// pip_fma_core: one fused multiply-add element, x * y + z with a single rounding (the FMA
// specification).
// Function: multiplier x = b; multiplicand y = 1.0, a or c; addend z = a, c or none (the
//   product alone: a zero addend with the product's sign); product and addend negated on
//   request. Operands of the core's format (P-bit significand, EXP_W-bit exponent), or with
//   NARROW = 1 binary32 operands converted exactly (i_a_f32 ...) and a binary32 result
//   (i_narrow). IEEE 754-2008 fusedMultiplyAdd (section 5.4.1) with all five RISC-V rounding
//   modes, subnormal inputs and outputs, tininess after rounding, canonical NaN results and
//   the RISC-V invalid cases (sNaN operand, inf * 0 even with a quiet NaN addend, inf - inf).
// Latency: 5, fixed, fully pipelined, never stalls: i_valid in cycle t gives o_valid, o_res
//   and o_flags in cycle t+5.
//   Stage 1: unpack, operand roles, specials, Booth partial products, tree to 4 rows,
//            exponent difference and alignment shift.
//   Stage 2: tree to 2 rows, addend alignment, 3:2 with the addend, exponent candidates.
//   Stage 3: compound carry-propagate add, magnitude and sign select.
//   Stage 4: leading-zero count with the subnormal limit, normalization shift, exponents.
//   Stage 5: rounding, packing, flags, special results.
// Reset clears the valid flags only; datapath registers load when their stage is valid, on a
//   clock gate per stage (pip_icg) that i_scan_en opens.
module pip_fma_core #(
    parameter  int unsigned P      = 53,        // significand bits with the hidden bit
    parameter  int unsigned EXP_W  = 11,        // exponent bits
    parameter  bit          NARROW = 1'b1,      // binary32 operands and results on request
    localparam int unsigned IN_W   = EXP_W + P
) (
    // Clock and reset; scan shift opens the stage clock gates
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_scan_en,
    // Operation (stage 1)
    input  logic            i_valid,
    input  logic            i_narrow,   // binary32 result in [31:0] (NARROW only)
    input  logic [     2:0] i_rm,       // frm: RNE, RTZ, RDN, RUP, RMM
    input  logic            i_y_one,    // multiplicand 1.0
    input  logic            i_y_c,      // multiplicand c (else a, unless i_y_one)
    input  logic            i_z_c,      // addend c (else a, unless i_z_none)
    input  logic            i_z_none,   // no addend
    input  logic            i_neg_p,    // negate the product
    input  logic            i_neg_z,    // negate the addend
    // Operands
    input  logic [IN_W-1:0] i_a,
    input  logic [IN_W-1:0] i_b,
    input  logic [IN_W-1:0] i_c,
    input  logic            i_a_f32,    // operand is binary32 in [31:0] (NARROW only)
    input  logic            i_b_f32,
    input  logic            i_c_f32,
    // Result (stage 5)
    output logic            o_valid,
    output logic [IN_W-1:0] o_res,
    output logic [     4:0] o_flags     // {NV, DZ, OF, UF, NX}
);

  localparam int unsigned BIAS = (1 << (EXP_W - 1)) - 1;
  localparam int unsigned G = 2;  // window bits below the product
  localparam int unsigned NPP = P / 2 + 1;  // Booth partial products
  localparam int unsigned NP = 2 * P + 2;  // product tree width
  localparam int unsigned N_LOW = NP + G;  // window part that holds the product
  localparam int unsigned UW = P + 2;  // window part above it: addend, carry, sign
  localparam int unsigned MW = N_LOW + UW - 1;  // magnitude width (window without sign)
  localparam int unsigned SH_MAX = N_LOW + P;  // alignment shift that leaves only sticky bits
  localparam int unsigned SH_W = $clog2(SH_MAX + 1);
  localparam int unsigned LZ_W = $clog2(MW);
  localparam int unsigned EI_W = EXP_W + 3;  // signed internal exponent
  localparam int unsigned S1_ROWS = 4;  // tree rows at the end of stage 1
  // binary32 results of a wider core: exponent offset, minimum and maximum exponent field
  localparam int unsigned BIAS_N = 127;
  localparam int unsigned OFF_N = NARROW ? BIAS - BIAS_N : 0;
  localparam int unsigned EMAX_W = (1 << EXP_W) - 1;
  localparam int unsigned EMAX_N = 255;

  if (P < 8 || EXP_W < 4) begin : gen_param_check
    $error("pip_fma_core: P must be at least 8 and EXP_W at least 4");
  end

  typedef logic signed [EI_W-1:0] exp_t;

  // Controls that travel with the element to the rounding stage.
  typedef struct packed {
    logic       narrow;
    logic [2:0] rm;
    logic       sign_p;    // product sign
    logic       sign_z;    // addend sign
    logic       eff_sub;   // effective subtraction
    logic       res_nan;   // special result: canonical NaN
    logic       nv;        // invalid operation
    logic       res_inf;   // special result: infinity
    logic       inf_sign;
  } ctl_t;

  // ---------------------------------------------------------------------------------------
  // Stage 1: unpack, operand roles, signs and special results
  // ---------------------------------------------------------------------------------------
  logic [EXP_W-1:0] x_exp;
  logic [    P-1:0] x_mant;
  logic [EXP_W-1:0] y_exp;
  logic [    P-1:0] y_mant;
  logic [EXP_W-1:0] z_exp;
  logic [    P-1:0] z_mant;
  logic             z_zero;
  logic             p_zero;
  ctl_t             ctl1;

  assign ctl1.narrow = i_narrow;
  assign ctl1.rm     = i_rm;

  pip_fma_operands #(
      .P     (P),
      .EXP_W (EXP_W),
      .NARROW(NARROW)
  ) u_operands (
      .i_y_one   (i_y_one),
      .i_y_c     (i_y_c),
      .i_z_c     (i_z_c),
      .i_z_none  (i_z_none),
      .i_neg_p   (i_neg_p),
      .i_neg_z   (i_neg_z),
      .i_a       (i_a),
      .i_b       (i_b),
      .i_c       (i_c),
      .i_a_f32   (i_a_f32),
      .i_b_f32   (i_b_f32),
      .i_c_f32   (i_c_f32),
      .o_x_exp   (x_exp),
      .o_x_mant  (x_mant),
      .o_y_exp   (y_exp),
      .o_y_mant  (y_mant),
      .o_z_exp   (z_exp),
      .o_z_mant  (z_mant),
      .o_z_zero  (z_zero),
      .o_p_zero  (p_zero),
      .o_sign_p  (ctl1.sign_p),
      .o_sign_z  (ctl1.sign_z),
      .o_eff_sub (ctl1.eff_sub),
      .o_res_nan (ctl1.res_nan),
      .o_nv      (ctl1.nv),
      .o_res_inf (ctl1.res_inf),
      .o_inf_sign(ctl1.inf_sign)
  );

  // ---------------------------------------------------------------------------------------
  // Stage 1: partial products and the first tree levels
  // ---------------------------------------------------------------------------------------
  // Columns a row can set: Booth row i covers DIG_W columns from column 2i - 2 (0 for row 0,
  // pip_fma_booth), the sign-extension constant is a parameter of the tree. Through the tree,
  // a sum row can set the columns of its three rows, a carry row the columns where two of them
  // meet, one up (the constant row counts with its one bits).
  localparam int unsigned DIG_W = P + 4;

  function automatic int unsigned f_dig_off(input int unsigned i);
    return (i == 0) ? 0 : 2 * i - 2;
  endfunction

  // Minus the sum of 2^(2i + P + 1): turns the rows' inverted sign bits into sign extension.
  function automatic logic [NP-1:0] f_sign_const();
    logic [NP-1:0] k;
    k = '0;
    for (int unsigned i = 0; i < NPP; i++) begin
      k = k - (NP'(1) << (2 * i + P + 1));
    end
    return k;
  endfunction

  function automatic logic [NPP-1:0][NP-1:0] f_pp_live();
    logic [NPP-1:0][NP-1:0] m;
    for (int unsigned i = 0; i < NPP; i++) begin
      m[i] = NP'({DIG_W{1'b1}}) << f_dig_off(i);
    end
    return m;
  endfunction

  function automatic logic [S1_ROWS-1:0][NP-1:0] f_s1_live();
    logic [NPP:0][NP-1:0] m;
    logic [NPP:0][NP-1:0] n;
    logic [S1_ROWS-1:0][NP-1:0] r;
    int unsigned rows;
    int unsigned grp;
    m[NPP-1:0] = f_pp_live();
    m[NPP] = f_sign_const();
    rows = NPP + 1;
    while (rows > S1_ROWS) begin
      n   = '0;
      grp = rows / 3;
      for (int unsigned g = 0; g < grp; g++) begin
        n[2*g]   = m[3*g] | m[3*g+1] | m[3*g+2];
        n[2*g+1] = ((m[3*g] & m[3*g+1]) | (m[3*g] & m[3*g+2]) | (m[3*g+1] & m[3*g+2])) << 1;
      end
      for (int unsigned q = 3 * grp; q < rows; q++) n[q-grp] = m[q];
      m    = n;
      rows = 2 * grp + (rows % 3);
    end
    r = '0;
    for (int unsigned k = 0; k < rows; k++) r[k] = m[k];
    return r;
  endfunction

  localparam logic [NPP-1:0][NP-1:0] PP_LIVE = f_pp_live();
  localparam logic [NP-1:0] SIGN_CONST = f_sign_const();
  localparam logic [S1_ROWS-1:0][NP-1:0] S1_LIVE = f_s1_live();

  logic [    NPP-1:0][DIG_W-1:0] pp_dig;
  logic [    NPP-1:0][   NP-1:0] pp;
  logic [S1_ROWS-1:0][   NP-1:0] rows1;

  pip_fma_booth #(
      .P(P)
  ) u_booth (
      .i_md (y_mant),
      .i_mr (x_mant),
      .o_dig(pp_dig)
  );

  for (genvar i = 0; i < NPP; i++) begin : gen_pp
    assign pp[i] = NP'(pp_dig[i]) << f_dig_off(i);
  end

  pip_fma_csa #(
      .WIDTH(NP),
      .NIN  (NPP),
      .NOUT (S1_ROWS),
      .LIVE (PP_LIVE),
      .K    (SIGN_CONST)
  ) u_tree1 (
      .i_rows(pp),
      .o_rows(rows1)
  );

  // ---------------------------------------------------------------------------------------
  // Stage 1: exponents. Window bit 0 weighs 2^(Ex + Ey - G) with E = exp - BIAS - (P - 1);
  // the addend's lsb belongs at bit N_LOW - sh_raw. An addend above the leftmost position
  // (sh_raw < 0) is placed there and the window's scale follows the addend: the product is
  // then below 2^-2 of the addend's lsb and only its sticky and borrow matter.
  // ---------------------------------------------------------------------------------------
  exp_t            xe;
  exp_t            ye;
  exp_t            ze;
  exp_t            sh_raw;
  exp_t            e_prod;  // exponent of window bit MW-1, product scale
  logic            use_z;  // addend scale
  logic [SH_W-1:0] sh1;
  exp_t            e_top1;  // biased exponent of window bit MW-1

  assign xe     = exp_t'({3'b000, x_exp});
  assign ye     = exp_t'({3'b000, y_exp});
  assign ze     = exp_t'({3'b000, z_exp});
  assign sh_raw = xe + ye - ze + exp_t'(P + 3) - exp_t'(BIAS);
  assign e_prod = xe + ye + exp_t'(P + 4) - exp_t'(BIAS);
  assign use_z  = p_zero || (!z_zero && (sh_raw < 0));

  always_comb begin
    if (use_z) begin
      sh1 = '0;
    end else if (z_zero || (sh_raw > exp_t'(SH_MAX))) begin
      sh1 = SH_W'(SH_MAX);
    end else begin
      sh1 = sh_raw[SH_W-1:0];
    end
  end

  assign e_top1 = use_z ? ze + exp_t'(1) : e_prod;

  // ---------------------------------------------------------------------------------------
  // Stage clocks: the datapath registers of stage k load on a gated copy of i_clk whose enable
  // is the valid flag before them (a clock gate per register bank instead of a multiplexer per
  // register bit); the valid flags stay on i_clk.
  // ---------------------------------------------------------------------------------------
  logic       v1_r;
  logic       v2_r;
  logic       v3_r;
  logic       v4_r;
  logic [4:0] stage_en;
  logic [4:0] stage_clk;

  assign stage_en = {v4_r, v3_r, v2_r, v1_r, i_valid};

  for (genvar k = 0; k < 5; k++) begin : gen_stage_cg
    pip_icg u_icg (
        .i_clk    (i_clk),
        .i_en     (stage_en[k]),
        .i_test_en(i_scan_en),
        .o_clk    (stage_clk[k])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1 registers
  // ---------------------------------------------------------------------------------------
  logic [S1_ROWS-1:0][NP-1:0] rows1_r;
  logic [      P-1:0]         zm1_r;
  logic [   SH_W-1:0]         sh1_r;
  exp_t                       e_top1_r;
  ctl_t                       ctl1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_r <= 1'b0;
    end else begin
      v1_r <= i_valid;
    end
  end

  always_ff @(posedge stage_clk[0]) begin
    rows1_r  <= rows1 & S1_LIVE;  // columns that are always zero have no register
    zm1_r    <= z_mant;
    sh1_r    <= sh1;
    e_top1_r <= e_top1;
    ctl1_r   <= ctl1;
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: last tree levels, addend alignment, 3:2 with the addend's low part
  // ---------------------------------------------------------------------------------------
  logic [      1:0][NP-1:0] rows2;
  logic [N_LOW-1:0]         x_low;
  logic [   UW-1:0]         u2;
  logic                     sticky2;
  logic [N_LOW-1:0]         ps;
  logic [N_LOW-1:0]         pc;
  logic [N_LOW-1:0]         maj2;
  logic [N_LOW-1:0]         s2;
  logic [N_LOW-1:0]         c2;

  pip_fma_csa #(
      .WIDTH(NP),
      .NIN  (S1_ROWS),
      .NOUT (2),
      .LIVE (S1_LIVE)
  ) u_tree2 (
      .i_rows(rows1_r),
      .o_rows(rows2)
  );

  pip_fma_align #(
      .P(P)
  ) u_align (
      .i_mant   (zm1_r),
      .i_sh     (sh1_r),
      .i_eff_sub(ctl1_r.eff_sub),
      .o_x_low  (x_low),
      .o_u      (u2),
      .o_sticky (sticky2)
  );

  assign ps   = {rows2[0], {G{1'b0}}};
  assign pc   = {rows2[1], {G{1'b0}}};
  assign maj2 = (ps & pc) | (ps & x_low) | (pc & x_low);
  assign s2   = ps ^ pc ^ x_low;
  assign c2   = {maj2[N_LOW-2:0], 1'b0};

  // Exponent candidates: exponent field of the result for a rounded significand of 0.x, 1.x
  // and 10.0 before the normalization shift is subtracted; the shift limit that keeps the
  // exponent at or above the format's minimum.
  exp_t            e_off;  // exponent field offset (binary32 results of a wider core)
  exp_t            e_min;  // minimum normal exponent, core's bias
  exp_t            lim2;
  logic            tiny2;
  logic [LZ_W-1:0] lim2_c;
  exp_t [     2:0] eb2;

  assign e_off  = ctl1_r.narrow ? exp_t'(OFF_N) : '0;
  assign e_min  = e_off + exp_t'(1);
  assign lim2   = e_top1_r - e_min;
  assign tiny2  = (lim2 < 0);
  assign lim2_c = (lim2 > exp_t'(MW - 1)) ? LZ_W'(MW - 1) : lim2[LZ_W-1:0];
  assign eb2[0] = e_top1_r - e_min;
  assign eb2[1] = e_top1_r - e_off;
  assign eb2[2] = e_top1_r - e_off + exp_t'(1);

  // ---------------------------------------------------------------------------------------
  // Stage 2 registers
  // ---------------------------------------------------------------------------------------
  logic [N_LOW-1:0] s2_r;
  logic [N_LOW-1:0] c2_r;
  logic             xmsb2_r;
  logic [   UW-1:0] u2_r;
  logic             sticky2_r;
  exp_t [      2:0] eb2_r;
  logic [ LZ_W-1:0] lim2_r;
  logic             tiny2_r;
  ctl_t             ctl2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v2_r <= 1'b0;
    end else begin
      v2_r <= v1_r;
    end
  end

  always_ff @(posedge stage_clk[1]) begin
    s2_r      <= s2;
    c2_r      <= c2;
    xmsb2_r   <= x_low[N_LOW-1];
    u2_r      <= u2;
    sticky2_r <= sticky2;
    eb2_r     <= eb2;
    lim2_r    <= lim2_c;
    tiny2_r   <= tiny2;
    ctl2_r    <= ctl1_r;
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: carry-propagate add, magnitude and sign
  // ---------------------------------------------------------------------------------------
  logic [MW-1:0] mag3;
  logic          neg3;
  logic          sign3;

  pip_fma_cpa #(
      .N (N_LOW),
      .UW(UW)
  ) u_cpa (
      .i_s      (s2_r),
      .i_c      (c2_r),
      .i_x_msb  (xmsb2_r),
      .i_u      (u2_r),
      .i_eff_sub(ctl2_r.eff_sub),
      .i_sticky (sticky2_r),
      .o_mag    (mag3),
      .o_neg    (neg3)
  );

  assign sign3 = neg3 ? ctl2_r.sign_z : ctl2_r.sign_p;

  // ---------------------------------------------------------------------------------------
  // Stage 3 registers
  // ---------------------------------------------------------------------------------------
  logic [  MW-1:0] mag3_r;
  logic            sign3_r;
  logic            sticky3_r;
  exp_t [     2:0] eb3_r;
  logic [LZ_W-1:0] lim3_r;
  logic            tiny3_r;
  ctl_t            ctl3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v3_r <= 1'b0;
    end else begin
      v3_r <= v2_r;
    end
  end

  always_ff @(posedge stage_clk[2]) begin
    mag3_r    <= mag3;
    sign3_r   <= sign3;
    sticky3_r <= sticky2_r;
    eb3_r     <= eb2_r;
    lim3_r    <= lim2_r;
    tiny3_r   <= tiny2_r;
    ctl3_r    <= ctl2_r;
  end

  // ---------------------------------------------------------------------------------------
  // Stage 4: normalization and exponent fields
  // ---------------------------------------------------------------------------------------
  logic [  MW-1:0]            norm4;
  logic [LZ_W-1:0]            shift4;
  logic                       zero4;
  exp_t [     2:0]            e4;
  exp_t                       e_max;
  logic [     2:0]            ovf4;
  logic [     2:0][EXP_W-1:0] exp4;

  pip_fma_norm #(
      .MW(MW)
  ) u_norm (
      .i_mag  (mag3_r),
      .i_lim  (lim3_r),
      .o_norm (norm4),
      .o_shift(shift4),
      .o_zero (zero4)
  );

  assign e_max = ctl3_r.narrow ? exp_t'(EMAX_N) : exp_t'(EMAX_W);

  for (genvar k = 0; k < 3; k++) begin : gen_exp
    assign e4[k]   = eb3_r[k] - exp_t'({{(EI_W - LZ_W) {1'b0}}, shift4});
    assign ovf4[k] = !tiny3_r && (e4[k] >= e_max);
    assign exp4[k] = tiny3_r ? '0 : e4[k][EXP_W-1:0];
  end

  // ---------------------------------------------------------------------------------------
  // Stage 4 registers
  // ---------------------------------------------------------------------------------------
  logic [MW-1:0]            norm4_r;
  logic [   2:0][EXP_W-1:0] exp4_r;
  logic [   2:0]            ovf4_r;
  logic                     zero4_r;
  logic                     sign4_r;
  logic                     sticky4_r;
  logic                     tiny4_r;
  ctl_t                     ctl4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v4_r <= 1'b0;
    end else begin
      v4_r <= v3_r;
    end
  end

  always_ff @(posedge stage_clk[3]) begin
    norm4_r   <= norm4;
    exp4_r    <= exp4;
    ovf4_r    <= ovf4;
    zero4_r   <= zero4 && !sticky3_r;
    sign4_r   <= sign3_r;
    sticky4_r <= sticky3_r;
    tiny4_r   <= tiny3_r;
    ctl4_r    <= ctl3_r;
  end

  // ---------------------------------------------------------------------------------------
  // Stage 5: rounding, packing, flags
  // ---------------------------------------------------------------------------------------
  logic [IN_W-1:0] res5;
  logic [     4:0] flags5;

  pip_fma_round #(
      .P     (P),
      .EXP_W (EXP_W),
      .NARROW(NARROW)
  ) u_round (
      .i_norm    (norm4_r),
      .i_sticky  (sticky4_r),
      .i_tiny_all(tiny4_r),
      .i_zero    (zero4_r),
      .i_exp     (exp4_r),
      .i_ovf     (ovf4_r),
      .i_sign    (sign4_r),
      .i_eff_sub (ctl4_r.eff_sub),
      .i_rm      (ctl4_r.rm),
      .i_narrow  (ctl4_r.narrow),
      .i_nan     (ctl4_r.res_nan),
      .i_nv      (ctl4_r.nv),
      .i_inf     (ctl4_r.res_inf),
      .i_inf_sign(ctl4_r.inf_sign),
      .o_res     (res5),
      .o_flags   (flags5)
  );

  // ---------------------------------------------------------------------------------------
  // Stage 5 registers
  // ---------------------------------------------------------------------------------------
  logic            v5_r;
  logic [IN_W-1:0] res5_r;
  logic [     4:0] flags5_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v5_r <= 1'b0;
    end else begin
      v5_r <= v4_r;
    end
  end

  always_ff @(posedge stage_clk[4]) begin
    res5_r   <= res5;
    flags5_r <= flags5;
  end

  assign o_valid = v5_r;
  assign o_res   = res5_r;
  assign o_flags = flags5_r;

  // Exponent field bits of the selected operands are used; the addend's sign of z_none and
  // the top bit of the carry row (dropped, modulo 2^N_LOW) are not.
  logic unused_core;
  assign unused_core = ^{maj2[N_LOW-1], ctl4_r.sign_p, ctl4_r.sign_z};

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(i_valid))
  else $error("pip_fma_core: valid unknown");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_valid |-> !$isunknown(
      {i_narrow, i_rm, i_y_one, i_y_c, i_z_c, i_z_none, i_neg_p, i_neg_z}
  ))
  else $error("pip_fma_core: operation controls unknown");
  a_roles_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_valid |-> !(i_y_one && i_y_c) && !(i_z_c && i_z_none))
  else $error("pip_fma_core: two multiplicand or two addend sources selected");
  a_narrow_cfg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_valid |-> NARROW || !(i_narrow || i_a_f32 || i_b_f32 || i_c_f32))
  else $error("pip_fma_core: binary32 operands or result requested from a binary32 core");
  a_rows_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_valid |-> ((rows1 & ~S1_LIVE) == '0))
  else $error("pip_fma_core: a stage-1 row sets a column that has no register");
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    v1_r |-> (sh1_r <= SH_W'(SH_MAX)))
  else $error("pip_fma_core: alignment shift past the window");
  a_zero_no_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    v3_r && !ctl3_r.res_nan && !ctl3_r.res_inf && sticky3_r |-> (mag3_r != '0))
  else $error("pip_fma_core: zero magnitude with addend bits below the window");
  a_subnormal_at_emin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    v4_r && !ctl4_r.res_nan && !ctl4_r.res_inf && !zero4_r && !tiny4_r && !norm4_r[MW-1]
        |-> (exp4_r[0] == '0))
  else $error("pip_fma_core: unnormalized magnitude above the minimum exponent");
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_valid |-> ##5 o_valid)
  else $error("pip_fma_core: no result five cycles after a request");
`endif

endmodule
