// pip_fma_booth: radix-4 Booth partial products of an unsigned P x P significand product
// (the FMA specification, section "Pipeline").
// Function: the multiplier is recoded into NPP = P/2 + 1 digits in {-2, -1, 0, 1, 2}; row i is
//   digit i times the multiplicand at weight 4^i, in ones' complement with an inverted sign
//   bit on top ({~neg, value ^ neg}); the +1 that completes the two's complement of a negative
//   row i sits in row i+1 at bit 2i. With the constant that turns the inverted sign bits
//   into sign extension (minus the sum of 2^(2i + P + 1)), added by the tree (pip_fma_core,
//   SIGN_CONST), the rows sum to i_md * i_mr modulo 2^NP, NP = 2P + 2; the product is below
//   2^(2P). The top digit is never negative (the multiplier is unsigned and zero-extended),
//   so its +1 needs no row. Row i leaves the module as its DIG_W = P + 4 columns from column
//   2i - 2 (0 for row 0), the only ones it can set: no constant column crosses the module
//   boundary, so the tree sees the zero columns (pip_fma_csa, parameter LIVE).
// Latency: combinational.
module pip_fma_booth #(
    parameter  int unsigned P     = 53,
    localparam int unsigned NPP   = P / 2 + 1,  // Booth digits
    localparam int unsigned NP    = 2 * P + 2,  // product width
    localparam int unsigned DIG_W = P + 4       // columns of a row: +1 of the row below, value
) (
    // Operands
    input  logic [  P-1:0]            i_md,  // multiplicand
    input  logic [  P-1:0]            i_mr,  // multiplier (recoded)
    // Partial products: row i is columns [2i - 2, 2i - 2 + DIG_W) (row 0: [0, DIG_W))
    output logic [NPP-1:0][DIG_W-1:0] o_dig
);

  localparam int unsigned MR_W = 2 * NPP + 1;  // multiplier bits -1 .. 2*NPP - 1

  if (P < 2) begin : gen_param_check
    $error("pip_fma_booth: P must be at least 2");
  end

  // Lowest column of row i.
  function automatic int unsigned f_dig_off(input int unsigned i);
    return (i == 0) ? 0 : 2 * i - 2;
  endfunction

  logic [MR_W-1:0] mr_ext;
  logic [ NPP-1:0] neg;

  assign mr_ext = {{(MR_W - P - 1) {1'b0}}, i_mr, 1'b0};

  for (genvar i = 0; i < NPP; i++) begin : gen_row
    logic [2:0] digit;  // multiplier bits 2i+1, 2i, 2i-1
    logic       one;  // |digit| = 1
    logic       two;  // |digit| = 2
    logic [P:0] mag;
    logic [P:0] ppv;

    assign digit  = mr_ext[2*i+:3];
    assign one    = digit[0] ^ digit[1];
    assign two    = (digit[2] && !digit[1] && !digit[0]) || (!digit[2] && digit[1] && digit[0]);
    assign neg[i] = digit[2];
    assign mag    = ({1'b0, i_md} & {(P + 1) {one}}) | ({i_md, 1'b0} & {(P + 1) {two}});
    assign ppv    = mag ^ {(P + 1) {neg[i]}};

    if (i == 0) begin : gen_first
      assign o_dig[i] = DIG_W'({!neg[i], ppv});
    end else begin : gen_next
      assign o_dig[i] = {!neg[i], ppv, 1'b0, neg[i-1]};
    end
  end

  // The top digit's sign: multiplier bit 2*NPP - 1 is padding, so it is always zero.
  logic unused_top_neg;
  assign unused_top_neg = neg[NPP-1];

`ifndef SYNTHESIS
  // Immediate checks, true for any input: the rows sum to the product.
  // Sign-extension constant (the tree's K): each row's inverted sign bit ~neg at weight
  // 2^(2i + P + 1) stands for (1 - neg); subtracting 2^(2i + P + 1) per row leaves
  // -neg * 2^(2i + P + 1).
  logic [NP-1:0] chk_sum;
  always_comb begin
    chk_sum = '0;
    for (int unsigned i = 0; i < NPP; i++) begin
      chk_sum = chk_sum + (NP'(o_dig[i]) << f_dig_off(i)) - (NP'(1) << (2 * i + P + 1));
    end
    a_product :
    assert (chk_sum == NP'(i_md) * NP'(i_mr))
    else $error("pip_fma_booth: partial products do not sum to the product");
  end
`endif

endmodule
