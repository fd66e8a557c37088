// pip_valu_ext: element extension of the VALU lane (the VALU lane specification, section
// "Operands and element conventions").
// Function: i_r = 0 (or i_r > i_sew): o_d = i_d. Otherwise element e of width W = 8 << i_sew is
//   element e of width W >> i_r taken from i_d[(64 >> i_r) - 1 : 0], sign-extended when i_sgn,
//   else zero-extended (widening operands, vzext/vsext, narrowing shift amounts).
// Latency: combinational.
module pip_valu_ext (
    // Source
    input  logic [63:0] i_d,
    input  logic [ 1:0] i_sew,
    input  logic [ 1:0] i_r,
    input  logic        i_sgn,
    // Extended word
    output logic [63:0] o_d
);

  logic [3:0][3:0][63:0] ext;

  for (genvar s = 0; s < 4; s++) begin : gen_s
    for (genvar r = 0; r < 4; r++) begin : gen_r
      if ((r == 0) || (r > s)) begin : gen_pass
        assign ext[s][r] = i_d;
      end else begin : gen_ext
        localparam int unsigned W = 8 << s;
        localparam int unsigned WS = W >> r;
        for (genvar e = 0; e < (8 >> s); e++) begin : gen_e
          logic [WS-1:0] src;
          assign src               = i_d[e*WS+:WS];
          assign ext[s][r][e*W+:W] = {{(W - WS) {i_sgn & src[WS-1]}}, src};
        end
      end
    end
  end

  assign o_d = ext[i_sew][i_r];

endmodule
