# Layout figures for the unit table

# Write the flow's figures, or those of a later timing run that names its own file
if {[info exists ::env(ZCI_FIGURES)]} {
  set report $::env(ZCI_FIGURES)
} else {
  set report $::env(REPORTS_DIR)/6_layout.rpt
}
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Measure a box in square microns
proc box_figures {box dbu} {
  set width [expr {double([$box dx]) / $dbu}]
  set height [expr {double([$box dy]) / $dbu}]
  return [format "%.2f %.2f %.1f" $width $height [expr {$width * $height}]]
}

# Count the macros and the logic cells, leaving out taps and fillers
set physical_only [find_physical_only_masters]
set macros 0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cells
  }
}

# Group the port-to-port paths apart from the paths that the unit budget covers
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
group_path -name pass_through -from $data_inputs -to [all_outputs]

# Find the worst slack of a path group, or none
proc group_slack {group} {
  set paths [find_timing_paths -path_delay max -scenes WC -path_group $group -group_path_count 1]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

# Write one figure a line, slacks in ps
set out [open $report w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "setup_wns WC [format %.1f [sta::worst_slack -scene WC -max]]"
puts $out "setup_tns WC [format %.1f [sta::total_negative_slack -scene WC -max]]"
puts $out "setup_wns_budget WC [group_slack core_clock]"
puts $out "setup_wns_through WC [group_slack pass_through]"
puts $out "setup_wns BC [format %.1f [sta::worst_slack -scene BC -max]]"
puts $out "hold_wns BC [format %.1f [sta::worst_slack -scene BC -min]]"
puts $out "hold_wns WC [format %.1f [sta::worst_slack -scene WC -min]]"
puts $out "hold_tns BC [format %.1f [sta::total_negative_slack -scene BC -min]]"
puts $out "antenna_violations [check_antennas]"
puts $out "die [box_figures [$block getDieArea] $dbu]"
puts $out "core [box_figures [$block getCoreArea] $dbu]"
puts $out "macros $macros"
puts $out "cells $cells"
puts $out "design_area [format %.1f [expr {[rsz::design_area] * 1e12}]]"
puts $out "utilization [format %.1f [expr {[rsz::utilization] * 100}]]"
close $out

# Append the power of the slow corner
report_power -scene WC >> $report
