// tb_bus_probe: bound into every pip_ctrl instance; copies the bus-error event input into a
// tb_bus_probe_if and publishes it in tb_probe_pkg.
module tb_bus_probe
  import pip_pkg::*;
(
    input logic        i_clk,
    input pip_buserr_t i_buserr
);
  tb_bus_probe_if u_if (.clk(i_clk));

  assign u_if.buserr = i_buserr;

  initial tb_probe_pkg::g_bus_vif = u_if;
endmodule : tb_bus_probe

bind pip_ctrl tb_bus_probe u_tb_bus_probe (
    .i_clk   (i_clk),
    .i_buserr(i_buserr)
);
