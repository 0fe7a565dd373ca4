`verilator_config
// Package constants are shared by every unit, and no single build uses them all
lint_off -rule UNUSEDPARAM -file "*sn_pkg.sv"
// Checker modules are bound with .* and take the whole port list of their host
lint_off -rule UNUSEDSIGNAL -file "*_chk.sv"
lint_off -rule UNUSEDPARAM -file "*_chk.sv"
// Interfaces carry whole fields and the shared job record, and each consumer reads only its part
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
// The ring field is named abort after its register bit; the C++ clash is internal to Verilator's output
lint_off -rule SYMRSVDWORD -file "*rtl/if/sn_ring_if.sv" -match "*abort*"
