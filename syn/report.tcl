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
# Read the joined netlist of a hierarchical run, else the flow's own
if {[info exists ::env(ZCI_NETLIST)]} {
  set netlist $::env(ZCI_NETLIST)
} else {
  set netlist $::env(RESULTS_DIR)/1_2_yosys.v
}
puts "report: reading $netlist"
read_verilog $netlist
# Link with the hierarchy, so that the paths across units can be named by
# their unit ports
link_design -hier $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Leave out the paths from i_rst_n because the reset tree is only buffered
# at placement. They are timed after layout.
if {[llength [get_ports -quiet i_rst_n]] > 0} {
  set_false_path -from [get_ports i_rst_n]
}

# Stop on a missing figure, so that a report never passes without it
proc require {condition what} {
  if {![uplevel 1 [list expr $condition]]} {
    error "report: $what is missing"
  }
}

# Name the unit that owns an instance or pin
proc unit_of {name} {
  regsub -all {\\} $name "" name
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
  regsub -all {\\} $name "" name
  if {[string first "/" $name] < 0} {
    return "$name (port)"
  }
  if {![regsub {\$.*$} $name "" name]} {
    regsub {/[^/]*$} $name "" name
  }
  return $name
}

# Count cells, flops, macros and area by unit
set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set flop_insts {}
foreach reg [all_registers -cells] {
  set inst [sta::sta_to_db_inst $reg]
  if {![[$inst getMaster] isBlock]} {
    dict set flop_insts $inst 1
  }
}
set units {}
set macro_types {}
foreach key {cells flops macros area} {
  set total($key) 0
}
foreach inst [$block getInsts] {
  set name [$inst getName]
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight] / $dbu / $dbu}]
  set unit [unit_of $name]
  if {[lsearch -exact $units $unit] < 0} {
    lappend units $unit
    foreach key {cells flops macros area} {
      set count($unit,$key) 0
    }
  }
  if {[$master isBlock]} {
    dict incr macro_types [$master getName]
    set kinds {macros area}
  } elseif {[dict exists $flop_insts $inst]} {
    set kinds {cells flops area}
  } else {
    set kinds {cells area}
  }
  foreach key $kinds {
    set value [expr {$key eq "area" ? $area : 1}]
    set count($unit,$key) [expr {$count($unit,$key) + $value}]
    set total($key) [expr {$total($key) + $value}]
  }
}
require {$total(cells) > 0 && $total(flops) > 0} "the cell and flop count"
require {$total(flops) == [dict size $flop_insts]} "the unit of every flop"

puts "report: $total(cells) standard cells, $total(flops) flops,\
  $total(macros) macros, [format %.1f $total(area)] um2"
puts "report: macros by type"
dict for {type number} $macro_types {
  puts [format "  %-24s %5d" $type $number]
}
report_design_area

puts "report: cells, flops, macros and area by unit"
puts [format "  %-22s %9s %7s %6s %12s" unit cells flops macros "area (um2)"]
foreach unit [lsort $units] {
  puts [format "  %-22s %9d %7d %6d %12.1f" $unit $count($unit,cells) \
    $count($unit,flops) $count($unit,macros) $count($unit,area)]
}

# Report setup slack
set wns [worst_slack -max]
require {$wns ne "" && $wns < 1e29} "the worst setup slack"
puts "report: worst setup slack [format %.1f $wns] ps"
report_tns -digits 1

# Group the worst endpoints by their start and end registers, with bit and
# entry indices dropped, so that one wide path counts once
proc group_name {name} {
  regsub -all {\[[0-9]+\]} [rtl_name $name] {[*]} name
  return $name
}

# Count the paths by group, keeping the worst slack of each
proc group_paths {paths} {
  set groups {}
  foreach path $paths {
    set slack [get_property $path slack]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set units [list [unit_of $start] [unit_of $end]]
    regsub -all {\[[0-9]+\]} $units {[*]} units
    set key [list {*}$units [group_name $start] [group_name $end]]
    if {[dict exists $groups $key]} {
      dict with groups $key {
        incr endpoints
      }
    } else {
      dict set groups $key [dict create slack $slack endpoints 1]
    }
  }
  return $groups
}

proc count_failing {paths} {
  set failing 0
  foreach path $paths {
    if {[get_property $path slack] < 0} {
      incr failing
    }
  }
  return $failing
}

# Show the first groups, which come in order of slack
proc show_groups {groups limit} {
  set shown 0
  foreach {key value} $groups {
    if {$shown == $limit} {
      break
    }
    lassign $key start_unit end_unit start end
    puts [format "  %8.1f %6d  %-18s %-18s %s -> %s" [dict get $value slack] \
      [dict get $value endpoints] $start_unit $end_unit $start $end]
    incr shown
  }
  require {$shown > 0} "the list of path groups"
}

set paths [find_timing_paths -path_delay max -group_path_count 20000 \
  -endpoint_path_count 1 -sort_by_slack]
require {[llength $paths] > 0} "the endpoint paths"
puts "report: [count_failing $paths] of [llength $paths] worst endpoints have negative setup slack"
# Show ten groups, or as many as ZCI_PATH_GROUPS asks for
set group_limit 10
if {[info exists ::env(ZCI_PATH_GROUPS)]} {
  set group_limit $::env(ZCI_PATH_GROUPS)
}
puts "report: $group_limit worst path groups (slack ps, endpoints, start unit, end unit, from, to)"
show_groups [group_paths $paths] $group_limit

# List a unit's paths between its own registers too. The input budgets make the
# paths from its ports the worst into most endpoints, and these would hide the
# internal paths, which are timed as they are at the top level.
if {$::env(DESIGN_NAME) ne "zci_top"} {
  set reg_from [all_registers -clock_pins]
  set reg_to [all_registers -data_pins]
  set reg_paths [find_timing_paths -path_delay max -from $reg_from -to $reg_to \
    -group_path_count 20000 -endpoint_path_count 1 -sort_by_slack]
  require {[llength $reg_paths] > 0} "the register-to-register paths"
  puts "report: worst register-to-register setup slack\
    [format %.1f [get_property [lindex $reg_paths 0] slack]] ps"
  puts "report: [count_failing $reg_paths] of [llength $reg_paths] worst register-to-register\
    endpoints have negative setup slack"
  puts "report: $group_limit worst register-to-register path groups\
    (slack ps, endpoints, start unit, end unit, from, to)"
  show_groups [group_paths $reg_paths] $group_limit
  puts "report: worst register-to-register path"
  report_checks -path_delay max -from $reg_from -to $reg_to -format full \
    -fields {fanout cap slew} -digits 1
}

# Time the paths that cross units
proc report_crossing {what args} {
  set paths [find_timing_paths -path_delay max {*}$args]
  require {[llength $paths] > 0} "the path $what"
  puts "report: $what, worst slack [format %.1f [get_property [lindex $paths 0] slack]] ps"
  report_checks -path_delay max -format full -digits 1 {*}$args
}

if {$::env(DESIGN_NAME) eq "zci_top"} {
  report_crossing "from the AW input registers through the piece count to AWREADY" \
    -to [get_ports {o_ace_awready* o_lite_awready*}]
  report_crossing "from the tracker checks through the pick into the ports" \
    -through [get_pins {g_slice*.u_trk/o_port_ok* g_slice*.u_trk/o_port_next_ok*
      g_slice*.u_trk/o_can_alloc*}]
  report_crossing "from the port beat request to the line buffer macro address" \
    -through [get_pins u_resp/i_lbr*] \
    -to [get_pins -hierarchical */raddr_in*]
}

# Time the master's inputs of a port, each channel on its own
if {$::env(DESIGN_NAME) in {zci_ace_port zci_lite_port}} {
  foreach {channel pattern} {
    AR {i_ar*} AW {i_aw*} W {i_w*} "R and B ready" {i_rready i_bready}
    "RACK and WACK" {i_rack i_wack} "AC ready, CR and CD" {i_acready i_cr* i_cd*}
  } {
    set inputs {}
    foreach port [get_ports -quiet $pattern] {
      if {![regexp {_req_ready|_timeout|^i_wbuf|^i_cd_} [get_full_name $port]]} {
        lappend inputs $port
      }
    }
    if {[llength $inputs] > 0} {
      report_crossing "from the $channel inputs of the master" -from $inputs
    }
  }
}

# Show the worst path in full
puts "report: worst path"
report_checks -path_delay max -format full -fields {fanout cap slew} -digits 1
