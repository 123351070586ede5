`verilator_config

// The package holds constants and field helpers for every unit, so a single
// unit or build uses only part of them.
lint_off -rule UNUSEDPARAM -file "*zci_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*zci_pkg.sv"
