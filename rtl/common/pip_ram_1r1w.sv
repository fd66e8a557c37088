// pip_ram_1r1w: synchronous RAM wrapper with one read and one write port.
// Read: i_re/i_raddr in cycle t, the word is on o_rdata in cycle t+1 and held until the next
//   read. Write: i_we/i_waddr/i_wdata, a whole word at the rising edge.
// Read during write to the same address returns the old data; the new data is visible to reads
//   from the next cycle.
// Port owner, highest priority first: i_scan_en (no read, no write, o_rdata holds), i_mbist_en
//   (one MBIST access per cycle: a write when i_mbist_we is high, else a read; o_mbist_rdata is
//   o_rdata), else the functional ports.
// Implementation: up to FLOP_MAX_BITS bits the flop array pip_ram_flop (no reset, registered read
//   data); above that the ASAP7 1R1W register-file macros through pip_ram_macro_1r1w.
// i_rst_n clocks the assertions only; the array has no reset.
module pip_ram_1r1w #(
    parameter  int unsigned WORDS  = 16,
    parameter  int unsigned WIDTH  = 72,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    // Clock and reset (assertions only)
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Read port
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    // Write port
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    // Test: scan shift and MBIST
    input  logic              i_scan_en,
    input  logic              i_mbist_en,
    input  logic              i_mbist_we,
    input  logic [ADDR_W-1:0] i_mbist_addr,
    input  logic [ WIDTH-1:0] i_mbist_wdata,
    output logic [ WIDTH-1:0] o_mbist_rdata
);

  // Largest array the synthesis flow builds from flops.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned BITS = WORDS * WIDTH;

  if (WORDS < 2) begin : gen_words_check
    $error("pip_ram_1r1w: WORDS must be at least 2");
  end
  if (WIDTH < 1) begin : gen_width_check
    $error("pip_ram_1r1w: WIDTH must be at least 1");
  end

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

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
      raddr = i_mbist_addr;
      we    = i_mbist_we;
      waddr = i_mbist_addr;
      wdata = i_mbist_wdata;
    end else begin
      re    = i_re;
      raddr = i_raddr;
      we    = i_we;
      waddr = i_waddr;
      wdata = i_wdata;
    end
  end

  if (BITS <= FLOP_MAX_BITS) begin : gen_flops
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

  assign o_mbist_rdata = o_rdata;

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
