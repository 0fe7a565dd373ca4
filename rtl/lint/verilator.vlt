`verilator_config
// Package constants are shared by every unit, and no single build uses them all
lint_off -rule UNUSEDPARAM -file "*sn_pkg.sv"
// Checker modules are bound with .* and take the whole port list of their host
lint_off -rule UNUSEDSIGNAL -file "*_chk.sv"
lint_off -rule UNUSEDPARAM -file "*_chk.sv"
