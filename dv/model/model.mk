# Murphi models of the instruction cache miss protocol
#
# Included by the top Makefile. Not part of CI: the two models take about three minutes together on
# eight cores.

MODEL_DIR := dv/model
MODEL_BUILD := build/model
MODELS := miss_msgs miss_pipe

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -std=c11 -O2 -mcx16

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

# Generate, compile and run one verifier; it exits non-zero on a failed property
$(addprefix model-,$(MODELS)): model-%: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	@echo "model $*: generating verifier"
	$(RUMUR) --deadlock-detection stuck $< --output $(MODEL_BUILD)/$*.c
	$(MODEL_CC) $(MODEL_CFLAGS) $(MODEL_BUILD)/$*.c -o $(MODEL_BUILD)/$* -lpthread
	@echo "model $*: checking"
	$(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1 || { tail -40 $(MODEL_BUILD)/$*.log; exit 1; }
	@grep -E "cover|No error found|states," $(MODEL_BUILD)/$*.log
