// Signals of one pip_ram_1r1w instance with an MBIST word narrower than the RAM word
// (MBIST_W < WIDTH), driven and sampled by common_ram_slice_test.
interface common_ram_slice_if #(
    parameter int unsigned ADDR_W   = 4,
    parameter int unsigned WIDTH    = 72,
    parameter int unsigned MBIST_AW = 6,
    parameter int unsigned MBIST_W  = 32
) (
    input logic clk
);
  logic                rst_n;
  logic                re;
  logic [  ADDR_W-1:0] raddr;
  logic                we;
  logic [  ADDR_W-1:0] waddr;
  logic [   WIDTH-1:0] wdata;
  logic [   WIDTH-1:0] rdata;
  logic                scan_en;
  logic                mbist_en;
  logic                mbist_we;
  logic [MBIST_AW-1:0] mbist_addr;
  logic [ MBIST_W-1:0] mbist_wdata;
  logic [ MBIST_W-1:0] mbist_rdata;
endinterface
