// pip_lzc: leading-zero count (TRAILING = 0) or trailing-zero count (TRAILING = 1) with an
// all-zero flag.
// o_count: TRAILING = 0: zero bits above the most significant one; TRAILING = 1: zero bits below
//   the least significant one. i_data == 0 gives o_zero = 1 and o_count = 0.
// Latency: combinational. Structure: the input (bit-reversed for TRAILING = 1) is padded with
//   zeros at the low end to a power of two and counted by a binary tree of log2 levels; each
//   node selects the upper half's count when the upper half is non-zero.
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
    // Level l has PAD_W >> l nodes, each counting 2**l input bits with an l-bit count; node
    // arrays are sized for the widest level.
    logic [LEVELS:0][PAD_W-1:0]             zero;
    logic [LEVELS:0][PAD_W-1:0][LEVELS-1:0] count;

    for (genvar n = 0; n < PAD_W; n++) begin : gen_leaf
      assign zero[0][n]  = !data_pad[n];
      assign count[0][n] = '0;
    end

    for (genvar l = 1; l <= LEVELS; l++) begin : gen_level
      for (genvar n = 0; n < (PAD_W >> l); n++) begin : gen_node
        // Child 2n+1 is the upper (more significant) half: its count is used unless it is all
        // zero, in which case the lower half's count gets the upper half's 2**(l-1) zeros added
        // as the new top bit.
        logic hi_zero;
        assign hi_zero    = zero[l-1][2*n+1];
        assign zero[l][n] = hi_zero && zero[l-1][2*n];
        if (l == 1) begin : gen_first
          assign count[l][n] = LEVELS'(hi_zero);
        end else begin : gen_upper
          logic [l-2:0] sub_count;
          assign sub_count   = hi_zero ? count[l-1][2*n][l-2:0] : count[l-1][2*n+1][l-2:0];
          assign count[l][n] = LEVELS'({hi_zero, sub_count});
        end
      end
      for (genvar n = (PAD_W >> l); n < PAD_W; n++) begin : gen_unused_node
        assign zero[l][n]  = 1'b1;
        assign count[l][n] = '0;
      end
    end

    logic unused_nodes;
    assign unused_nodes = ^{zero[LEVELS][PAD_W-1:1], count[LEVELS][PAD_W-1:1]};

    assign o_zero = zero[LEVELS][0];
    assign o_count = o_zero ? '0 : CNT_W'(count[LEVELS][0]);
  end

endmodule
