// pip_valu_padd: partitioned 64-bit adder of the VALU lane (the VALU lane specification, section
// "Implementation notes").
// Function: o_sum = i_x + i_y per element, elements given by the bytes that start them
//   (i_start, bit 0 always set), each with its own carry-in (i_cin at the element's first byte).
//   One 73-bit addition over eight 9-bit slices: the gap bit below byte i is (1, 0) inside an
//   element (carry passes), (c, c) at an element start (carry-in c, lower carry stopped); its
//   sum bit is the carry-out of byte i-1.
// o_cout[i]: carry-out of byte i (meaningful at the top byte of an element).
// Latency: combinational, one 64-bit add.
module pip_valu_padd (
    // Operands
    input  logic [63:0] i_x,
    input  logic [63:0] i_y,
    // Element partition and carry-in per element start byte
    input  logic [ 7:0] i_start,
    input  logic [ 7:0] i_cin,
    // Result
    output logic [63:0] o_sum,
    output logic [ 7:0] o_cout
);

  logic [72:0] xe;
  logic [72:0] ye;
  logic [72:0] se;

  for (genvar i = 0; i < 8; i++) begin : gen_slice
    assign xe[9*i]       = i_start[i] ? i_cin[i] : 1'b1;
    assign ye[9*i]       = i_start[i] ? i_cin[i] : 1'b0;
    assign xe[9*i+1+:8]  = i_x[8*i+:8];
    assign ye[9*i+1+:8]  = i_y[8*i+:8];
    assign o_sum[8*i+:8] = se[9*i+1+:8];
  end
  assign xe[72] = 1'b0;
  assign ye[72] = 1'b0;
  assign se     = xe + ye;

  // Carry-out of byte i: the gap sum of byte i+1 (inverted where the carry passed through).
  for (genvar i = 0; i < 7; i++) begin : gen_cout
    assign o_cout[i] = i_start[i+1] ? se[9*(i+1)] : !se[9*(i+1)];
  end
  assign o_cout[7] = se[72];

  // The gap bit below byte 0 has no lower element.
  logic unused_gap;
  assign unused_gap = se[0];

endmodule
