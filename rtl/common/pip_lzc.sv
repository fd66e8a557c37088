// pip_lzc: leading-zero count (TRAILING = 0) or trailing-zero count (TRAILING = 1) with an
// all-zero flag.
// o_count: TRAILING = 0: zero bits above the most significant one; TRAILING = 1: zero bits below
//   the least significant one. i_data == 0 gives o_zero = 1 and o_count = 0.
// Latency: combinational. Structure: the input (bit-reversed for TRAILING = 1) is padded with
//   zeros at the low end to a power of two and counted by a binary tree of log2 levels; each
//   node selects the upper half's count when the upper half is non-zero. Every level has its
//   own node vectors, sized to that level (the simulator's build time grows with the size of a
//   vector that is assigned in many parts).
module pip_lzc #(
    parameter  int unsigned WIDTH    = 64,
    parameter  bit          TRAILING = 1'b0,
    localparam int unsigned CNT_W    = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    // Data in
    input  logic [WIDTH-1:0] i_data,
    // Count out
    output logic [CNT_W-1:0] o_count,
    output logic             o_zero
);

  localparam int unsigned LEVELS = $clog2(WIDTH);
  localparam int unsigned PAD_W = 2 ** LEVELS;

  if (WIDTH < 1) begin : gen_width_check
    $error("pip_lzc: WIDTH must be at least 1");
  end

  logic [WIDTH-1:0] data_msb_first;
  logic [PAD_W-1:0] data_pad;

  // Trailing mode counts from bit 0: reverse so both modes count from the top.
  if (TRAILING) begin : gen_reverse
    always_comb begin
      for (int unsigned i = 0; i < WIDTH; i++) begin
        data_msb_first[i] = i_data[WIDTH-1-i];
      end
    end
  end else begin : gen_straight
    assign data_msb_first = i_data;
  end

  // Zero padding at the low end: a non-zero input has its first one within the top WIDTH bits.
  if (PAD_W > WIDTH) begin : gen_pad
    assign data_pad = {data_msb_first, {(PAD_W - WIDTH) {1'b0}}};
  end else begin : gen_no_pad
    assign data_pad = data_msb_first;
  end

  if (LEVELS == 0) begin : gen_single
    assign o_zero  = !data_pad[0];
    assign o_count = '0;
  end else begin : gen_tree
    // Level l has PAD_W >> l nodes, each covering 2**l input bits: an all-zero flag and, from
    // level 1, an l-bit count. Level 0 is the input bits.
    for (genvar l = 0; l <= LEVELS; l++) begin : gen_level
      localparam int unsigned NODES = PAD_W >> l;
      logic [NODES-1:0] zero;

      if (l == 0) begin : gen_leaf
        assign zero = ~data_pad;
      end else begin : gen_node
        // Child 2n+1 is the upper (more significant) half: its count is used unless it is all
        // zero, in which case the lower half's count gets the upper half's 2**(l-1) zeros
        // added as the new top bit.
        logic [NODES-1:0][l-1:0] count;
        for (genvar n = 0; n < NODES; n++) begin : gen_pair
          logic hi_zero;
          assign hi_zero = gen_level[l-1].zero[2*n+1];
          assign zero[n] = hi_zero && gen_level[l-1].zero[2*n];
          if (l == 1) begin : gen_first
            assign count[n] = hi_zero;
          end else begin : gen_upper
            assign count[n] = {
              hi_zero,
              hi_zero ? gen_level[l-1].gen_node.count[2*n] : gen_level[l-1].gen_node.count[2*n+1]
            };
          end
        end
      end
    end

    assign o_zero  = gen_level[LEVELS].zero[0];
    assign o_count = o_zero ? '0 : CNT_W'(gen_level[LEVELS].gen_node.count[0]);
  end

endmodule
