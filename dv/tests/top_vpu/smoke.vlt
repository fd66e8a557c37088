// Waivers of the netlist smoke build (make smoke, tb_top_smoke) besides lint/verilator*.vlt.
`verilator_config
// The clock-edge counters are written by the clock probes bound into pip_lane and
// pip_cluster_lane, which the smoke build leaves out (it binds nothing into the design); the
// clock-gate test that reads them is not a smoke test.
lint_off -rule UNDRIVEN -file "*dv/tests/top_vpu/tb_lane_clk_pkg.sv"
