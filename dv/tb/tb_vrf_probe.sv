// tb_vrf_probe: bound into every pip_vrf_ctrl instance; copies the read requests and grants
// into a tb_vrf_probe_if and publishes it in tb_probe_pkg.
module tb_vrf_probe
  import pip_pkg::*;
(
    input logic          i_clk,
    input pip_vrf_rreq_t i_rreq[NRQ],
    input logic          o_rgnt[NRQ]
);
  tb_vrf_probe_if u_if (.clk(i_clk));

  for (genvar r = 0; r < NRQ; r++) begin : g_rq
    assign u_if.rreq[r] = i_rreq[r];
    assign u_if.rgnt[r] = o_rgnt[r];
  end

  initial tb_probe_pkg::g_vrf_vif = u_if;
endmodule : tb_vrf_probe

bind pip_vrf_ctrl tb_vrf_probe u_tb_vrf_probe (
    .i_clk (i_clk),
    .i_rreq(i_rreq),
    .o_rgnt(o_rgnt)
);
