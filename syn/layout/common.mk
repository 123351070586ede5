# Layout settings of every unit

# Repair hold a little past zero at the fast corner, so that routing detours
# do not bring it back below zero.
export HOLD_SLACK_MARGIN ?= 20

# Repair setup 40 ps past zero for the same reason, because the detailed
# routes of a path come out longer than the global routes it was repaired on.
export SETUP_SLACK_MARGIN ?= 40

# Allow the hold buffers that the output ports need
export ZCI_HOLD_BUFFER_PERCENT ?= 60
export PRE_CTS_TCL          = $(ZCI_ROOT)/syn/layout/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ZCI_ROOT)/syn/layout/hold_buffers.tcl

# Write the figures that the layout report reads
export POST_FINAL_REPORT_TCL = $(ZCI_ROOT)/syn/layout/final_figures.tcl

# Place the clock pin
export IO_CONSTRAINTS = $(ZCI_ROOT)/syn/layout/io_pins.tcl
