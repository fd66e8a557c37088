// pip_ram_flop: flop array with one write and one read port, the storage of the RAM wrappers
// pip_ram_1r1w and pip_ram_1rw up to their flop limit (the one-port wrapper drives both ports
// with its one address).
// Write: i_we/i_waddr/i_wdata, a whole word at the rising edge; a write at or above WORDS
//   changes no word (no alias onto a real word when WORDS is not a power of two).
// Read: i_re/i_raddr in cycle t, the word is on o_rdata in cycle t+1 and held until the next
//   read. A read in the cycle of a write to its address returns the old word.
// No reset: the array and the read data register are datapath state; the wrappers own port
// arbitration, parameter checks and assertions.
module pip_ram_flop #(
    parameter  int unsigned WORDS  = 16,
    parameter  int unsigned WIDTH  = 72,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    // Clock
    input  logic              i_clk,
    // Write port
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    // Read port
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  if (WORDS < 2) begin : gen_words_check
    $error("pip_ram_flop: WORDS must be at least 2");
  end
  if (WIDTH < 1) begin : gen_width_check
    $error("pip_ram_flop: WIDTH must be at least 1");
  end

  logic [WIDTH-1:0] mem_r    [WORDS];
  logic [WIDTH-1:0] rdata_r;
  logic             waddr_ok;

  assign waddr_ok = (32'(i_waddr) < WORDS);

  always_ff @(posedge i_clk) begin
    if (i_we && waddr_ok) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  // Nonblocking update: a read in the cycle of a write to its address returns the old word.
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

endmodule : pip_ram_flop
