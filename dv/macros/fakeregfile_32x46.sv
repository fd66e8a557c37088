// fakeregfile_32x46: simulation model of the ASAP7 platform's 1R1W register-file macro of the same
// name (32 words of 46 bits), for gate-level simulation of a netlist that instantiates the macro
// (make smoke NETLIST=...). Module and port names are the macro's (the netlist instantiates it
// by name), so they do not follow the project's prefix and port naming.
// Function and timing: the project's model pip_fakeregfile_model with the macro's geometry, the
//   model that pip_ram_macro_1r1w instantiates in RTL simulation: at a rising edge of wclk with
//   wen_in high the bits of wdata_in set in wmask_in are written at waddr_in; at a rising edge
//   of rclk with ren_in high the word at raddr_in is on rdata_out from the next cycle (old data
//   when written at the same edge), and rdata_out holds while ren_in is low.
// Simulation only: never in a synthesis or RTL file list, where the name is the macro's.
module fakeregfile_32x46 #(
    localparam int unsigned WORD_DEPTH = 32,
    localparam int unsigned BITS       = 46,
    localparam int unsigned ADDR_WIDTH = 5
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

  pip_fakeregfile_model #(
      .WORD_DEPTH(WORD_DEPTH),
      .BITS      (BITS)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
