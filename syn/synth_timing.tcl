# Post-synthesis timing of the flow's netlist at the slow (WC) and fast (BC) corners, run by the
# flow's "run" target (make synth). Prints the cell and flop counts and, per corner, the worst
# setup and hold slack, the total negative setup slack, the worst setup and the worst hold path
# of each path class and the worst setup paths (start, end, slack) as lines starting with
# "synth:"; writes the full setup paths to $REPORTS_DIR/synth_timing_<corner>.rpt, the
# register-to-register ones to $REPORTS_DIR/synth_timing_<corner>_reg.rpt and the worst hold
# paths of each class to $REPORTS_DIR/synth_timing_<corner>_hold.rpt.
# Nothing is placed yet: delays are cell delays into pin loads, without wire parasitics.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set npaths 10
set cells [get_cells *]
set nmacros [llength [get_cells -quiet -filter "ref_name =~ fake*"]]
set nflops [llength [all_registers -edge_triggered]]
puts [format "synth: %s cells %d (macros %d), flops %d" $::env(DESIGN_NAME) [llength $cells] \
  $nmacros $nflops]
report_design_area

# Cells, flops and standard-cell area per unit instance. With the unit modules kept
# (SYNTH_KEEP_MODULES, syn/common.mk) every cell is named by the path of the kept instance it sits
# in; a cell counts towards its first path component (a unit of pip_top) and, inside a unit
# instance that itself keeps children, towards its first two components. Macros count apart.
proc lib_area { ref } {
  global lib_area_cache
  if { ![info exists lib_area_cache($ref)] } {
    set lc [lindex [get_lib_cells -quiet */$ref] 0]
    set lib_area_cache($ref) [expr { $lc == "" ? 0.0 : [get_property $lc area] }]
  }
  return $lib_area_cache($ref)
}
foreach r [all_registers -edge_triggered] { set is_flop([get_full_name $r]) 1 }
foreach c $cells {
  set name [get_full_name $c]
  set ref [get_property $c ref_name]
  set parts [split $name /]
  set keys [list [expr { [llength $parts] > 1 ? [lindex $parts 0] : "(top level)" }]]
  if { [llength $parts] > 2 } { lappend keys [join [lrange $parts 0 1] /] }
  foreach k $keys {
    if { ![info exists u_cells($k)] } { set u_cells($k) 0; set u_flops($k) 0; set u_area($k) 0.0
      set u_macros($k) 0 }
    if { [string match fake* $ref] } { incr u_macros($k); continue }
    incr u_cells($k)
    if { [info exists is_flop($name)] } { incr u_flops($k) }
    set u_area($k) [expr { $u_area($k) + [lib_area $ref] }]
  }
}
foreach k [lsort [array names u_cells]] {
  puts [format "synth: %s unit %s cells %d flops %d area %.0f um^2 macros %d" \
    $::env(DESIGN_NAME) $k $u_cells($k) $u_flops($k) $u_area($k) $u_macros($k)]
}

# Path classes: port paths carry the SDC's 40% external budget at each port for setup, so a unit
# synthesized as its own top sees them tighter than inside pip_top; for hold they carry the
# SDC's minimum delays (an input changing 20 ps after the edge, an output held 30 ps after it),
# which are those of pip_top's own ports and tighter than a unit's ports inside pip_top.
# The enable pins (ENA, SE) of the clock-gate cells end input paths as registers do: without them
# an input-to-enable path would count as register to register.
set regs [all_registers]
set gate_pins {}
foreach pin [get_pins -quiet -of_objects [get_cells -quiet -hierarchical \
  -filter "ref_name =~ ICG*"] -filter "direction == input"] {
  if { [get_property $pin lib_pin_name] != "CLK" } { lappend gate_pins $pin }
}
group_path -name in2out -from [all_inputs -no_clocks] -to [all_outputs]
group_path -name in2reg -from [all_inputs -no_clocks] -to [concat $regs $gate_pins]
group_path -name reg2out -from $regs -to [all_outputs]
# delay: max (setup) or min (hold)
proc class_slack { scene group {delay max} } {
  set pe [lindex [find_timing_paths -path_delay $delay -scenes $scene -path_group $group] 0]
  if { $pe == "" } { return "none" }
  return [format "%.0f" [sta::time_sta_ui [$pe slack]]]
}
# The worst path of a class, start and end point, for the findings (port paths of a unit are
# judged in pip_top, register-to-register paths are real).
proc class_worst { scene group {delay max} } {
  set pe [lindex [find_timing_paths -path_delay $delay -scenes $scene -path_group $group] 0]
  if { $pe == "" } { return "none" }
  set start [get_full_name [get_property $pe startpoint]]
  return [format "%.0f ps: %s -> %s" [sta::time_sta_ui [$pe slack]] $start \
    [get_full_name [$pe pin]]]
}

foreach scene $::env(CORNERS) {
  set wns [sta::worst_slack -max -scene $scene]
  set whs [sta::worst_slack -min -scene $scene]
  set tns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd [sta::find_scene $scene] max]]
  set thns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd [sta::find_scene $scene] min]]
  puts [format "synth: %s %s worst setup slack %.0f ps, TNS %.0f ps, worst hold slack %.0f ps,\
 hold TNS %.0f ps" $::env(DESIGN_NAME) $scene $wns $tns $whs $thns]
  puts [format "synth: %s %s by class: reg-reg %s, in-reg %s, reg-out %s, in-out %s" \
    $::env(DESIGN_NAME) $scene [class_slack $scene clk] [class_slack $scene in2reg] \
    [class_slack $scene reg2out] [class_slack $scene in2out]]
  foreach {class group} { reg-reg clk in-reg in2reg reg-out reg2out in-out in2out } {
    puts [format "synth: %s %s worst %s path slack %s" $::env(DESIGN_NAME) $scene $class \
      [class_worst $scene $group]]
  }
  # Hold per class: the port classes check the SDC's minimum input and output delays.
  puts [format "synth: %s %s hold by class: reg-reg %s, in-reg %s, reg-out %s, in-out %s" \
    $::env(DESIGN_NAME) $scene [class_slack $scene clk min] [class_slack $scene in2reg min] \
    [class_slack $scene reg2out min] [class_slack $scene in2out min]]
  foreach {class group} { reg-reg clk in-reg in2reg reg-out reg2out in-out in2out } {
    puts [format "synth: %s %s worst %s hold path slack %s" $::env(DESIGN_NAME) $scene $class \
      [class_worst $scene $group min]]
  }
  set ends [find_timing_paths -path_delay max -scenes $scene -sort_by_slack \
    -group_path_count $npaths -endpoint_path_count 1 -unique_paths_to_endpoint]
  foreach pe [lrange $ends 0 [expr { $npaths - 1 }]] {
    set start [get_full_name [get_property $pe startpoint]]
    set end [get_full_name [$pe pin]]
    puts [format "synth: %s %s path slack %.0f ps: %s -> %s" $::env(DESIGN_NAME) $scene \
      [sta::time_sta_ui [$pe slack]] $start $end]
  }
  set rpt $::env(REPORTS_DIR)/synth_timing_$scene.rpt
  report_checks -path_delay max -scenes $scene -group_path_count $npaths \
    -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout} -format full \
    > $rpt
  # Register-to-register paths apart: at a unit's own top the port paths fill the list above.
  report_checks -path_delay max -scenes $scene -path_group clk -group_path_count $npaths \
    -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout} -format full \
    > $::env(REPORTS_DIR)/synth_timing_${scene}_reg.rpt
  report_checks -path_delay min -scenes $scene -group_path_count 3 -endpoint_path_count 1 \
    -fields {fanout} -format full > $::env(REPORTS_DIR)/synth_timing_${scene}_hold.rpt
}
