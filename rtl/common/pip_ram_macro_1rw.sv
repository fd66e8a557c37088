// pip_ram_macro_1rw: maps a one-port RAM of WORDS x WIDTH onto the ASAP7 one-port RAM macros;
// instantiated only by pip_ram_1rw for arrays above its flop limit.
// Selection: among the macros with depth >= WORDS, the one needing the fewest bits in total when
//   ceil(WIDTH / macro width) copies sit side by side (first in table order on a tie). No
//   macro deep enough stops elaboration.
// Timing: i_req/i_we/i_addr/i_wdata in cycle t, read data (read-first) on o_rdata in t+1, held
//   while no access. Unused address bits are tied to zero, unused data bits to zero.
// PIP_ASAP7_CELLS defined: the macro is instantiated by name (synthesis). Otherwise the
//   project's model pip_fakeram_model is instantiated with the macro's geometry.
module pip_ram_macro_1rw #(
    parameter  int unsigned WORDS  = 512,
    parameter  int unsigned WIDTH  = 72,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    // Clock
    input  logic              i_clk,
    // Access port
    input  logic              i_req,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // ASAP7 one-port macros of the OpenROAD flow platform: depth and width.
  localparam int unsigned NUM_MACROS = 15;
  localparam int unsigned MACRO_DEPTH[NUM_MACROS] = '{
      64,
      64,
      64,
      64,
      128,
      256,
      256,
      256,
      2048,
      32,
      64,
      64,
      256,
      256,
      512
  };
  localparam int unsigned MACRO_WIDTH[NUM_MACROS] = '{
      21,
      25,
      28,
      256,
      64,
      32,
      34,
      256,
      39,
      46,
      20,
      22,
      64,
      128,
      8
  };

  // Index of the chosen macro, or -1 when none is deep enough.
  function automatic int select_macro();
    int unsigned best_bits;
    int unsigned bits;
    int          best;
    best      = -1;
    best_bits = '1;
    for (int m = 0; m < NUM_MACROS; m++) begin
      if (MACRO_DEPTH[m] >= WORDS) begin
        bits = ((WIDTH + MACRO_WIDTH[m] - 1) / MACRO_WIDTH[m]) * MACRO_DEPTH[m] * MACRO_WIDTH[m];
        if (bits < best_bits) begin
          best      = m;
          best_bits = bits;
        end
      end
    end
    return best;
  endfunction

  localparam int SEL = select_macro();
  localparam int unsigned M_DEPTH = (SEL >= 0) ? MACRO_DEPTH[SEL] : 2;
  localparam int unsigned M_WIDTH = (SEL >= 0) ? MACRO_WIDTH[SEL] : 1;
  localparam int unsigned M_ADDR_W = $clog2(M_DEPTH);
  localparam int unsigned TILES = (WIDTH + M_WIDTH - 1) / M_WIDTH;
  localparam int unsigned PAD_W = TILES * M_WIDTH;

  if (SEL < 0) begin : gen_no_macro
    $error("pip_ram_macro_1rw: no ASAP7 one-port macro holds WORDS=%0d x WIDTH=%0d", WORDS, WIDTH);
  end

  logic [M_ADDR_W-1:0] addr_pad;
  logic [   PAD_W-1:0] wdata_pad;
  logic [   PAD_W-1:0] rdata_pad;

  assign addr_pad  = M_ADDR_W'(i_addr);
  assign wdata_pad = PAD_W'(i_wdata);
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
        fakeram7_64x21 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      1: begin : gen_m
        fakeram7_64x25 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      2: begin : gen_m
        fakeram7_64x28 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      3: begin : gen_m
        fakeram7_64x256 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      4: begin : gen_m
        fakeram7_128x64 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      5: begin : gen_m
        fakeram7_256x32 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      6: begin : gen_m
        fakeram7_256x34 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      7: begin : gen_m
        fakeram7_256x256 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      8: begin : gen_m
        fakeram7_2048x39 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      9: begin : gen_m
        fakeram_32x46 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      10: begin : gen_m
        fakeram_64x20 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      11: begin : gen_m
        fakeram_64x22 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      12: begin : gen_m
        fakeram_256x64 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      13: begin : gen_m
        fakeram_256x128 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
      default:
      begin : gen_m
        fakeram_512x8 u_ram (
            .clk(i_clk),
            .ce_in(i_req),
            .we_in(i_we),
            .addr_in(addr_pad),
            .wd_in(wd),
            .rd_out(rd)
        );
      end
    endcase
`else
    pip_fakeram_model #(
        .WORD_DEPTH(M_DEPTH),
        .BITS      (M_WIDTH)
    ) u_ram (
        .clk    (i_clk),
        .ce_in  (i_req),
        .we_in  (i_we),
        .addr_in(addr_pad),
        .wd_in  (wd),
        .rd_out (rd)
    );
`endif
  end

endmodule
