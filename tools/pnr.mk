# Layout tool for make pnr

# Run the OpenROAD flow scripts with laypnr, which takes OpenROAD's command
# line and Tcl. The netlist comes from make synth.
PNR_OPENROAD_EXE ?= $(shell command -v laypnr)

# Equivalence of each routed unit with the RTL (make pnr-equiv): gatesyn
# writes the reference and eqcheck proves the netlist against it
EQUIV_UNIT_CMD ?= python3 tools/equiv_unit.py
