# Layout tool for make pnr

# Run the OpenROAD flow scripts with laypnr, which takes OpenROAD's command
# line and Tcl. The netlist comes from make synth.
PNR_OPENROAD_EXE ?= $(shell command -v laypnr)

# Equivalence of each routed unit with the RTL (make pnr-equiv): gatesyn
# writes the reference and eqcheck proves the netlist against it
EQUIV_UNIT_CMD ?= python3 tools/equiv_unit.py

# Bound the skew of the cache's clock tree. Unbounded, the tree builder clocks
# the cache's macros up to 400 ps ahead of its flops, and the ports, whose
# delays count from a flop's clock, lose that time on every path into a macro.
ifeq ($(PNR_UNIT),mnu_icache)
export CTS_ARGS ?= -sink_clustering_enable -repair_clock_nets -max_skew 50
endif

# Repair setup and hold once more after detailed route, on extracted wires,
# with this margin in ps above zero
export POST_DETAIL_ROUTE_TCL ?= $(abspath tools/routed_repair.tcl)
export ROUTED_SETUP_MARGIN ?= 5
export ROUTED_HOLD_MARGIN ?= 5
