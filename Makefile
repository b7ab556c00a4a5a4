# Minuet-IFU build

include tools/tools.mk
include tools/pnr.mk

# Simulator commands and options for the scripts that run it
export SIM_RUN SIM_FILES_OPT SIM_TOP_OPT SIM_SEED_OPT SIM_RANDOM_STATE_OPT SIM_RANDOM_MODULE_OPT
export SIM_CHECK_FAIL_RE

RTL_LIST := rtl/mnu.f
TOP := mnu_top
BUILD := build
MACRO_MODELS := $(wildcard dv/macros/*.sv)
UNITS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))
# Units run on several seeds, unless SEED is given
ifeq ($(origin SEED),undefined)
UNIT_SEEDS ?= align=1,2,3,4,5 icache=1,7057 itlb=1,7003 pred_sel=1,15 thread_ctl=1,7
endif
SEED ?= 1
# Units whose testbench drives more than the module mnu_NAME
UNIT_DUTS ?= stream_pred=mnu_stream_pred,mnu_pred_train icache_small=mnu_icache icache_tiny=mnu_icache \
  align_redirect=mnu_align fetch_wait=mnu_fetch_sel,mnu_thread_ctl fetch_review=mnu_fetch_sel \
  fetch_bound=mnu_fetch_sel fetch_bound_late=mnu_fetch_sel

.PHONY: all lint lint-verilator lint-slang lint-format test test-unit test-top elab mutants synth pnr model clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@echo "lint: Verilator -Wall on $(TOP)"
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt syn/macro_stubs.sv -f $(RTL_LIST)

lint-slang:
	@echo "lint: slang on $(TOP)"
	slang --top $(TOP) syn/macro_stubs.sv -f $(RTL_LIST)

# Check that every RTL file is as the formatter writes it
lint-format:
	@echo "lint: Verible format of $(RTL_LIST)"
	@status=0; for file in $$(cat $(RTL_LIST)); do \
	  verible-verilog-format --flagfile=rtl/lint/verible_format.flags --verify $$file > /dev/null || \
	    { echo "lint: $$file is not as the formatter writes it"; status=1; }; \
	done; exit $$status

test: test-unit test-top

test-unit:
	@SEED=$(SEED) BUILD=$(BUILD) UNIT_SEEDS="$(UNIT_SEEDS)" UNIT_DUTS="$(UNIT_DUTS)" \
	  dv/run_units.sh $(UNITS)

elab:
	@echo "elab: synthesis front end reads $(TOP)"
	$(call ELAB,$(TOP),syn/macro_stubs.sv,$(RTL_LIST))

# Rows of the mutant table whose unit test is named here take part, MUTANT_JOBS at a time
MUTANT_UNITS ?= $(UNITS)
MUTANT_JOBS ?= $(shell nproc)

mutants:
	@SEED=$(SEED) BUILD=$(BUILD) UNIT_DUTS="$(UNIT_DUTS)" MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(MUTANT_UNITS)

-include dv/tests/tests.mk
-include dv/tb/tb.mk
-include dv/gate/gate.mk
-include dv/coverage.mk
-include dv/model/model.mk
-include dv/formal/formal.mk
-include syn/synth.mk
-include syn/pnr/pnr.mk

clean:
	rm -rf $(BUILD)
