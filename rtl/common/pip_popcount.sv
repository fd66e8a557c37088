// pip_popcount: number of one bits of i_data.
// Latency: combinational. Structure: the input is padded with zeros to a power of two and summed
//   by a balanced binary adder tree; level l adds pairs of l-bit counts into (l+1)-bit counts,
//   so the depth is log2(WIDTH) adds of growing width. Every level has its own count vector,
//   sized to that level (the simulator's build time grows with the size of a vector that is
//   assigned in many parts).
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

  if (WIDTH < 1) begin : gen_width_check
    $error("pip_popcount: WIDTH must be at least 1");
  end

  // Level l has PAD_W >> l nodes with an (l+1)-bit count each; level 0 is the input bits.
  for (genvar l = 0; l <= LEVELS; l++) begin : gen_level
    localparam int unsigned NODES = PAD_W >> l;
    logic [NODES-1:0][l:0] count;

    if (l == 0) begin : gen_leaf
      if (PAD_W > WIDTH) begin : gen_pad
        assign count = {{(PAD_W - WIDTH) {1'b0}}, i_data};
      end else begin : gen_no_pad
        assign count = i_data;
      end
    end else begin : gen_node
      for (genvar n = 0; n < NODES; n++) begin : gen_pair
        // Counts of level l-1 fit in l bits, their sum in l+1 bits.
        assign count[n] = (l + 1)'(gen_level[l-1].count[2*n]) +
            (l + 1)'(gen_level[l-1].count[2*n+1]);
      end
    end
  end

  assign o_count = CNT_W'(gen_level[LEVELS].count[0]);

endmodule
