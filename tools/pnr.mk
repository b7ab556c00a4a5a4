# Layout tool for make pnr

# Run the OpenROAD flow scripts with laypnr, which takes OpenROAD's command
# line and Tcl. The netlist comes from make synth.
PNR_OPENROAD_EXE ?= $(shell command -v laypnr)
