# Post-synthesis area and timing

# Load the netlist
puts "report: loading $::env(DESIGN_NAME) at corner $::env(CORNER)"
if {[file exists $::env(PLATFORM_DIR)/liberty_suppressions.tcl]} {
  source $::env(PLATFORM_DIR)/liberty_suppressions.tcl
}
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v

# Add the unit netlists of a hierarchical run
if {[info exists ::env(ZCI_UNIT_NETLISTS)]} {
  foreach netlist $::env(ZCI_UNIT_NETLISTS) {
    puts "report: reading $netlist"
    read_verilog $netlist
  }
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Leave out the paths from i_rst_n because the reset tree is only buffered
# at placement. They are timed after layout.
if {[llength [get_ports -quiet i_rst_n]] > 0} {
  set_false_path -from [get_ports i_rst_n]
}

# Count cells and area
set insts [[ord::get_db_block] getInsts]
set macros 0
foreach inst $insts {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
puts "report: [llength $insts] cells, $macros of them macros"
report_design_area

# Report setup slack
puts "report: worst setup slack (ps)"
report_worst_slack -max -digits 1
report_tns -digits 1

# Name the unit that owns a pin
proc unit_of {name} {
  if {[regexp {^(g_\w+\[\d+\]\.u_\w+)[./]} $name -> unit]} {
    return $unit
  }
  if {[regexp {^(u_\w+)[./]} $name -> unit]} {
    return $unit
  }
  return "(top)"
}

# Strip the cell suffix Yosys adds to a register name
proc rtl_name {name} {
  if {[string first "/" $name] < 0} {
    return "$name (port)"
  }
  regsub {\$.*$} $name "" name
  regsub {/[^/]*$} $name "" name
  return $name
}

# Count cells and flops by unit
set unit_cells {}
foreach inst $insts {
  dict incr unit_cells [unit_of [$inst getName]]
}
set unit_flops {}
foreach reg [all_registers -cells] {
  dict incr unit_flops [unit_of [get_full_name $reg]]
}
puts "report: cells and flops by unit (ABC names the gates of a flat netlist anew, so they count under (top))"
foreach unit [lsort [dict keys $unit_cells]] {
  set flops [expr {[dict exists $unit_flops $unit] ? [dict get $unit_flops $unit] : 0}]
  puts [format "  %-28s %9d cells %9d flops" $unit [dict get $unit_cells $unit] $flops]
}
puts "report: [llength [all_registers -cells]] flops in all"

# Group the worst endpoints by unit
set paths [find_timing_paths -path_delay max -group_path_count 20 \
  -endpoint_path_count 1 -sort_by_slack]
set units {}
foreach path $paths {
  set end_pin [get_full_name [get_property $path endpoint]]
  set start_pin [get_full_name [get_property $path startpoint]]
  set slack [format %.1f [get_property $path slack]]
  dict lappend units [unit_of $end_pin] \
    [list $slack [rtl_name $start_pin] [rtl_name $end_pin]]
}

puts "report: [llength $paths] worst endpoints by unit (slack ps, from, to)"
dict for {unit rows} $units {
  puts "  $unit"
  foreach row $rows {
    puts [format "    %8s  %s -> %s" {*}$row]
  }
}

# Show the worst path in full
puts "report: worst path"
report_checks -path_delay max -format full -fields {fanout cap slew} -digits 1
