# Top-level testbench: model self-tests, harness build and test runs

# The test programs come from dv/tests/tests.mk, which must be included first
ifndef TESTS_OUT
$(error dv/tests/tests.mk must be included before dv/tb/tb.mk)
endif

TB_DIR := dv/tb
TB_OUT ?= $(BUILD)/tb
REF_MODEL_BUILD ?= $(TB_OUT)/ref_model

include dv/tb/ref_model.mk
TB_CXX ?= g++
TB_JOBS ?= $(shell nproc)
TB_RUN_JOBS ?= $(shell nproc)
TB_LIST ?= $(TB_DIR)/tests.list

# The harness builds with the simulator's Verilator-compatible front end when
# there is one. TB_SIM=$(TB_VERILATOR) builds it with Verilator instead, which
# also takes coverage options in TB_SIM_FLAGS.
TB_VERILATOR ?= verilator
TB_SIM ?= $(if $(SIM_VERILATE),$(SIM_VERILATE),$(TB_VERILATOR))
TB_SIM_FLAGS ?=
TB_OPT ?= -O2
TB_OBJ := $(TB_OUT)/obj_$(firstword $(TB_SIM))
TB_BIN := $(TB_OBJ)/Vtb_top

# RTL under test: the block's file list and the macro models
TB_RTL_F ?= $(wildcard rtl/mnu.f)
TB_RTL_FILES ?= $(wildcard dv/macros/*.sv) $(shell cat dv/formal/bind.f)
TB_RTL_INPUTS := $(if $(TB_RTL_F),-f $(TB_RTL_F)) $(TB_RTL_FILES)
TB_RTL_DEPS := $(if $(TB_RTL_F),$(TB_RTL_F) $(shell cat $(TB_RTL_F))) $(TB_RTL_FILES)

TB_MODEL_SOURCES := $(addprefix $(TB_DIR)/,checker.cpp riscv.cpp memory.cpp commit_log.cpp program.cpp \
  backend.cpp axi_l2.cpp l2_tlb.cpp reg_driver.cpp monitor.cpp test_list.cpp ref_model.cpp ref_policy.cpp)
TB_MODEL_SOURCES += $(TB_DIR)/vm_cover.cpp
TB_MODEL_SOURCES += $(TB_DIR)/review_cases.cpp
TB_MODEL_SOURCES += $(TB_DIR)/ready_bounds.cpp
TB_MODEL_SOURCES += $(TB_DIR)/held_stalls.cpp
TB_HEADERS := $(wildcard $(TB_DIR)/*.h) sw/mnu_regs.h
TB_CXXFLAGS := -std=c++17 -O2 -g -Wall -Wextra -Werror -Isw

.PHONY: tb-selftest tb-build tb-prebuild tb-test test-top

# Model self-test, run against the built test programs
$(TB_OUT)/rvc_pairs.bin: $(TESTS_DIR)/cases/rvc_pairs.S
	@mkdir -p $(TB_OUT)
	$(TESTS_CC) $(TESTS_ARCH) -c $< -o $(TB_OUT)/rvc_pairs.o
	$(TESTS_OBJCOPY) -O binary -j .text $(TB_OUT)/rvc_pairs.o $@

$(TB_OUT)/selftest: $(TB_MODEL_SOURCES) $(TB_DIR)/fake_frontend.cpp $(TB_DIR)/selftest.cpp $(TB_HEADERS)
	@mkdir -p $(TB_OUT)
	$(TB_CXX) $(TB_CXXFLAGS) -o $@ $(TB_MODEL_SOURCES) $(TB_DIR)/fake_frontend.cpp $(TB_DIR)/selftest.cpp

tb-selftest: $(TB_OUT)/selftest $(TB_OUT)/rvc_pairs.bin tests
	@echo "tb-selftest: running"
	$(TB_OUT)/selftest --programs $(TESTS_OUT) --rvc-pairs $(TB_OUT)/rvc_pairs.bin

# Harness build; random initial state comes from the seed at run time
$(TB_BIN): $(TB_DIR)/tb_top.sv $(TB_DIR)/tb_main.cpp $(TB_MODEL_SOURCES) $(TB_HEADERS) $(TB_RTL_DEPS)
	@mkdir -p $(TB_OBJ)
	@echo "tb-build: $(firstword $(TB_SIM)) into $(TB_OBJ)"
	$(TB_SIM) --cc --exe --build -j $(TB_JOBS) --assert --x-assign unique --x-initial unique $(TB_SIM_FLAGS) \
	  --output-split 20000 -Wno-fatal --top-module tb_top -Mdir $(TB_OBJ) -o Vtb_top \
	  -CFLAGS "-std=c++17 $(TB_OPT) -I$(abspath $(TB_DIR)) -I$(abspath sw)" \
	  $(TB_RTL_INPUTS) $(TB_DIR)/tb_top.sv $(abspath $(TB_MODEL_SOURCES) $(TB_DIR)/tb_main.cpp) \
	  > $(TB_OBJ)/build.log 2>&1 || { tail -n 40 $(TB_OBJ)/build.log; exit 1; }

tb-build: $(TB_BIN)

test-top: tb-test

# Everything that make test-top builds, for a parallel make ahead of it
tb-prebuild: tests $(TB_OUT)/selftest $(TB_OUT)/rvc_pairs.bin $(REF_MODEL_BUILD)/ref_model_selftest tb-build

# TB_TESTS names a subset of the list, and TB_RUN_JOBS runs go at once
tb-test: ref-model-selftest tb-selftest tb-build tests
	@TB_BIN=$(TB_BIN) TB_LIST=$(TB_LIST) TESTS_OUT=$(TESTS_OUT) TB_LOGS=$(TB_OUT)/logs TB_RUN_JOBS=$(TB_RUN_JOBS) \
	  $(TB_DIR)/run_top.sh $(TB_TESTS)

# Seed sweep of one test outside CI, a few runs at a time:
# make tb-sweep SWEEP_TEST=predecode_cost SWEEP_FIRST=7001 SWEEP_COUNT=60 SWEEP_JOBS=3
SWEEP_TEST ?= predecode_cost
SWEEP_FIRST ?= 7001
SWEEP_COUNT ?= 60
SWEEP_JOBS ?= 3

.PHONY: tb-sweep
tb-sweep: ref-model-selftest tb-selftest tb-build tests
	@TB_BIN=$(TB_BIN) TB_LIST=$(TB_LIST) TESTS_OUT=$(TESTS_OUT) TB_LOGS=$(TB_OUT)/sweep \
	  $(TB_DIR)/sweep.sh $(SWEEP_TEST) $(SWEEP_FIRST) $(SWEEP_COUNT) $(SWEEP_JOBS)
