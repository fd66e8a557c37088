// pip_fakeregfile_model: behavioural simulation model of the ASAP7 platform's 1R1W fakeregfile
// macros (the kit ships none usable). Port names follow the macro so the instance is the same.
// Function: synchronous RAM of WORD_DEPTH words of BITS bits, one read and one write port, with a
//   per-bit write mask.
// Timing: at a rising edge of wclk with wen_in high, bits of wdata_in whose wmask_in bit is set
//   are written at waddr_in. At a rising edge of rclk with ren_in high, the word at raddr_in is
//   read onto rdata_out; a read of the address written at the same edge returns the old data.
//   With ren_in low rdata_out holds. Contents start unknown.
// Simulation only: with PIP_ASAP7_CELLS defined the macro itself is instantiated instead.
module pip_fakeregfile_model #(
    parameter  int unsigned WORD_DEPTH = 64,
    parameter  int unsigned BITS       = 64,
    localparam int unsigned ADDR_WIDTH = $clog2(WORD_DEPTH)
) (
    // Clocks
    input  logic                  rclk,
    input  logic                  wclk,
    // Read port
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [      BITS-1:0] rdata_out,
    // Write port
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [      BITS-1:0] wdata_in,
    input  logic [      BITS-1:0] wmask_in
);

  if (WORD_DEPTH < 2) begin : gen_depth_check
    $error("pip_fakeregfile_model: WORD_DEPTH must be at least 2");
  end

  logic [BITS-1:0] mem_r[WORD_DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end
  end

endmodule
