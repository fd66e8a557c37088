// pip_ram_1r1w: synchronous RAM wrapper with one read and one write port.
// Read: i_re/i_raddr in cycle t, the word is on o_rdata in cycle t+1 and held until the next
//   read. Write: i_we/i_waddr/i_wdata, a whole word at the rising edge.
// Read during write to the same address returns the old data; the new data is visible to reads
//   from the next cycle.
// Port owner, highest priority first: i_scan_en (no read, no write, o_rdata holds), i_mbist_en
//   (one MBIST access per cycle: a write when i_mbist_we is high, else a read), else the
//   functional ports. MBIST words are MBIST_W bits: a write stores i_mbist_wdata repeated over
//   the word, a read returns the MBIST_W-bit slice of o_rdata that the address bits above the
//   row select (MBIST_W = WIDTH: one slice, o_mbist_rdata is o_rdata).
// Implementation (pip_ram_pkg::ram_use_macro): the flop array pip_ram_flop (no reset,
//   registered read data) or the ASAP7 1R1W register-file macros through pip_ram_macro_1r1w.
// i_rst_n resets the MBIST slice select and clocks the assertions; the array has no reset.
module pip_ram_1r1w
  import pip_ram_pkg::*;
#(
    parameter  int unsigned WORDS    = 16,
    parameter  int unsigned WIDTH    = 72,
    parameter  int unsigned MBIST_W  = WIDTH,
    localparam int unsigned ADDR_W   = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int unsigned SLICES   = (WIDTH + MBIST_W - 1) / MBIST_W,
    localparam int unsigned SLICE_W  = (SLICES > 1) ? $clog2(SLICES) : 0,
    localparam int unsigned MBIST_AW = ADDR_W + SLICE_W
) (
    // Clock and reset (MBIST slice select and assertions)
    input  logic                i_clk,
    input  logic                i_rst_n,
    // Read port
    input  logic                i_re,
    input  logic [  ADDR_W-1:0] i_raddr,
    output logic [   WIDTH-1:0] o_rdata,
    // Write port
    input  logic                i_we,
    input  logic [  ADDR_W-1:0] i_waddr,
    input  logic [   WIDTH-1:0] i_wdata,
    // Test: scan shift and MBIST
    input  logic                i_scan_en,
    input  logic                i_mbist_en,
    input  logic                i_mbist_we,
    input  logic [MBIST_AW-1:0] i_mbist_addr,
    input  logic [ MBIST_W-1:0] i_mbist_wdata,
    output logic [ MBIST_W-1:0] o_mbist_rdata
);

  localparam bit USE_MACRO = ram_use_macro(WORDS, WIDTH);
  localparam int unsigned PAD_W = SLICES * MBIST_W;

  if (WORDS < 2) begin : gen_words_check
    $error("pip_ram_1r1w: WORDS must be at least 2");
  end
  if (WIDTH < 1) begin : gen_width_check
    $error("pip_ram_1r1w: WIDTH must be at least 1");
  end
  if (MBIST_W < 1 || MBIST_W > WIDTH) begin : gen_mbist_w_check
    $error("pip_ram_1r1w: MBIST_W must be 1 .. WIDTH");
  end

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] mbist_word;
  logic [ PAD_W-1:0] rdata_pad;

  // MBIST write data: the MBIST word repeated over the RAM word.
  assign mbist_word = WIDTH'({SLICES{i_mbist_wdata}});

  // Port ownership: scan shift blocks every access, MBIST overrides the functional ports.
  always_comb begin
    if (i_scan_en) begin
      re    = 1'b0;
      raddr = i_raddr;
      we    = 1'b0;
      waddr = i_waddr;
      wdata = i_wdata;
    end else if (i_mbist_en) begin
      re    = !i_mbist_we;
      raddr = i_mbist_addr[ADDR_W-1:0];
      we    = i_mbist_we;
      waddr = i_mbist_addr[ADDR_W-1:0];
      wdata = mbist_word;
    end else begin
      re    = i_re;
      raddr = i_raddr;
      we    = i_we;
      waddr = i_waddr;
      wdata = i_wdata;
    end
  end

  if (!USE_MACRO) begin : gen_flops
    pip_ram_flop #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_flops (
        .i_clk  (i_clk),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(o_rdata)
    );
  end else begin : gen_macro
    pip_ram_macro_1r1w #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_macro (
        .i_clk  (i_clk),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(o_rdata),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata)
    );
  end

  // MBIST read data: the slice chosen by the address of the last MBIST read.
  assign rdata_pad = PAD_W'(o_rdata);
  if (SLICES > 1) begin : gen_mbist_slice
    logic [SLICE_W-1:0] slice_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slice_r <= '0;
      end else if (!i_scan_en && i_mbist_en && !i_mbist_we) begin
        slice_r <= i_mbist_addr[ADDR_W+:SLICE_W];
      end
    end
    assign o_mbist_rdata = rdata_pad[slice_r*MBIST_W+:MBIST_W];
  end else begin : gen_mbist_word
    assign o_mbist_rdata = rdata_pad;
  end

`ifndef SYNTHESIS
  a_raddr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) re |-> (32'(raddr) < WORDS))
  else $error("pip_ram_1r1w: read address out of range");
  a_waddr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) we |-> (32'(waddr) < WORDS))
  else $error("pip_ram_1r1w: write address out of range");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_scan_en, i_mbist_en, re, we}
  ))
  else $error("pip_ram_1r1w: enable unknown");
`endif

endmodule
