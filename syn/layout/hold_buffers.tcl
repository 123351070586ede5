# Hold buffer limit

# Let timing repair add buffers up to ZCI_HOLD_BUFFER_PERCENT of the instances.
# Every output port of a unit must hold for 2 % of the period, so a unit with
# many outputs straight from registers needs a short delay chain on each one,
# which is more than the resizer's default of 20 % in a small unit.
if {[info commands zci_repair_timing] eq ""} {
  rename repair_timing zci_repair_timing
  proc repair_timing {args} {
    zci_repair_timing -max_buffer_percent $::env(ZCI_HOLD_BUFFER_PERCENT) {*}$args
  }
}
