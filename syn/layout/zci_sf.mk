# Snoop filter slice floorplan

# Fix the die so that the way RAMs fill a top and a bottom row with routing
# channels between their pin edges, and the side RAMs sit in the band between.
# Both rows turn their address pins towards that band.
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 312.12 421.2
export CORE_AREA = 2.16 2.16 309.96 419.04

export MACRO_PLACEMENT_TCL = $(ZCI_ROOT)/syn/layout/zci_sf_macros.tcl
