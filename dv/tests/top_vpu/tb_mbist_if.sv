// tb_mbist_if: the top-level MBIST port (doc/integration.rst, "Ports"), held idle (all zero)
// until a test drives it; test_mbist drives it after each rising edge of clk.
interface tb_mbist_if (
    input logic clk
);
  import pip_pkg::*;

  logic               en = 1'b0;
  logic [        7:0] sel = 8'd0;
  logic               we = 1'b0;
  logic [        7:0] addr = 8'd0;
  logic [MBIST_W-1:0] wdata = '0;
  logic [MBIST_W-1:0] rdata;
endinterface : tb_mbist_if
