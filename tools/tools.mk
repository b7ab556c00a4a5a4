# Commands of the team's simulator and synthesis tool, kept here so the rest of
# the build names neither. The Makefile calls only these variables.

# Simulator: compile and run a SystemVerilog testbench, exit non-zero on error.
SIM_RUN ?= poppy sim
SIM_FILES_OPT ?= -f
SIM_TOP_OPT ?= --top
SIM_SEED_OPT ?= --seed

# Random two-state start of a module's registers and of everything below it.
# The seed is appended to SIM_RANDOM_STATE_OPT, and SIM_RANDOM_MODULE_OPT is
# given once before each module's name.
SIM_RANDOM_STATE_OPT ?= --two-state=random:
SIM_RANDOM_MODULE_OPT ?= --two-state-module

# Start of the simulator's report of a failed check at run time ($error, $fatal
# or an assertion), as an extended regular expression. Build errors look
# different and never match.
SIM_CHECK_FAIL_RE ?= ^(ERROR|FATAL):

# Simulator with Verilator's options and a C++ harness.
SIM_VERILATE ?= poppy verilate

# Synthesis front end: elaboration with chip rules, latches and loops refused.
ELAB_CMD ?= gatesyn lint --rules chip --no-latches --check-all --portable

# Elaborate a top from a file list, with the macros' stubs read as black boxes:
# $(call ELAB,TOP,STUBS,FILE_LIST)
ELAB = $(ELAB_CMD) --top $(1) --ours $(2) --empty-blackboxes -f $(3)

# Synthesis proper (make synth).
SYNTH_CMD ?= gatesyn
SYNTH_SCRIPT ?= tools/synth.tcl

# Simulator for gate netlists in four states, registers from X, with the cell
# models' timing blocks off.
SIM_GATE_RUN ?= poppy sim -nospecify --threads $(GATE_JOBS) --build-threads $(GATE_JOBS)
