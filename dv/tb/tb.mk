# Top-level testbench: self-test of the models, Verilator build and test runs

# The test programs come from dv/tests/tests.mk, which must be included first
ifndef TESTS_OUT
$(error dv/tests/tests.mk must be included before dv/tb/tb.mk)
endif

TB_DIR := dv/tb
TB_OUT := build/tb
TB_VERILATOR ?= verilator
TB_CXX ?= g++
TB_JOBS ?= $(shell nproc)
TB_LIST ?= $(TB_DIR)/tests.list
TB_TESTS ?= $(shell sed -e 's/\#.*//' $(TB_LIST) | awk 'NF { print $$1 }')

# RTL under test: the block's file list and the macro models
TB_RTL_F ?= $(wildcard rtl/mnu.f)
TB_RTL_FILES ?= $(wildcard dv/macros/*.sv)
TB_RTL_INPUTS := $(if $(TB_RTL_F),-f $(TB_RTL_F)) $(TB_RTL_FILES)
TB_RTL_DEPS := $(if $(TB_RTL_F),$(TB_RTL_F) $(shell cat $(TB_RTL_F))) $(TB_RTL_FILES)

TB_MODEL_SOURCES := $(addprefix $(TB_DIR)/,checker.cpp riscv.cpp memory.cpp commit_log.cpp program.cpp \
  backend.cpp axi_l2.cpp l2_tlb.cpp reg_driver.cpp monitor.cpp test_list.cpp)
TB_HEADERS := $(wildcard $(TB_DIR)/*.h)
TB_CXXFLAGS := -std=c++17 -O2 -g -Wall -Wextra -Werror

.PHONY: tb-selftest tb-build tb-test test-top

# Model self-test, run against the built test programs
$(TB_OUT)/rvc_pairs.bin: $(TB_DIR)/rvc_pairs.S
	@mkdir -p $(TB_OUT)
	$(TESTS_CC) $(TESTS_ARCH) -c $< -o $(TB_OUT)/rvc_pairs.o
	$(TESTS_OBJCOPY) -O binary -j .text $(TB_OUT)/rvc_pairs.o $@

$(TB_OUT)/selftest: $(TB_MODEL_SOURCES) $(TB_DIR)/fake_frontend.cpp $(TB_DIR)/selftest.cpp $(TB_HEADERS)
	@mkdir -p $(TB_OUT)
	$(TB_CXX) $(TB_CXXFLAGS) -o $@ $(TB_MODEL_SOURCES) $(TB_DIR)/fake_frontend.cpp $(TB_DIR)/selftest.cpp

tb-selftest: $(TB_OUT)/selftest $(TB_OUT)/rvc_pairs.bin tests
	$(TB_OUT)/selftest --programs $(TESTS_OUT) --rvc-pairs $(TB_OUT)/rvc_pairs.bin

# Harness build; random initial state comes from the seed at run time
$(TB_OUT)/obj/Vtb_top: $(TB_DIR)/tb_top.sv $(TB_DIR)/tb_main.cpp $(TB_MODEL_SOURCES) $(TB_HEADERS) $(TB_RTL_DEPS)
	@mkdir -p $(TB_OUT)/obj
	$(TB_VERILATOR) --cc --exe --build -j $(TB_JOBS) --assert --x-assign unique --x-initial unique \
	  --output-split 20000 -Wno-fatal --top-module tb_top -Mdir $(TB_OUT)/obj -o Vtb_top \
	  -CFLAGS "-std=c++17 -O2 -I$(abspath $(TB_DIR))" \
	  $(TB_RTL_INPUTS) $(TB_DIR)/tb_top.sv $(abspath $(TB_MODEL_SOURCES) $(TB_DIR)/tb_main.cpp)

tb-build: $(TB_OUT)/obj/Vtb_top

test-top: tb-test

# Each test writes its own log; a failing one shows its errors and summary
tb-test: tb-selftest tb-build tests
	@passed=0; failed=0; \
	for test in $(TB_TESTS); do \
	  echo "tb: $$test"; \
	  if $(TB_OUT)/obj/Vtb_top --list $(TB_LIST) --test $$test --programs $(TESTS_OUT) \
	      > $(TB_OUT)/$$test.log 2>&1; then \
	    passed=$$((passed + 1)); \
	    sed -n '/^summary/,$$p' $(TB_OUT)/$$test.log; \
	  else \
	    failed=$$((failed + 1)); \
	    grep -m 20 -E '^ERROR|%Error|%Warning' $(TB_OUT)/$$test.log; \
	    sed -n '/^summary/,$$p' $(TB_OUT)/$$test.log; \
	    echo "tb: $$test failed, see $(TB_OUT)/$$test.log"; \
	  fi; \
	done; \
	echo "tests: $$passed passed, $$failed failed"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
