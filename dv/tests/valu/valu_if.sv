// Signals of one pip_valu_lane, driven and sampled by valu_test.
interface valu_if (
    input logic clk
);
  logic                      rst_n;
  pip_valu_pkg::pip_fu_req_t req;
  pip_valu_pkg::pip_fu_rsp_t rsp;
endinterface
