# Line and branch coverage of the RTL over the unit and top-level tests

COV_OUT := $(BUILD)/coverage
COV_JOBS ?= $(shell nproc)
COV_MIN ?= 90
COV_VERILATOR ?= verilator
COV_FLAGS := --coverage-line --coverage-user
# The predecode raise testbench of the aligner is left out: its coverage build held over 12 GB and had not
# finished after 12 minutes, which the machine cannot carry beside the other builds. It still runs in make test.
COV_SKIP_UNITS ?= align_redirect
COV_UNITS ?= $(filter-out $(COV_SKIP_UNITS),$(UNITS))
COV_EXCLUSIONS := dv/coverage_exclusions.txt

# Cover points of the test plan, bound into every build after the RTL, whose
# package they use. A bind whose module a unit testbench lacks is ignored there.
COV_POINTS := $(sort $(wildcard dv/coverage/cover/*.sv))

# The harness is built by tb.mk into a folder of its own, with the dump hook
# bound into its top. Its build runs compile jobs of its own beside the unit builds.
COV_TB_OUT := $(COV_OUT)/tb
COV_TB_BIN := $(COV_TB_OUT)/obj_$(firstword $(COV_VERILATOR))/Vtb_top
COV_TB_JOBS ?= $(COV_JOBS)
COV_HOOK := dv/coverage/coverage_dump.sv dv/coverage/coverage_dump.cpp $(COV_POINTS)

# Cut the model's functions at 2,000 statements. Verilator otherwise leaves functions of up to
# 55,000 lines in the harness and in the aligner's testbench, and the compiler takes minutes over each.
COV_SPLIT ?= --output-split-cfuncs 2000

# The harness compiles each generated file on its own, where --build -j N would join them into N
# groups. Its generated code is optimized by the make variables of Verilator's makefile rather than
# by -CFLAGS, whose -O2 would also reach the code that runs once at start-up (Verilator's slow files,
# 13,800 lines of coverage set-up among them). Once -MAKEFLAGS is given, Verilator no longer passes
# its -j to make, so it is given here as well.
COV_TB_BUILD ?= --output-groups 0 -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 -MAKEFLAGS -j$(COV_TB_JOBS)
COV_TB_FLAGS := $(COV_FLAGS) $(COV_SPLIT) $(COV_TB_BUILD) dv/coverage/coverage_dump.sv $(abspath dv/coverage/coverage_dump.cpp)

# Sub-makes read the same top makefile as this one
COV_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

COV_UNIT_BINS := $(foreach unit,$(COV_UNITS),$(COV_OUT)/unit/$(unit)/obj/Vtb_$(unit))

.PHONY: coverage coverage-build coverage-harness

coverage: tests
	@mkdir -p $(COV_OUT)
	@echo "coverage: building $(words $(COV_UNITS)) unit testbenches and the harness with $(COV_JOBS) jobs"
	@$(COV_MAKE) -k -j$(COV_JOBS) coverage-build || \
	  echo "coverage: some builds failed, their runs count as failed"
	@COV_OUT=$(COV_OUT) COV_JOBS=$(COV_JOBS) COV_MIN=$(COV_MIN) COV_UNITS="$(COV_UNITS)" \
	  COV_TESTS="$(COV_TESTS)" COV_EXCLUSIONS=$(COV_EXCLUSIONS) COV_TB_BIN=$(COV_TB_BIN) \
	  COV_POINTS="$(COV_POINTS)" TB_LIST=$(TB_LIST) TESTS_OUT=$(TESTS_OUT) SEED=$(SEED) dv/coverage/run.sh

coverage-build: coverage-harness $(COV_UNIT_BINS)

# Rebuild the harness when the hook changes
ifeq ($(TB_OUT),$(COV_TB_OUT))
ifdef TB_BIN
$(TB_BIN): $(COV_HOOK)
endif
endif

coverage-harness:
	@+$(COV_MAKE) -s tb-build TB_SIM=$(COV_VERILATOR) TB_OUT=$(COV_TB_OUT) TB_OPT= \
	  TB_SIM_FLAGS="$(COV_TB_FLAGS)" TB_RTL_FILES="$(TB_RTL_FILES) $(COV_POINTS)" TB_JOBS=$(COV_TB_JOBS) || { rm -f $(COV_TB_BIN); exit 1; }
	@echo "coverage: harness ready"

# Unit testbench with its own main, which writes the data also after $fatal.
# A failed build leaves no binary behind, so its run fails. Options in a file list
# (+incdir+DIR) are no prerequisites, and the shared bench files of dv/unit/common are.
define cov_unit_rules
$(COV_OUT)/unit/$(1)/obj/Vtb_$(1): dv/unit/$(1)/tb.f $(filter-out +%,$(shell cat dv/unit/$(1)/tb.f)) \
  $(wildcard dv/unit/common/*.svh) dv/coverage/unit_main.cpp dv/coverage.mk $(COV_POINTS)
	@rm -rf $(COV_OUT)/unit/$(1)/obj
	@mkdir -p $(COV_OUT)/unit/$(1)/obj
	@echo "coverage: unit $(1): building"
	@$(COV_VERILATOR) --cc --exe --timing --assert $(COV_FLAGS) $(COV_SPLIT) -Wno-fatal -f dv/unit/$(1)/tb.f \
	  $(COV_POINTS) --top tb_$(1) -Mdir $(COV_OUT)/unit/$(1)/obj -o Vtb_$(1) -CFLAGS -DVM_TOP=Vtb_$(1) \
	  $(abspath dv/coverage/unit_main.cpp) > $(COV_OUT)/unit/$(1)/build.log 2>&1 || \
	  { tail -n 20 $(COV_OUT)/unit/$(1)/build.log; exit 1; }
	@+$(MAKE) --no-print-directory -C $(COV_OUT)/unit/$(1)/obj -f Vtb_$(1).mk \
	  >> $(COV_OUT)/unit/$(1)/build.log 2>&1 || \
	  { tail -n 20 $(COV_OUT)/unit/$(1)/build.log; rm -f $$@; exit 1; }
	@echo "coverage: unit $(1): built"
endef

$(foreach unit,$(COV_UNITS),$(eval $(call cov_unit_rules,$(unit))))
