# Gate-level checks of the synthesized netlist

GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
GATE_RVT_MODELS ?= $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
GATE_OUT ?= $(BUILD)/gate
# The platform has models of the regular threshold cells only. The low
# threshold cells have the same logic, so their models are copies with the
# cell names changed, written into the build folder.
GATE_LVT_MODELS = $(patsubst %,$(GATE_OUT)/models/%,$(subst _RVT_,_LVT_,$(notdir $(GATE_RVT_MODELS))))
GATE_CELL_MODELS ?= $(GATE_RVT_MODELS) $(GATE_LVT_MODELS)
GATE_TEST ?= four_hot_loops
GATE_SEED ?= 1
GATE_TIME_LIMIT ?= 3600
GATE_JOBS ?= $(shell cores=$$(nproc 2>/dev/null || echo 1); echo $$((cores < 4 ? cores : 4)))
# Cycles of reset within which every control output must be known and idle
GATE_RESET_CYCLES ?= 4
# Cycles after reset in which they must stay known with the inputs idle
GATE_IDLE_CYCLES ?= 200

GATE_FILES = rtl/mnu_pkg.sv $(GATE_CELL_MODELS) $(MACRO_MODELS) $(GATE_NETLIST)

.PHONY: gate-test gate-models gate-netlist gate-reset gate-top

gate-test: gate-reset gate-top

# Copy each regular threshold model under the low threshold names
gate-models:
	@test -n "$(GATE_RVT_MODELS)" || { echo "gate: FAIL: no cell models under $(FLOW_HOME)/platforms/asap7/verilog/stdcell"; exit 1; }
	@mkdir -p $(GATE_OUT)/models
	@for model in $(GATE_RVT_MODELS); do \
	  copy=$(GATE_OUT)/models/$$(basename $$model | sed 's/_RVT_/_LVT_/'); \
	  sed -e 's/_ASAP7_75t_R\b/_ASAP7_75t_L/g' $$model > $$copy; \
	  grep -q '_ASAP7_75t_L\b' $$copy || { echo "gate: FAIL: no low threshold cell names in $$copy"; exit 1; }; \
	done

# Refuse a missing netlist or one older than the RTL
gate-netlist: gate-models
	@test -n "$(FLOW_HOME)" || { echo "gate: FAIL: FLOW_HOME is not set (the cell models are read from it)"; exit 1; }
	@test -n "$(GATE_RVT_MODELS)" || { echo "gate: FAIL: no cell models under $(FLOW_HOME)/platforms/asap7/verilog/stdcell"; exit 1; }
	@test -s $(GATE_NETLIST) || { echo "gate: FAIL: no netlist $(GATE_NETLIST), run make synth first"; exit 1; }
	@stale=$$(find $$(cat $(RTL_LIST)) $(RTL_LIST) -newer $(GATE_NETLIST) | head -n 1); \
	  test -z "$$stale" || { echo "gate: FAIL: $$stale is newer than $(GATE_NETLIST), run make synth again"; exit 1; }
	@echo "gate: netlist $(GATE_NETLIST), $$(grep -cE '_ASAP7_75t_[RL] ' $(GATE_NETLIST)) cells"

# Reset from unknown state, in four states
gate-reset: gate-netlist
	@mkdir -p $(GATE_OUT)/reset
	@echo "gate-reset: from X, control outputs known within $(GATE_RESET_CYCLES) cycles of reset, log in $(GATE_OUT)/reset/sim.log"
	@{ $(SIM_GATE_RUN) $(SIM_TOP_OPT) reset_x_tb $(GATE_FILES) dv/gate/reset_x_tb.sv \
	    +reset_cycles=$(GATE_RESET_CYCLES) +idle_cycles=$(GATE_IDLE_CYCLES) 2>&1; \
	  echo $$? > $(GATE_OUT)/reset/sim.status; } | tee $(GATE_OUT)/reset/sim.log | grep --line-buffered '^reset_x'
	@test "$$(cat $(GATE_OUT)/reset/sim.status)" = 0 || { echo "gate-reset: FAIL: the simulator exited with status $$(cat $(GATE_OUT)/reset/sim.status)"; tail -n 5 $(GATE_OUT)/reset/sim.log; exit 1; }
	@grep -q '^reset_x: PASS' $(GATE_OUT)/reset/sim.log || { echo "gate-reset: FAIL: no pass line in $(GATE_OUT)/reset/sim.log"; exit 1; }

# One top-level test through the C++ harness, at the ports only
gate-top: gate-netlist tests
	@echo "gate-top: building the harness on the netlist into $(GATE_OUT)/top"
	@$(MAKE) --no-print-directory tb-build TB_OUT=$(GATE_OUT)/top TB_RTL_F= TB_JOBS=$(GATE_JOBS) \
	  TB_RTL_FILES="$(GATE_FILES) dv/gate/obs_tied.sv" || { echo "gate-top: FAIL: the harness did not build"; exit 1; }
	@echo "gate-top: $(GATE_TEST) seed $(GATE_SEED), log in $(GATE_OUT)/top/$(GATE_TEST).s$(GATE_SEED).log"
	@start=$$(date +%s); \
	  timeout $(GATE_TIME_LIMIT) $(GATE_OUT)/top/obj_$(firstword $(TB_SIM))/Vtb_top --list $(TB_LIST) \
	    --test $(GATE_TEST) --seed $(GATE_SEED) --programs $(TESTS_OUT) --ports-only \
	    > $(GATE_OUT)/top/$(GATE_TEST).s$(GATE_SEED).log 2>&1; \
	  status=$$?; log=$(GATE_OUT)/top/$(GATE_TEST).s$(GATE_SEED).log; \
	  counts=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  cycles=$$(sed -n 's/^summary of .* after \([0-9]*\) cycles$$/\1/p' $$log | tail -n 1); \
	  secs=$$(( $$(date +%s) - start )); \
	  grep -E '^  t[0-9] ' $$log; \
	  if [ $$status -eq 124 ]; then echo "gate-top: FAIL: timed out after $(GATE_TIME_LIMIT) s"; exit 1; fi; \
	  if [ $$status -ne 0 ] || ! echo "$$counts" | grep -qE '^[1-9][0-9]* passed, 0 failed$$'; then \
	    echo "gate-top: FAIL: exit $$status, $${counts:-no closing count}"; grep -m 10 -E '^ERROR|%Error' $$log; exit 1; fi; \
	  echo "gate-top: $(GATE_TEST).s$(GATE_SEED) passed, $$counts, $$cycles cycles in $$secs s"
