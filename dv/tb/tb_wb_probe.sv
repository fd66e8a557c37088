// tb_wb_probe: bound into every pip_wb instance; copies the write channels, write progress
// and allocation broadcast into a tb_wb_probe_if and publishes it in tb_probe_pkg.
module tb_wb_probe
  import pip_pkg::*;
(
    input logic        i_clk,
    input pip_vrf_wr_t o_vrf_wr[NWCH],
    input pip_wprog_t  o_wprog [NWCH],
    input pip_alloc_t  i_alloc
);
  tb_wb_probe_if u_if (.clk(i_clk));

  for (genvar c = 0; c < NWCH; c++) begin : g_ch
    assign u_if.vrf_wr[c] = o_vrf_wr[c];
    assign u_if.wprog[c]  = o_wprog[c];
  end
  assign u_if.alloc = i_alloc;

  initial tb_probe_pkg::g_wb_vif = u_if;
endmodule : tb_wb_probe

bind pip_wb tb_wb_probe u_tb_wb_probe (
    .i_clk   (i_clk),
    .o_vrf_wr(o_vrf_wr),
    .o_wprog (o_wprog),
    .i_alloc (i_alloc)
);
