// tb_lane_clk_probe: bound into every pip_lane; counts the rising edges of the lane's gated
// clock (clk_lane, the output of the lane's pip_icg) into tb_lane_clk_pkg. The lane index is
// read from the instance path (pip_top's generate loop g_lane[L]); a probe that finds none
// counts nothing and is not registered, which the tests report.
module tb_lane_clk_probe (
    input logic i_clk_lane
);
  int lane = -1;

  initial begin
    automatic string path = $sformatf("%m");
    automatic string key = "g_lane[";
    for (int i = 0; i + key.len() < path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) == key) begin
        automatic int v = 0;
        automatic int j = i + key.len();
        while (j < path.len() && path[j] >= "0" && path[j] <= "9") begin
          v = v * 10 + int'(path[j]) - int'("0");
          j++;
        end
        if (j < path.len() && path[j] == "]" && v < int'(tb_lane_clk_pkg::MAX_LANES)) lane = v;
        break;
      end
    end
    if (lane >= 0) tb_lane_clk_pkg::g_probes++;
  end

  always @(posedge i_clk_lane) begin
    if (lane >= 0) tb_lane_clk_pkg::g_edges[lane] <= tb_lane_clk_pkg::g_edges[lane] + 1;
  end
endmodule : tb_lane_clk_probe

bind pip_lane tb_lane_clk_probe u_tb_lane_clk_probe (.i_clk_lane(clk_lane));
