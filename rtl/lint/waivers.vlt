`verilator_config
// Package constants are shared by every unit, and not every build uses every one.
lint_off -rule UNUSEDPARAM -file "*/mnu_pkg.sv"
