# Unit port timing for the SDC budgets

# Stop on a missing figure, so that a model or check never passes without it
proc require {condition what} {
  if {![uplevel 1 [list expr $condition]]} {
    error "budget: $what is missing"
  }
}

# Group the bits of every data port by bus
proc port_buses {ports} {
  set buses {}
  foreach port $ports {
    set name [get_full_name $port]
    regsub {\[[0-9]+\]$} $name "" bus
    if {$bus in {i_clk i_rst_n}} {
      continue
    }
    dict lappend buses $bus $port
  }
  return $buses
}

# Delay of the worst path, with no port delay and no uncertainty
proc worst_delay {args} {
  set paths [find_timing_paths -path_delay max {*}$args]
  if {[llength $paths] == 0} {
    return ""
  }
  return [expr {$::clock_period - [get_property [lindex $paths 0] slack]}]
}

# Load the unit netlist
set design $::env(DESIGN_NAME)
set mode $::env(ZCI_BUDGET_MODE)
puts "budget: $mode of $design from $::env(ZCI_NETLIST)"
foreach lib $::env(ZCI_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ZCI_NETLIST)
link_design $design

if {$mode eq "model"} {
  # Time the ports against a clock of their own, so that paths from and to
  # the unit's registers can be told from port-to-port paths
  set clock_period $::env(ZCI_PERIOD)
  create_clock -name core_clock -period $clock_period [get_ports i_clk]
  create_clock -name port_clock -period $clock_period
  set inputs [port_buses [all_inputs]]
  set outputs [port_buses [all_outputs]]
  require {[dict size $inputs] > 0 && [dict size $outputs] > 0} "the data ports"
  set_input_delay 0 -clock port_clock [dict values $inputs]
  set_output_delay 0 -clock port_clock [dict values $outputs]

  # Drive and load the ports as the unit SDC does
  set_driving_cell -lib_cell $::env(ZCI_DRIVING_CELL) -pin Y [concat {*}[dict values $inputs]]
  set_load $::env(ZCI_PORT_LOAD) [concat {*}[dict values $outputs]]

  set model [open $::env(ZCI_MODEL) w]

  # Write the latest output arrival from a register
  dict for {bus bits} $outputs {
    puts $model [list width $bus out [llength $bits]]
    set delay [worst_delay -from [get_clocks core_clock] -to $bits]
    if {$delay ne ""} {
      puts $model [list out $bus [format %.1f $delay]]
    }
  }

  # Write the input to register delay and the port-to-port delays
  set pairs 0
  dict for {bus bits} $inputs {
    puts $model [list width $bus in [llength $bits]]
    set delay [worst_delay -from $bits -to [get_clocks core_clock]]
    if {$delay ne ""} {
      puts $model [list in $bus [format %.1f $delay]]
    }
    set worst {}
    foreach path [find_timing_paths -path_delay max -from $bits -to [get_clocks port_clock] \
        -endpoint_path_count 1 -group_path_count 1000000] {
      regsub {\[[0-9]+\]$} [get_full_name [get_property $path endpoint]] "" out_bus
      set delay [expr {$clock_period - [get_property $path slack]}]
      if {![dict exists $worst $out_bus] || $delay > [dict get $worst $out_bus]} {
        dict set worst $out_bus $delay
      }
    }
    dict for {out_bus delay} $worst {
      puts $model [list thru $bus $out_bus [format %.1f $delay]]
      incr pairs
    }
  }
  close $model
  puts "budget: $design has [dict size $inputs] input and [dict size $outputs] output buses,\
    $pairs port-to-port pairs"
} else {
  # Check the unit against its own SDC
  read_sdc $::env(SDC_FILE)
  set_false_path -from [get_ports i_rst_n]
  set wns [worst_slack -max]
  require {$wns ne "" && $wns < 1e29} "the worst setup slack"
  set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
  set paths [find_timing_paths -path_delay max -from $data_inputs -to [all_outputs] \
    -endpoint_path_count 1 -group_path_count 100000 -sort_by_slack]
  set failing 0
  foreach path $paths {
    if {[get_property $path slack] < 0} {
      incr failing
    }
  }
  if {[llength $paths] > 0} {
    set thru [format %.1f [get_property [lindex $paths 0] slack]]
  } else {
    set thru none
  }
  puts "budget: check $design worst [format %.1f $wns] port-to-port $thru\
    failing-ends $failing of [llength $paths]"
  if {[llength $paths] > 0} {
    report_checks -path_delay max -from $data_inputs -to [all_outputs] -format full -digits 1
  }
}
