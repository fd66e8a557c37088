// tb_lane_clk_pkg: rising edges of each lane's gated clock since time 0, counted by the
// tb_lane_clk_probe instances bound into pip_lane (index: the lane's position in pip_top's
// g_lane generate loop). The top-level tests compare them with the cycle count.
package tb_lane_clk_pkg;
  localparam int unsigned MAX_LANES = 8;

  // Each probe writes only the element of its own lane, on its own lane clock: the linter
  // sees one array written under several clocks.
  /* verilator lint_off MULTIDRIVEN */
  longint unsigned g_edges[MAX_LANES];
  /* verilator lint_on MULTIDRIVEN */
  int unsigned g_probes;  // probes that found their lane index
endpackage : tb_lane_clk_pkg
