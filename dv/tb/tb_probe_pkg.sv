// tb_probe_pkg: virtual interfaces of the probes bound into pip_top's units. Each bound probe
// module writes its handle here at time 0; the environment reads them after time 0. Also the
// lane index of a probe bound inside a lane (lane_of_path), for the clock probes.
package tb_probe_pkg;
  virtual tb_wb_probe_if g_wb_vif;
  virtual tb_vrf_probe_if g_vrf_vif;
  virtual tb_bus_probe_if g_bus_vif;

  // Lane index L of an instance path inside pip_top's generate loop g_lane[L]; -1 when the path
  // holds none or L is not below max_lanes.
  function automatic int lane_of_path(string path, int max_lanes);
    string key = "g_lane[";
    for (int i = 0; i + key.len() < path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) == key) begin
        int v = 0;
        int j = i + key.len();
        while (j < path.len() && path[j] >= "0" && path[j] <= "9") begin
          v = v * 10 + int'(path[j]) - int'("0");
          j++;
        end
        return (j < path.len() && path[j] == "]" && v < max_lanes) ? v : -1;
      end
    end
    return -1;
  endfunction
endpackage : tb_probe_pkg
