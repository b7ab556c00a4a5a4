# Formal proofs (SymbiYosys), one task per line of the report

FORMAL_OUT ?= $(or $(BUILD),build)/formal
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 900

.PHONY: formal

formal:
	@FORMAL_OUT=$(FORMAL_OUT) FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) \
	  dv/formal/run_formal.sh
