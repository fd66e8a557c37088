# Sign-off checks of the routed design, run by the flow's "run" target (make pnr): every net
# routed, no DRC violation left by the detailed router, and no negative setup or hold slack at
# the slow (WC) and fast (BC) corners with parasitics extracted from the routed wires and
# propagated clocks. Prints lines starting with "pnr:"; the last one says whether all held.
# Also writes the routed netlist (5_route.v, the smoke step's netlist) and the utilization.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set top $::env(DESIGN_NAME)
set ok 1

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if { $type == "POWER" || $type == "GROUND" } { continue }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } { continue }
  if { [$net getWire] == "NULL" } { incr unrouted }
}
puts "pnr: $top cells [llength [get_cells *]], unrouted nets $unrouted"
set core [[ord::get_db_block] getCoreArea]
set core_um2 [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
set cell_um2 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set m [$inst getMaster]
  # Standard cells without the fillers, decaps and well taps the flow adds to the rows
  if { [$m getType] == "CORE" && ![string match {FILLER*} [$m getName]] && \
    ![string match {DECAP*} [$m getName]] && ![string match {TAPCELL*} [$m getName]] } {
    set cell_um2 [expr {$cell_um2 + [ord::dbu_to_microns [$m getWidth]] * \
      [ord::dbu_to_microns [$m getHeight]]}]
  }
}
puts [format "pnr: %s core area %.0f um^2, standard cells %.0f um^2, utilization %.1f%%" $top \
  $core_um2 $cell_um2 [expr {100.0 * $cell_um2 / $core_um2}]]
write_verilog $::env(RESULTS_DIR)/5_route.v
if { $unrouted != 0 } { set ok 0 }

# The detailed router writes one "violation type" record per remaining violation.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set drc 0
if { [file exists $drc_file] } {
  set fh [open $drc_file r]
  foreach line [split [read $fh] "\n"] {
    if { [string match "*violation type*" $line] } { incr drc }
  }
  close $fh
}
puts "pnr: $top router DRC violations $drc"
if { $drc != 0 } { set ok 0 }

define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_route.spef
read_spef $::env(RESULTS_DIR)/5_route.spef
set_propagated_clock [all_clocks]
foreach scene $::env(CORNERS) {
  set wns [sta::worst_slack -max -scene $scene]
  set whs [sta::worst_slack -min -scene $scene]
  set tns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd [sta::find_scene $scene] max]]
  set thns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd [sta::find_scene $scene] min]]
  puts [format "pnr: %s %s worst setup slack %.1f ps, TNS %.1f ps, worst hold slack %.1f ps, \
hold TNS %.1f ps" $top $scene $wns $tns $whs $thns]
  if { $wns < 0 || $whs < 0 } { set ok 0 }
  report_checks -path_delay min_max -scenes $scene -group_path_count 10 \
    -endpoint_path_count 1 -fields {fanout} -format full \
    > $::env(REPORTS_DIR)/pnr_timing_$scene.rpt
}
if { $ok } {
  puts "pnr: $top routed, no DRC violation, no negative slack"
} else {
  puts "pnr: $top FAILED sign-off checks"
}
