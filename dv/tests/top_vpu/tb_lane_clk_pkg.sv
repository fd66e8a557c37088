// tb_lane_clk_pkg: rising edges of each lane's gated clock and of its four cluster-unit clocks
// since time 0, counted by the tb_lane_clk_probe instances bound into pip_lane and the
// tb_unit_clk_probe instances bound into pip_cluster_lane (index: the lane's position in
// pip_top's g_lane generate loop). The top-level tests compare them with the cycle count.
package tb_lane_clk_pkg;
  localparam int unsigned MAX_LANES = 8;
  localparam int unsigned NUNITS = 4;  // FMA, FP miscellaneous, multiplier, divider

  // Each probe writes only the element of its own lane, on its own lane clock: the linter
  // sees one array written under several clocks.
  /* verilator lint_off MULTIDRIVEN */
  longint unsigned g_edges[MAX_LANES];
  longint unsigned g_unit_edges[MAX_LANES][NUNITS];
  /* verilator lint_on MULTIDRIVEN */
  int unsigned g_probes;  // lane probes that found their lane index
  int unsigned g_unit_probes;  // unit probes that found their lane index
endpackage : tb_lane_clk_pkg
