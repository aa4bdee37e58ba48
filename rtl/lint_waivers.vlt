`verilator_config
// Package constant functions are evaluated at elaboration only.
lint_off -rule UNUSEDPARAM -file "*/oui_pkg.sv"
