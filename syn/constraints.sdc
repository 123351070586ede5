# Zander-CI timing constraints

set clock_period 2222

create_clock -name core_clock -period $clock_period [get_ports i_clk]
set clock_uncertainty 50
set_clock_uncertainty $clock_uncertainty [get_clocks core_clock]

# Split each cross-unit path between the two units and the net that joins
# them. The net gets a fixed wire share, and the rest of the period is split
# 40 % to the driving unit up to its output port and 60 % to the receiving unit
# from its input port, each less half the wire share. The ports of a
# port-to-port path through a unit are budgeted apart below.
set send_share 0.40
set recv_share [expr {1.0 - $send_share}]

# Allow 150 ps for the net between two units, about 160 um of signal wire with
# a BUFx4 repeater every 100 um at the slow corner, the distance between the
# facing pins of neighbouring units in a die of about 0.6 mm2
set wire_share 150
set input_max  [expr {$clock_period * $send_share + $wire_share / 2.0}]
set output_max [expr {$clock_period * $recv_share + $wire_share / 2.0}]

# Hold the other way round. A driving unit must not change its outputs earlier
# than 2 % of the period after the edge, and a receiving unit relies on no more.
# The net adds no hold margin, because a short net has almost no delay.
set hold_share 0.02
set input_min  [expr {$clock_period * $hold_share}]
set output_min [expr {-$clock_period * $hold_share}]

# Count the clock uncertainty of a path between units once, at the receiving
# register. A unit's output check would take it off a second time, so its
# output budgets give it back. The ports of zci_top face the outside and keep it.
if {$::env(DESIGN_NAME) ne "zci_top"} {
  set output_max [expr {$output_max - $clock_uncertainty}]
  set output_min [expr {$output_min + $clock_uncertainty}]
}

# Time the ports against the clock at one register of the unit. The chip's
# clock tree reaches the registers of every unit at about the same time, so the
# insertion delay of a unit's own tree must not count against one side only.
set clock_refs {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {[string match */CLK $name]} {
    lappend clock_refs $name
  }
}
set clock_ref [get_pins [lindex [lsort $clock_refs] 0]]

# Drive every input from BUFx2, the size of the last repeater of a net between units
set driving_cell BUFx2_ASAP7_75t_R

# Load every output with 9 fF, four gate inputs of about 0.51 fF (BUFx2, BUFx4
# pin A) and 40 um of signal wire at 0.173 fF/um up to the net's first repeater
set port_load 9.0

# Budget the ports
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_driving_cell -lib_cell $driving_cell -pin Y $data_inputs
set_load $port_load [all_outputs]

set_input_delay -max $input_max -clock core_clock -reference_pin $clock_ref $data_inputs
set_input_delay -min $input_min -clock core_clock -reference_pin $clock_ref $data_inputs
set_output_delay -max $output_max -clock core_clock -reference_pin $clock_ref [all_outputs]
set_output_delay -min $output_min -clock core_clock -reference_pin $clock_ref [all_outputs]

# Give the ports on port-to-port paths their generated budgets. A path that
# runs through a unit crosses three or more units, so make budgets splits every
# such chain over all of them in proportion to each unit's own delay.
source [file join [file dirname $::env(SDC_FILE)] layout budgets.tcl]
if {[dict exists $port_budgets $::env(DESIGN_NAME)]} {
  dict for {pattern budget} [dict get $port_budgets $::env(DESIGN_NAME)] {
    lassign $budget kind delay
    set ports [get_ports $pattern]
    if {$kind eq "in"} {
      set_input_delay -max $delay -clock core_clock -reference_pin $clock_ref $ports
    } else {
      set_output_delay -max $delay -clock core_clock -reference_pin $clock_ref $ports
    }
  }
}
