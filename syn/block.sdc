# Timing constraints of one partition block of pip_top laid out on its own (make pnr
# SYN_TOP=<block>; the synthesis and layout specification, "Block budget"). One 500 MHz clock,
# uncertainty, transition and load as in pip_top.sdc. Units: picoseconds.
#
# A block of the partition has a registered interface: its outputs leave registers and its
# inputs end in registers, with no path from an input port to an output port. A path between
# two blocks then runs from a register of the driving block to its output port, over the route
# between the blocks in pip_top, and from the receiving block's input port to a register. The
# period is split once for every such crossing:
#   driving block, register to output port     600 ps   (output delay 1,400 ps)
#   route between the blocks in pip_top        150 ps
#   receiving block, input port to register  1,250 ps   (input delay 750 ps)
# The two blocks' budgets add up to 1,850 ps, within the period, for any two blocks that meet;
# a port-to-port path through a block gets 2,000 - 750 - 1,400 < 0 ps and fails, which is
# intended (it must be registered before its block is laid out).
#
# Minimum delays (hold), for the same crossing:
#   input   the driving block's minimum clock-to-output plus the minimum route: its output
#           leaves a register, at least 32.2 ps after the edge at the fast corner (DFFHQNx1
#           RVT, the flow's library: QN falling, 5 ps clock slew, 0.72 fF load), and the route
#           is taken as zero (abutting blocks). The input delay is 20 ps, the figure of
#           pip_top.sdc, which also covers the host's flops on a block that holds pip_top ports.
#   output  the receiving block's register needs its data held for its hold time after the
#           edge; the receiving block's path from its input port and the route are taken as
#           zero, so the minimum output delay is minus that hold: -30 ps, as in pip_top.sdc
#           (largest D hold of the flow's RVT flops at a 20 ps clock slew and data slews up to
#           80 ps: 25.2 ps at the slow corner, 14.5 ps at the fast corner).
# The synchronous reset is timed like any data input.

set clk_period 2000
set in_budget 1250
set out_budget 600
set in_min 20
set out_min -30

create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]
set_clock_transition 20 [get_clocks clk]

set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max [expr {$clk_period - $in_budget}] -clock clk $non_clock_inputs
set_input_delay -min $in_min -clock clk $non_clock_inputs
set_output_delay -max [expr {$clk_period - $out_budget}] -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

set_load 2 [all_outputs]
