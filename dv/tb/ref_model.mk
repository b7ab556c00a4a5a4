# Reference model self-test

REF_MODEL_BUILD ?= build/refmodel
REF_MODEL_CXX ?= g++
REF_MODEL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra
REF_MODEL_SOURCES := dv/tb/ref_model.cpp dv/tb/ref_policy.cpp dv/tb/ref_model_selftest.cpp
REF_MODEL_HEADERS := dv/tb/ref_model.h dv/tb/tb_types.h sw/mnu_regs.h

.PHONY: ref-model-selftest

$(REF_MODEL_BUILD)/ref_model_selftest: $(REF_MODEL_SOURCES) $(REF_MODEL_HEADERS)
	@mkdir -p $(REF_MODEL_BUILD)
	$(REF_MODEL_CXX) $(REF_MODEL_CXXFLAGS) -Idv/tb -Isw -o $@ $(REF_MODEL_SOURCES)

ref-model-selftest: $(REF_MODEL_BUILD)/ref_model_selftest
	@echo "ref-model-selftest: running"
	$(REF_MODEL_BUILD)/ref_model_selftest
