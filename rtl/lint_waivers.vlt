`verilator_config
// Package constant functions are evaluated at elaboration only.
lint_off -rule UNUSEDPARAM -file "*/oui_pkg.sv"
// Payload-only delay lines leave the valid output of oui_delay open.
lint_off -rule PINCONNECTEMPTY -file "*" -match "*'o_valid'*"
