// tb_unit_clk_probe: bound into every pip_cluster_lane; counts the rising edges of the lane's
// four cluster-unit clocks (unit_clk, the outputs of its pip_icg instances: FMA, FP
// miscellaneous, multiplier, divider in pip_cluster_pkg's CL_CG_* order) into
// tb_lane_clk_pkg. The lane index is read from the instance path (pip_top's generate loop
// g_lane[L]; tb_probe_pkg::lane_of_path); a probe that finds none counts nothing and is not
// registered, which the tests report.
module tb_unit_clk_probe (
    input logic [tb_lane_clk_pkg::NUNITS-1:0] i_unit_clk
);
  int lane = -1;

  initial begin
    lane = tb_probe_pkg::lane_of_path($sformatf("%m"), int'(tb_lane_clk_pkg::MAX_LANES));
    if (lane >= 0) tb_lane_clk_pkg::g_unit_probes++;
  end

  for (genvar u = 0; u < tb_lane_clk_pkg::NUNITS; u++) begin : g_unit
    always @(posedge i_unit_clk[u]) begin
      if (lane >= 0) begin
        tb_lane_clk_pkg::g_unit_edges[lane][u] <= tb_lane_clk_pkg::g_unit_edges[lane][u] + 1;
      end
    end
  end
endmodule : tb_unit_clk_probe

bind pip_cluster_lane tb_unit_clk_probe u_tb_unit_clk_probe (.i_unit_clk(unit_clk));
