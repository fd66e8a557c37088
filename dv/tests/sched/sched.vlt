// Waivers of Verilator warnings for the scheduler bench (with lint/verilator-test.vlt).
`verilator_config
// The bench uses only the decode part of the reference model's DPI package; its other
// constants are unused here.
lint_off -rule UNUSEDPARAM -file "*dv/model/pip_model_dpi_pkg.sv" -match "*PIP_MODEL_PROBE*"
// The linter does not count class members read through object handles as used, and reports
// the unused high bits of int variables that index the scoreboard's arrays; the classes of
// this bench are checked by their self-checks instead.
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/sched/sched_*.sv"
