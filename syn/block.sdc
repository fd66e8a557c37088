# Timing constraints of one partition block of pip_top laid out on its own (make pnr
# SYN_TOP=<block>; doc/units/syn.rst, "Block budget"). One 500 MHz clock, uncertainty,
# transition and load as in pip_top.sdc. Units: picoseconds.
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
# intended (it must be registered before its block is laid out). The synchronous reset is
# timed like any data input.

set clk_period 2000
set in_budget 1250
set out_budget 600

create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]
set_clock_transition 20 [get_clocks clk]

set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay [expr {$clk_period - $in_budget}] -clock clk $non_clock_inputs
set_output_delay [expr {$clk_period - $out_budget}] -clock clk [all_outputs]

set_load 2 [all_outputs]
