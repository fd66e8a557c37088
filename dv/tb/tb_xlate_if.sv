// tb_xlate_if: the translation port of pip_top (VPU requests, host MMU responses).
interface tb_xlate_if
  import pip_pkg::*;
(
    input logic clk
);
  logic      xreq_valid;
  logic      xreq_ready;
  pip_xreq_t xreq;
  logic      xrsp_valid;
  pip_xrsp_t xrsp;
endinterface : tb_xlate_if
