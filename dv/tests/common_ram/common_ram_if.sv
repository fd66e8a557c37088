// Signals of one RAM wrapper instance, driven and sampled by common_ram_test. A pip_ram_1r1w
// uses re/raddr/we/waddr; a pip_ram_1rw uses req/we/addr.
interface common_ram_if #(
    parameter int unsigned ADDR_W = 4,
    parameter int unsigned WIDTH  = 72
) (
    input logic clk
);
  logic              rst_n;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic              req;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic              scan_en;
  logic              mbist_en;
  logic              mbist_we;
  logic [ADDR_W-1:0] mbist_addr;
  logic [ WIDTH-1:0] mbist_wdata;
  logic [ WIDTH-1:0] mbist_rdata;
endinterface
