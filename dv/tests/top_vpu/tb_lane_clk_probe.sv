// tb_lane_clk_probe: bound into every pip_lane; counts the rising edges of the lane's gated
// clock (clk_lane, the output of the lane's pip_icg) into tb_lane_clk_pkg. The lane index is
// read from the instance path (pip_top's generate loop g_lane[L]; tb_probe_pkg::lane_of_path);
// a probe that finds none counts nothing and is not registered, which the tests report.
module tb_lane_clk_probe (
    input logic i_clk_lane
);
  int lane = -1;

  initial begin
    lane = tb_probe_pkg::lane_of_path($sformatf("%m"), int'(tb_lane_clk_pkg::MAX_LANES));
    if (lane >= 0) tb_lane_clk_pkg::g_probes++;
  end

  always @(posedge i_clk_lane) begin
    if (lane >= 0) tb_lane_clk_pkg::g_edges[lane] <= tb_lane_clk_pkg::g_edges[lane] + 1;
  end
endmodule : tb_lane_clk_probe

bind pip_lane tb_lane_clk_probe u_tb_lane_clk_probe (.i_clk_lane(clk_lane));
