# Timing constraints of pip_top: one 500 MHz clock shared with the host.
# Units follow the ASAP7 libraries (picoseconds).
#
# Every input and output port carries a maximum and a minimum delay. Host-side ports assume the
# host registers its outputs and inputs on the shared clock. Maximum (setup): 40% of the period
# is given to the path outside the block and 60% to the path inside. Minimum (hold):
#   input   the host's output flop changes its output at the earliest one clock-to-output
#           after the edge: 20 ps, below the fastest clock-to-Q of any edge-triggered flop of
#           the kit at the fast corner (DFFHQNx1, QN falling, 5 ps clock slew, 0.72 fF load:
#           32.2 ps RVT, 26.0 ps LVT, 22.3 ps SLVT in the FF sequential libraries); the
#           route outside the block is taken as zero
#   output  the host's input flop needs its data held for its hold time after the edge, so the
#           minimum output delay is minus that hold: -30 ps, a hold of 30 ps, more than the
#           largest D hold of the kit's logic flops (RVT, LVT, SLVT) at a 20 ps clock slew and
#           data slews up to 80 ps at either corner (slow: 25.2 ps RVT, 26.6 ps SLVT; fast:
#           14.5 ps RVT, 18.5 ps SLVT), since one figure serves both corners; no delay outside
#           the block is credited
# Both are relative to the ideal clock edge at the port. The synchronous reset is timed like any
# data input.

set clk_period 2000
set io_budget [expr {0.4 * $clk_period}]
set in_min 20
set out_min -30

create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]
set_clock_transition 20 [get_clocks clk]

set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_budget -clock clk $non_clock_inputs
set_input_delay -min $in_min -clock clk $non_clock_inputs
set_output_delay -max $io_budget -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

set_load 2 [all_outputs]
