# Timing constraints of pip_top: one 500 MHz clock shared with the host.
# Units follow the ASAP7 libraries (picoseconds).
#
# Every input and output port carries a delay: host-side ports assume the host registers its
# outputs and inputs, so 40% of the period is given to the path outside the block and 60% to
# the path inside. The synchronous reset is timed like any data input.

set clk_period 2000
set io_budget [expr {0.4 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]
set_clock_transition 20 [get_clocks clk]

set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay $io_budget -clock clk $non_clock_inputs
set_output_delay $io_budget -clock clk [all_outputs]

set_load 2 [all_outputs]
