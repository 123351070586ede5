# Timing of a finished layout under the current SDC

# Load the routed unit with its extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Write the figures of the final report under this SDC
set ::env(ZCI_FIGURES) $::env(REPORTS_DIR)/6_retime.rpt
source $::env(POST_FINAL_REPORT_TCL)
