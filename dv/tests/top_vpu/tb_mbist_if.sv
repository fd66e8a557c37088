// tb_mbist_if: the top-level DFT inputs (doc/integration.rst, "Ports", "DFT"): the MBIST port
// and the scan enable, held idle (all zero) until a test drives them; test_mbist and
// test_scan drive them after each rising edge of clk.
interface tb_mbist_if (
    input logic clk
);
  import pip_pkg::*;

  logic               scan_en = 1'b0;
  logic               en = 1'b0;
  logic [        7:0] sel = 8'd0;
  logic               we = 1'b0;
  logic [        7:0] addr = 8'd0;
  logic [MBIST_W-1:0] wdata = '0;
  logic [MBIST_W-1:0] rdata;
endinterface : tb_mbist_if
