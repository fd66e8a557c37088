// pip_ram_1rw: synchronous RAM wrapper with one shared read/write port.
// Access: i_req with i_we (1 write, 0 read), i_addr, i_wdata. Every access reads: the word at
//   i_addr before the access is on o_rdata in the next cycle (read-first, so a write returns the
//   old data) and held until the next access.
// Port owner, highest priority first: i_scan_en (no access, o_rdata holds), i_mbist_en (one
//   MBIST access per cycle: a write when i_mbist_we is high, else a read; o_mbist_rdata is
//   o_rdata), else the functional port.
// Implementation: up to FLOP_MAX_BITS bits the flop array pip_ram_flop (no reset, registered read
//   data); above that the ASAP7 one-port RAM macros through pip_ram_macro_1rw.
// i_rst_n clocks the assertions only; the array has no reset.
module pip_ram_1rw #(
    parameter  int unsigned WORDS  = 16,
    parameter  int unsigned WIDTH  = 72,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    // Clock and reset (assertions only)
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Functional port
    input  logic              i_req,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata,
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
    $error("pip_ram_1rw: WORDS must be at least 2");
  end
  if (WIDTH < 1) begin : gen_width_check
    $error("pip_ram_1rw: WIDTH must be at least 1");
  end

  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;

  // Port ownership: scan shift blocks every access, MBIST overrides the functional port.
  always_comb begin
    if (i_scan_en) begin
      req   = 1'b0;
      we    = 1'b0;
      addr  = i_addr;
      wdata = i_wdata;
    end else if (i_mbist_en) begin
      req   = 1'b1;
      we    = i_mbist_we;
      addr  = i_mbist_addr;
      wdata = i_mbist_wdata;
    end else begin
      req   = i_req;
      we    = i_req && i_we;
      addr  = i_addr;
      wdata = i_wdata;
    end
  end

  if (BITS <= FLOP_MAX_BITS) begin : gen_flops
    // Every access reads its address; a write access returns the old word (read-first).
    pip_ram_flop #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_flops (
        .i_clk  (i_clk),
        .i_we   (we),
        .i_waddr(addr),
        .i_wdata(wdata),
        .i_re   (req),
        .i_raddr(addr),
        .o_rdata(o_rdata)
    );
  end else begin : gen_macro
    pip_ram_macro_1rw #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_macro (
        .i_clk  (i_clk),
        .i_req  (req),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(o_rdata)
    );
  end

  assign o_mbist_rdata = o_rdata;

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req |-> (32'(addr) < WORDS))
  else $error("pip_ram_1rw: address out of range");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_scan_en, i_mbist_en, req, we}
  ))
  else $error("pip_ram_1rw: enable unknown");
`endif

endmodule
