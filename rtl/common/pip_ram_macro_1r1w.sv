// pip_ram_macro_1r1w: maps a 1R1W RAM of WORDS x WIDTH onto the ASAP7 1R1W register-file macros;
// instantiated only by pip_ram_1r1w where pip_ram_pkg's policy chooses macros.
// Selection (pip_ram_pkg::ram_macro_select): among the macros with depth >= WORDS, the one whose
//   ceil(WIDTH / macro width) copies side by side take the least footprint area (first in table
//   order on a tie). No macro deep enough stops elaboration.
// Timing: read i_re/i_raddr in cycle t, data on o_rdata in t+1, held while no read; write
//   i_we/i_waddr/i_wdata at the edge. Same-address read during write returns the old data (the
//   kit does not specify it; the model implements it). Both macro clocks are i_clk, the per-bit
//   write mask is all ones, unused address and data bits are tied to zero.
// PIP_ASAP7_CELLS defined: the macro is instantiated by name (synthesis). Otherwise the
//   project's model pip_fakeregfile_model is instantiated with the macro's geometry.
module pip_ram_macro_1r1w
  import pip_ram_pkg::*;
#(
    parameter  int unsigned WORDS  = 128,
    parameter  int unsigned WIDTH  = 72,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    // Clock
    input  logic              i_clk,
    // Read port
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    // Write port
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  localparam int SEL = ram_macro_select(WORDS, WIDTH);
  localparam int unsigned M_DEPTH = (SEL >= 0) ? RAM_MACRO_DEPTH[SEL] : 2;
  localparam int unsigned M_WIDTH = (SEL >= 0) ? RAM_MACRO_WIDTH[SEL] : 1;
  localparam int unsigned M_ADDR_W = $clog2(M_DEPTH);
  localparam int unsigned TILES = (WIDTH + M_WIDTH - 1) / M_WIDTH;
  localparam int unsigned PAD_W = TILES * M_WIDTH;

  if (SEL < 0) begin : gen_no_macro
    $error("pip_ram_macro_1r1w: no ASAP7 1R1W macro holds WORDS=%0d x WIDTH=%0d", WORDS, WIDTH);
  end

  logic [M_ADDR_W-1:0] raddr_pad;
  logic [M_ADDR_W-1:0] waddr_pad;
  logic [   PAD_W-1:0] wdata_pad;
  logic [   PAD_W-1:0] rdata_pad;
  logic [ M_WIDTH-1:0] wmask;

  assign raddr_pad = M_ADDR_W'(i_raddr);
  assign waddr_pad = M_ADDR_W'(i_waddr);
  assign wdata_pad = PAD_W'(i_wdata);
  assign wmask     = '1;
  assign o_rdata   = rdata_pad[WIDTH-1:0];

  if (PAD_W > WIDTH) begin : gen_pad_unused
    logic unused_rdata_pad;
    assign unused_rdata_pad = ^rdata_pad[PAD_W-1:WIDTH];
  end

  for (genvar t = 0; t < TILES; t++) begin : gen_tile
    logic [M_WIDTH-1:0] wd;
    logic [M_WIDTH-1:0] rd;
    assign wd = wdata_pad[t*M_WIDTH+:M_WIDTH];
    assign rdata_pad[t*M_WIDTH+:M_WIDTH] = rd;
`ifdef PIP_ASAP7_CELLS
    case (SEL)
      0: begin : gen_m
        fakeregfile_32x46 u_ram (
            .rclk(i_clk),
            .wclk(i_clk),
            .ren_in(i_re),
            .wen_in(i_we),
            .raddr_in(raddr_pad),
            .waddr_in(waddr_pad),
            .wdata_in(wd),
            .wmask_in(wmask),
            .rdata_out(rd)
        );
      end
      1: begin : gen_m
        fakeregfile_64x64 u_ram (
            .rclk(i_clk),
            .wclk(i_clk),
            .ren_in(i_re),
            .wen_in(i_we),
            .raddr_in(raddr_pad),
            .waddr_in(waddr_pad),
            .wdata_in(wd),
            .wmask_in(wmask),
            .rdata_out(rd)
        );
      end
      default:
      begin : gen_m
        fakeregfile_128x64 u_ram (
            .rclk(i_clk),
            .wclk(i_clk),
            .ren_in(i_re),
            .wen_in(i_we),
            .raddr_in(raddr_pad),
            .waddr_in(waddr_pad),
            .wdata_in(wd),
            .wmask_in(wmask),
            .rdata_out(rd)
        );
      end
    endcase
`else
    pip_fakeregfile_model #(
        .WORD_DEPTH(M_DEPTH),
        .BITS      (M_WIDTH)
    ) u_ram (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_re),
        .wen_in   (i_we),
        .raddr_in (raddr_pad),
        .waddr_in (waddr_pad),
        .wdata_in (wd),
        .wmask_in (wmask),
        .rdata_out(rd)
    );
`endif
  end

endmodule
