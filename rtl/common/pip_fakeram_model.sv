// pip_fakeram_model: behavioural simulation model of the ASAP7 platform's one-port fakeram
// macros (the kit ships none usable). Port names follow the macro so the instance is the same.
// Function: synchronous one-port RAM of WORD_DEPTH words of BITS bits, no write mask.
// Timing: at a rising edge with ce_in high, the word at addr_in is read onto rd_out
//   (read-first: a write returns the old data) and, when we_in is high, wd_in is written.
//   With ce_in low rd_out holds. Contents start unknown.
// Simulation only: with PIP_ASAP7_CELLS defined the macro itself is instantiated instead.
module pip_fakeram_model #(
    parameter  int unsigned WORD_DEPTH = 64,
    parameter  int unsigned BITS       = 32,
    localparam int unsigned ADDR_WIDTH = $clog2(WORD_DEPTH)
) (
    // Clock
    input  logic                  clk,
    // Access port
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [      BITS-1:0] wd_in,
    output logic [      BITS-1:0] rd_out
);

  if (WORD_DEPTH < 2) begin : gen_depth_check
    $error("pip_fakeram_model: WORD_DEPTH must be at least 2");
  end

  logic [BITS-1:0] mem_r[WORD_DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem_r[addr_in];
    end
  end

endmodule
