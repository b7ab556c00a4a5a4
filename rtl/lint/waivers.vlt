`verilator_config
// Package constants are shared by every unit, and not every build uses every one.
lint_off -rule UNUSEDPARAM -file "*/mnu_pkg.sv"
// The index and tag hashes take slices of the full start address and history.
lint_off -rule UNUSEDSIGNAL -file "*/mnu_pkg.sv"
// Observation nets are read only by the testbench monitor.
lint_off -rule UNUSEDSIGNAL -file "*/mnu_top.sv" -match "*obs_*"
// Memory macros are black boxes here: their stubs declare ports only.
lint_off -rule UNUSEDSIGNAL -file "*/macro_stubs.sv"
lint_off -rule UNDRIVEN -file "*/macro_stubs.sv"
lint_off -rule DECLFILENAME -file "*/macro_stubs.sv"
// The reset is asynchronous in the logic; Verilator also sees it in the disable iff of assertions.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
