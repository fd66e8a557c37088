// Waivers of Verilator warnings for test builds only (with lint/verilator.vlt).
`verilator_config
// RTL is linted by make lint on the shipped configurations. Unit benches instantiate cells
// with other parameters and compile packages they barely use, where unused bits and
// constants are expected; warnings located in the benches stay fatal.
lint_off -file "*rtl/?*"
// Interface signals are driven and sampled by classes through virtual interfaces; the
// linter does not count those as drivers or readers.
lint_off -rule UNDRIVEN -file "*dv/?*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/?*_if.sv"
