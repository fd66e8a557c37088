// pip_imul_booth: partial products of the partitioned integer multiplier (the integer
// multiplier specification, section "Partial products").
// Function: radix-4 Booth recoding of the 64-bit multiplier i_y per element of width
//   W = 8 << i_sew, and one partial-product row per digit (32 rows). Row i selects 0, +-1 or
//   +-2 times the multiplicand element of its digit (W + 1 bits, signed when i_x_sgn) and sits
//   at column 2i of the 128-bit product frame, in which element e's product occupies columns
//   [2We, 2We + 2W) (a region). The tree drops carries into region boundaries, so every row
//   only needs to be right modulo 2^(2W) of its region. Sign extension: each row's sign bit
//   is inverted and the constant that this leaves is summed per region into one constant row.
//   o_rows[0] (row 32): the addend i_z (low half of each region) and, when i_y_unsgn, the
//   unsigned multiplier correction y[W-1] * x * 2^W (high half). o_rows[1] (row 33): the
//   constant and the negation bit of digit 31 (every other digit's negation bit sits in the
//   next row). i_neg negates every digit: the rows then sum to z - x * y in the low half of
//   each region. Digit row i leaves as o_dig[i], its DIG_W columns from column 2i - 2 (0 for
//   row 0), the only ones it can set: no constant column crosses the module boundary, so the
//   tree that takes the rows sees the zero columns (pip_imul_tree, parameter LIVE).
// Latency: combinational.
module pip_imul_booth #(
    parameter int unsigned ROWS  = 34,  // 32 digit rows, addend row, constant row
    parameter int unsigned DIG_W = 68   // columns of a digit row: negation bit, field
) (
    // Operands
    input  logic [    63:0]            i_x,        // multiplicand
    input  logic [    63:0]            i_y,        // multiplier (Booth recoded)
    input  logic [    63:0]            i_z,        // addend, one W-bit value per element
    // Controls
    input  logic [     1:0]            i_sew,      // log2 bytes of the element
    input  logic                       i_x_sgn,    // multiplicand elements are signed
    input  logic                       i_y_unsgn,  // multiplier elements are unsigned
    input  logic                       i_neg,      // negate the product
    // Digit rows: row i is columns [2i - 2, 2i - 2 + DIG_W) of the product frame (row 0: from 0)
    output logic [ROWS-3:0][DIG_W-1:0] o_dig,
    // Addend and correction row, constant row (whole product frame)
    output logic [     1:0][    127:0] o_rows
);

  localparam int unsigned NDIG = 32;  // radix-4 digits of a 64-bit multiplier
  localparam int unsigned FIELD_W = 66;  // row field: multiplicand bits, extension, sign
  localparam int unsigned PROD_W = 128;

  if (ROWS != NDIG + 2) begin : gen_rows_check
    $error("pip_imul_booth: ROWS must be %0d", NDIG + 2);
  end
  if (DIG_W != FIELD_W + 2) begin : gen_dig_check
    $error("pip_imul_booth: DIG_W must be %0d", FIELD_W + 2);
  end

  // First multiplicand bit of the element that digit i belongs to at element width 8 << s.
  function automatic int unsigned f_elem_lo(input int unsigned i, input int unsigned s);
    return ((2 * i) >> (3 + s)) << (3 + s);
  endfunction

  // Bits [lo, hi] set.
  function automatic logic [FIELD_W-1:0] f_span(input int unsigned lo, input int unsigned hi);
    logic [FIELD_W-1:0] m;
    for (int unsigned k = 0; k < FIELD_W; k++) m[k] = (k >= lo) && (k <= hi);
    return m;
  endfunction

  // Constant row per element width: for every row j of a region, -2^(2j + W + 1) modulo
  // 2^(2W), the weight that inverting the row's sign bit leaves (sign bit s at weight m:
  // -s * 2^m = !s * 2^m - 2^m).
  function automatic logic [3:0][PROD_W-1:0] f_sign_const();
    logic [3:0][PROD_W-1:0] k;
    logic [PROD_W-1:0] reg_val;
    logic [PROD_W-1:0] reg_mask;
    for (int unsigned s = 0; s < 4; s++) begin
      int unsigned w;
      w = 8 << s;
      reg_val = '0;
      reg_mask = (2 * w == PROD_W) ? '1 : ((PROD_W'(1) << (2 * w)) - 1);
      for (int unsigned j = 0; j < w / 2; j++) begin
        reg_val = (reg_val - (PROD_W'(1) << (2 * j + w + 1))) & reg_mask;
      end
      k[s] = '0;
      for (int unsigned e = 0; e < 64 / w; e++) k[s] = k[s] | (reg_val << (2 * w * e));
    end
    return k;
  endfunction

  localparam logic [3:0][PROD_W-1:0] SIGN_CONST = f_sign_const();

  // ---------------------------------------------------------------------------------------
  // Booth recoding: digit i = -2 y[2i+1] + y[2i] + y[2i-1], with y[2i-1] = 0 where the digit
  // starts an element (the lower element's bits do not reach it).
  // ---------------------------------------------------------------------------------------
  logic [    64:0] y_pad;  // y_pad[2i] = y[2i-1]
  logic [NDIG-1:0] dig_start;
  logic [NDIG-1:0] y_low;
  logic [NDIG-1:0] dig_one;  // |digit| = 1
  logic [NDIG-1:0] dig_two;  // |digit| = 2
  logic [NDIG-1:0] dig_neg;  // digit negative (after i_neg)

  assign y_pad = {i_y, 1'b0};

  always_comb begin
    for (int unsigned i = 0; i < NDIG; i++) begin
      case (i_sew)
        2'd0: dig_start[i] = (i & 3) == 0;
        2'd1: dig_start[i] = (i & 7) == 0;
        2'd2: dig_start[i] = (i & 15) == 0;
        default: dig_start[i] = (i == 0);
      endcase
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NDIG; i++) begin
      y_low[i]   = y_pad[2*i] & !dig_start[i];
      dig_one[i] = i_y[2*i] ^ y_low[i];
      dig_two[i] = (i_y[2*i+1] & !i_y[2*i] & !y_low[i]) | (!i_y[2*i+1] & i_y[2*i] & y_low[i]);
      dig_neg[i] = i_y[2*i+1] ^ i_neg;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Digit rows
  // ---------------------------------------------------------------------------------------
  // Field bit k of row i carries multiplicand column k: bits [lo, hi] are the value bits of
  // (digit * element) (bit hi is the element's extension bit), bit hi + 1 the inverted sign.
  for (genvar i = 0; i < NDIG; i++) begin : gen_dig
    logic [        3:0][FIELD_W-1:0] xm_s;  // masked multiplicand per element width
    logic [        3:0][FIELD_W-1:0] val_s;  // value bit positions per element width
    logic [        3:0][FIELD_W-1:0] sgn_s;  // sign bit position per element width
    logic [        3:0]              ext_s;  // extension bit of the digit's element
    logic [        3:0][  DIG_W-1:0] negc_s;  // negation bit in the next row's columns
    logic [FIELD_W-1:0]              xm;
    logic [FIELD_W-1:0]              sel;
    logic                            sgn;
    logic [  DIG_W-1:0]              negc;

    for (genvar s = 0; s < 4; s++) begin : gen_s
      localparam int unsigned W = 8 << s;
      localparam int unsigned LO = f_elem_lo(i, s);
      localparam int unsigned HI = LO + W;
      assign ext_s[s]  = i_x_sgn & i_x[HI-1];
      assign xm_s[s]   = FIELD_W'({ext_s[s], i_x[HI-1:LO]}) << LO;
      assign val_s[s]  = f_span(LO, HI);
      assign sgn_s[s]  = f_span(HI + 1, HI + 1);
      assign negc_s[s] = DIG_W'(1) << LO;  // column 2i + LO: row i + 1 starts at 2i
    end

    assign xm   = xm_s[i_sew];
    assign sel  = ({FIELD_W{dig_one[i]}} & xm) | ({FIELD_W{dig_two[i]}} & {xm[FIELD_W-2:0], 1'b0});
    assign sgn  = ((dig_one[i] | dig_two[i]) & ext_s[i_sew]) ^ dig_neg[i];
    assign negc = dig_neg[i] ? negc_s[i_sew] : '0;

    // The field is written straight into the output (no named copy of it, which synthesis
    // would buffer at the port); the negation bit of digit i - 1 sits below the field.
    if (i == 0) begin : gen_first
      assign o_dig[i] = {
        2'b00, ((sel ^ {FIELD_W{dig_neg[i]}}) & val_s[i_sew]) | ({FIELD_W{!sgn}} & sgn_s[i_sew])
      };
    end else begin : gen_next
      assign o_dig[i] = {((sel ^ {FIELD_W{dig_neg[i]}}) & val_s[i_sew]) |
                         ({FIELD_W{!sgn}} & sgn_s[i_sew]), 2'b00} | gen_dig[i-1].negc;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Addend and unsigned-multiplier correction row, constant row
  // ---------------------------------------------------------------------------------------
  logic [3:0][PROD_W-1:0] zc_s;

  for (genvar s = 0; s < 4; s++) begin : gen_zc
    localparam int unsigned W = 8 << s;
    for (genvar e = 0; e < 64 / W; e++) begin : gen_e
      assign zc_s[s][2*W*e+:W]   = i_z[W*e+:W];
      assign zc_s[s][2*W*e+W+:W] = i_x[W*e+:W] & {W{i_y_unsgn & i_y[W*e+W-1]}};
    end
  end

  assign o_rows[0] = zc_s[i_sew];
  assign o_rows[1] = SIGN_CONST[i_sew] | (PROD_W'(gen_dig[NDIG-1].negc) << (2 * (NDIG - 1)));

`ifndef SYNTHESIS
  // Booth select: a digit is 0, +-1 or +-2, never both magnitudes.
  always_comb begin
    for (int unsigned i = 0; i < NDIG; i++) begin
      a_digit_sel :
      assert (!(dig_one[i] && dig_two[i]))
      else $error("pip_imul_booth: digit %0d selects both 1x and 2x", i);
    end
  end

`endif

endmodule
