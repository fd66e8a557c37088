// tb_bus_probe_if: the bus-error events that the LSU reports to the control block, for the
// scoreboard's bus-error checks. Instantiated by tb_bus_probe (bound into pip_ctrl).
interface tb_bus_probe_if
  import pip_pkg::*;
(
    input logic clk
);
  pip_buserr_t buserr;
endinterface : tb_bus_probe_if
