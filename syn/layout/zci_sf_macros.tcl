# Snoop filter slice macro placement

# Collect the macros by master
set block [ord::get_db_block]
set way_rams {}
set side_rams {}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {$master eq "fakeram7_2048x39"} {
    lappend way_rams [$inst getName]
  } elseif {$master eq "fakeregfile_128x64"} {
    lappend side_rams [$inst getName]
  }
}
set way_rams [lsort -dictionary $way_rams]
set side_rams [lsort -dictionary $side_rams]
puts "zci_sf: [llength $way_rams] way RAMs, [llength $side_rams] side RAMs"
if {[llength $way_rams] != 16 || [llength $side_rams] != 16} {
  error "zci_sf: expected 16 way RAMs and 16 side RAMs"
}

set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]
set core_w [expr {$core_ux - $core_lx}]

# Snap to the placement sites
proc snap_x {x} { expr {round($x / 0.054) * 0.054} }
proc snap_y {y} { expr {round($y / 0.27) * 0.27} }

# Place pairs back to back, so that every pin edge faces a channel. The pins
# of both masters lie on their left edge, which MY and R180 turn to the right.
# A flipped row (MX and R180) turns the top of each macro down.
proc place_pairs {names width height y pairs {flip 0}} {
  global core_lx core_w
  set channel [expr {($core_w - $pairs * 2 * $width) / ($pairs + 1)}]
  set orients [expr {$flip ? {MX R180} : {R0 MY}}]
  for {set i 0} {$i < [llength $names]} {incr i} {
    set pair [expr {$i / 2}]
    if {$i % 2 == 0} {
      set x [snap_x [expr {$core_lx + $channel + $pair * (2 * $width + $channel)}]]
      set orient [lindex $orients 0]
    } else {
      set x [expr {ceil(($x + $width) / 0.054) * 0.054}]
      set orient [lindex $orients 1]
    }
    place_macro -macro_name [lindex $names $i] -location [list $x $y] \
      -orientation $orient
  }
}

# Place the way RAMs in a bottom and a top row. The address, enable and clock
# pins sit at the top of the macro, so the top row is flipped to bring them,
# like those of the bottom row, next to the middle band. The lookup address
# then reaches all 32 macros within that band, and the read data of the top
# row, which has far more slack, takes the longer way.
set ram_w 20.33
set ram_h 166.6
set bottom_y [snap_y [expr {$core_ly + 2.16}]]
set top_y [snap_y [expr {$core_uy - 2.16 - $ram_h - 0.27}]]
place_pairs [lrange $way_rams 0 7] $ram_w $ram_h $bottom_y 4
place_pairs [lrange $way_rams 8 15] $ram_w $ram_h $top_y 4 1

# Place the side RAMs in one row across the middle band
set side_w 8.36
set side_h 33.6
set band_ly [expr {$bottom_y + $ram_h}]
set side_y [snap_y [expr {$band_ly + ($top_y - $band_ly - $side_h) / 2.0}]]
place_pairs $side_rams $side_w $side_h $side_y 8
