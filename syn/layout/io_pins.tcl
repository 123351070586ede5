# Clock pin placement

# Put the clock pin on M4 in the middle of the left edge, so that the root of the
# clock tree starts close to the core instead of at a corner.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set middle [expr {[$die yMin] + [$die yMax]}]
place_pin -pin_name i_clk -layer M4 \
  -location [list [expr {double([$die xMin]) / $dbu}] [expr {$middle / 2.0 / $dbu}]] \
  -force_to_die_boundary
