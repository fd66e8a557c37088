// Waivers of Verilator warnings for the decoder bench (with lint/verilator-test.vlt).
`verilator_config
// The bench uses only the decode part of the reference model's DPI package; its other
// constants are unused here.
lint_off -rule UNUSEDPARAM -file "*dv/model/pip_model_dpi_pkg.sv" -match "*PIP_MODEL_PROBE*"
