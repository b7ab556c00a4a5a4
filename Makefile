# Minuet-IFU build

include tools/tools.mk
include tools/pnr.mk

RTL_LIST := rtl/mnu.f
TOP := mnu_top
BUILD := build
MACRO_MODELS := $(wildcard dv/macros/*.sv)
UNITS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))
# Units run on several seeds, unless SEED is given
ifeq ($(origin SEED),undefined)
UNIT_SEEDS ?= align=1,2,3,4,5 icache=1,7039,7057 itlb=1,7003 pred_sel=1,15 thread_ctl=1,7
endif
SEED ?= 1

.PHONY: all lint lint-verilator lint-slang test test-unit test-top elab mutants synth pnr model clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: Verilator -Wall on $(TOP)"
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt syn/macro_stubs.sv -f $(RTL_LIST)

lint-slang:
	@echo "lint: slang on $(TOP)"
	slang --top $(TOP) syn/macro_stubs.sv -f $(RTL_LIST)

test: test-unit test-top

test-unit:
	@SIM_RUN="$(SIM_RUN)" SIM_SEED_OPT="$(SIM_SEED_OPT)" SEED=$(SEED) BUILD=$(BUILD) \
	  UNIT_SEEDS="$(UNIT_SEEDS)" dv/run_units.sh $(UNITS)

elab:
	@echo "elab: synthesis front end reads $(TOP)"
	$(ELAB_CMD) --top $(TOP) --ours syn/macro_stubs.sv --empty-blackboxes -f $(RTL_LIST)

# Rows of the mutant table whose unit test is named here take part
MUTANT_UNITS ?= $(UNITS)

mutants:
	@SIM_RUN="$(SIM_RUN)" SIM_SEED_OPT="$(SIM_SEED_OPT)" BUILD=$(BUILD) \
	  dv/mutants/run.sh $(MUTANT_UNITS)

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
