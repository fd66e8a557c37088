// pip_popcount: number of one bits of i_data.
// Latency: combinational. Structure: the input is padded with zeros to a power of two and summed
//   by a balanced binary adder tree; level l adds pairs of (l)-bit counts into (l+1)-bit counts,
//   so the depth is log2(WIDTH) adds of growing width.
module pip_popcount #(
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned CNT_W = $clog2(WIDTH + 1)
) (
    // Data in
    input  logic [WIDTH-1:0] i_data,
    // Count out
    output logic [CNT_W-1:0] o_count
);

  localparam int unsigned LEVELS = $clog2(WIDTH);
  localparam int unsigned PAD_W = 2 ** LEVELS;
  // Width of a node count at the top level; lower levels use the low bits.
  localparam int unsigned NODE_W = LEVELS + 1;

  if (WIDTH < 1) begin : gen_width_check
    $error("pip_popcount: WIDTH must be at least 1");
  end

  logic [LEVELS:0][PAD_W-1:0][NODE_W-1:0] count;

  for (genvar n = 0; n < PAD_W; n++) begin : gen_leaf
    if (n < WIDTH) begin : gen_bit
      assign count[0][n] = NODE_W'(i_data[n]);
    end else begin : gen_pad
      assign count[0][n] = '0;
    end
  end

  for (genvar l = 1; l <= LEVELS; l++) begin : gen_level
    for (genvar n = 0; n < (PAD_W >> l); n++) begin : gen_node
      // Counts of level l-1 fit in l bits, their sum in l+1 bits.
      assign count[l][n] = NODE_W'(count[l-1][2*n][l-1:0]) + NODE_W'(count[l-1][2*n+1][l-1:0]);
    end
    for (genvar n = (PAD_W >> l); n < PAD_W; n++) begin : gen_unused_node
      assign count[l][n] = '0;
    end
  end

  if (PAD_W > 1) begin : gen_unused
    logic unused_nodes;
    assign unused_nodes = ^count[LEVELS][PAD_W-1:1];
  end

  assign o_count = CNT_W'(count[LEVELS][0]);

endmodule
