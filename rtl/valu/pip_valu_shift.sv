// pip_valu_shift: partitioned shifter of the VALU lane (the VALU lane specification, section
// "Implementation notes").
// Function: element e of width W = 8 << i_sew of i_a shifted left (i_left) or right (logical, or
//   arithmetic with i_arith) by the low log2(W) bits of element e of i_sh. For right shifts by
//   sh > 0: o_guard[e] = a[sh-1], o_sticky[e] = (a[sh-2:0] != 0) (fixed-point rounding).
// Structure: one shifter per element width, selected by i_sew.
// Latency: combinational, one 64-bit shift.
module pip_valu_shift (
    // Operands
    input  logic [63:0] i_a,
    input  logic [63:0] i_sh,
    input  logic [ 1:0] i_sew,
    input  logic        i_left,
    input  logic        i_arith,
    // Result
    output logic [63:0] o_res,
    output logic [ 7:0] o_guard,
    output logic [ 7:0] o_sticky
);

  logic [3:0][63:0] res_s;
  logic [3:0][ 7:0] guard_s;
  logic [3:0][ 7:0] sticky_s;

  for (genvar s = 0; s < 4; s++) begin : gen_s
    localparam int unsigned W = 8 << s;
    localparam int unsigned N = 8 >> s;
    localparam int unsigned SHW = 3 + s;
    for (genvar e = 0; e < N; e++) begin : gen_e
      logic        [  W-1:0] ae;
      logic signed [  W-1:0] ae_s;
      logic        [SHW-1:0] sh;
      logic        [  W-1:0] lowm;
      logic        [  W-1:0] right;
      logic        [  W-1:0] right_a;
      assign ae               = i_a[e*W+:W];
      assign ae_s             = ae;
      assign sh               = i_sh[e*W+:SHW];
      assign right_a          = ae_s >>> sh;
      assign right            = i_arith ? right_a : (ae >> sh);
      assign res_s[s][e*W+:W] = i_left ? (ae << sh) : right;
      // Bits shifted out: lowm = bits below sh; its top bit is the guard bit.
      assign lowm             = ~({W{1'b1}} << sh);
      assign guard_s[s][e]    = |(ae & lowm & ~(lowm >> 1));
      assign sticky_s[s][e]   = |(ae & (lowm >> 1));
    end
    if (N < 8) begin : gen_pad
      assign guard_s[s][7:N]  = '0;
      assign sticky_s[s][7:N] = '0;
    end
  end

  // Only the low log2(W) bits of each shift-amount element are used (RISC-V "V" Vector
  // Extension 1.0, section 11.6).
  logic unused_sh;
  assign unused_sh = ^i_sh;

  assign o_res    = res_s[i_sew];
  assign o_guard  = guard_s[i_sew];
  assign o_sticky = sticky_s[i_sew];

endmodule
