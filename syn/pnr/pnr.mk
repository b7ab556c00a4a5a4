# Place and route, unit by unit, with UNIT=mnu_xxx for one unit
#
# After the layouts and their table, make pnr proves every routed netlist
# equal to the RTL (pnr-equiv) and, without UNIT, runs the gate-level test on
# the netlist of make synth (gate-test), after checking that the units hold
# every block of the top (pnr-cover). It fails if any unit misses or any
# check fails, after running them all.

# Every unit of the top, with the aligner as its three parts: one thread's
# aligner (four in the design, laid out whole with its window buffer, cut and
# queue), one parcel decoder (32 in the design) and their shared logic
PNR_UNITS ?= mnu_thread_ctl mnu_pred_sel mnu_stream_pred mnu_path_ras mnu_pred_train mnu_ftq \
  mnu_fetch_sel mnu_itlb mnu_icache mnu_align_thread mnu_predecode mnu_align_share mnu_pd_check \
  mnu_deliver
PNR_CONFIG ?= syn/pnr/config.mk
PNR_CORES ?= $(shell cores=$$(nproc 2>/dev/null || echo 1); echo $$((cores < 4 ? cores : 4)))
PNR_PYTHON ?= python3
PNR_OUT = $(BUILD)/pnr
comma := ,
PNR_LIST = $(if $(UNIT),$(UNIT),$(PNR_UNITS))

EQUIV_OUT ?= $(BUILD)/equiv
EQUIV_CLOCKS ?= clk_i
EQUIV_BUDGET ?= 3600

.PHONY: pnr pnr-unit pnr-cover pnr-equiv pnr-hold-split

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set (the flow scripts and ASAP7 are read from it)"; exit 1; }
	@test -n "$(PNR_OPENROAD_EXE)" || { echo "pnr: FAIL: the router is not installed"; exit 1; }
	@$(if $(UNIT),true,for tool in $(TESTS_CC) $(TESTS_SPIKE); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "pnr: FAIL: $$tool is not installed, and the gate-level test needs it to build its program (.ci/run installs it)"; exit 1; }; \
	done)
	@status=0; \
	for unit in $(PNR_LIST); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	$(PNR_PYTHON) syn/pnr/pnr_table.py --clock-sdc syn/clock.sdc --table $(PNR_OUT)/table.txt $(PNR_OUT) $(PNR_LIST) || status=1; \
	$(MAKE) --no-print-directory pnr-equiv || status=1; \
	$(if $(UNIT),echo "pnr: the coverage check and the gate-level test are not run for one unit (make pnr-cover, make gate-test)";, \
	  $(MAKE) --no-print-directory pnr-cover || status=1; \
	  $(MAKE) --no-print-directory gate-test || status=1;) \
	if [ $$status -ne 0 ]; then echo "pnr: FAIL"; else echo "pnr: every unit laid out, met and proved$(if $(UNIT),,$(comma) every block held by a unit$(comma) and the gate-level test passed)"; fi; \
	exit $$status

# Check that the units of PNR_UNITS, as each is built alone, hold every block of the top
pnr-cover:
	@$(PNR_PYTHON) syn/pnr/coverage.py --top $(TOP) --rtl-list $(RTL_LIST) --stubs syn/macro_stubs.sv \
	  --work $(PNR_OUT)/coverage $(PNR_UNITS)

pnr-unit:
	@test -s syn/budgets/$(PNR_UNIT).sdc || { echo "pnr: FAIL: $(PNR_UNIT) has no port budget in syn/budgets (make budgets)"; exit 1; }
	@rm -rf $(PNR_OUT)/$(PNR_UNIT)
	@echo "pnr: $(PNR_UNIT): synthesis, log in $(BUILD)/synth/$(PNR_UNIT)/synth.log"
	@$(MAKE) --no-print-directory synth UNIT=$(PNR_UNIT) SYNTH_THREADS=$(PNR_CORES) \
	  SYNTH_STAGES=$(BUILD)/synth/$(PNR_UNIT)/stages
	@echo "pnr: $(PNR_UNIT): layout on $(PNR_CORES) cores, log in $(PNR_OUT)/$(PNR_UNIT)/flow.log"
	@mkdir -p $(PNR_OUT)/$(PNR_UNIT)
	@{ $(MAKE) --no-print-directory -C $(PNR_OUT)/$(PNR_UNIT) -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	    DESIGN_NAME=$(PNR_UNIT) \
	    WORK_HOME=$(abspath $(PNR_OUT)/$(PNR_UNIT)) \
	    SYNTH_NETLIST_FILES=$(abspath $(BUILD)/synth/$(PNR_UNIT)/$(PNR_UNIT).v) \
	    SDC_FILE=$(abspath $(BUILD)/synth/$(PNR_UNIT)/constraints.sdc) \
	    OPENROAD_EXE=$(PNR_OPENROAD_EXE) \
	    NUM_CORES=$(PNR_CORES) \
	    finish 2>&1; echo $$? > $(PNR_OUT)/$(PNR_UNIT)/flow.status; } \
	  | tee $(PNR_OUT)/$(PNR_UNIT)/flow.log | grep --line-buffered '^Running' | sed -u 's/^/pnr: $(PNR_UNIT): /'
	@test "$$(cat $(PNR_OUT)/$(PNR_UNIT)/flow.status)" = 0 || { echo "pnr: FAIL: $(PNR_UNIT): the flow stopped with status $$(cat $(PNR_OUT)/$(PNR_UNIT)/flow.status)"; tail -5 $(PNR_OUT)/$(PNR_UNIT)/flow.log; exit 1; }

# Prove each routed netlist equal to the RTL, guided by the stages of its synthesis
pnr-equiv:
	@test -n "$(FLOW_HOME)" || { echo "pnr-equiv: FLOW_HOME is not set (the libraries are read from it)"; exit 1; }
	@mkdir -p $(EQUIV_OUT)
	@status=0; \
	for unit in $(PNR_LIST); do \
	  rm -f $(EQUIV_OUT)/$$unit/result.txt; \
	  $(EQUIV_UNIT_CMD) --unit $$unit \
	    --netlist $(PNR_OUT)/$$unit/results/asap7/$$unit/base/6_final.v \
	    --rtl-list $(RTL_LIST) --stages $(BUILD)/synth/$$unit/stages --work $(EQUIV_OUT)/$$unit \
	    $(addprefix --clock ,$(EQUIV_CLOCKS)) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	    --threads $(PNR_CORES) --budget $(EQUIV_BUDGET) || status=1; \
	done; \
	for unit in $(PNR_LIST); do \
	  if [ -s $(EQUIV_OUT)/$$unit/result.txt ]; then cat $(EQUIV_OUT)/$$unit/result.txt; \
	  else echo "$$unit FAIL no result"; fi; \
	done > $(EQUIV_OUT)/table.txt; \
	echo "pnr-equiv: routed netlists of $(PNR_OUT) against $(RTL_LIST)"; \
	sed 's/^/  /' $(EQUIV_OUT)/table.txt; \
	if grep -qv '^[^ ]* PROVED ' $(EQUIV_OUT)/table.txt; then status=1; fi; \
	if [ $$status -ne 0 ]; then echo "pnr-equiv: FAIL"; else echo "pnr-equiv: every unit proved"; fi; \
	exit $$status

# Split the hold endpoints of a laid-out unit before hold repair, read from the
# snapshot that clock tree synthesis writes. HOLD_SPLIT_TRIAL=PS instead repairs
# hold on it at that uncertainty and counts the buffers.
PNR_SNAPSHOT = $(PNR_OUT)/$(UNIT)/results/asap7/$(UNIT)/base/4_1_pre_repair_hold_setup.odb

pnr-hold-split:
	@test -n "$(FLOW_HOME)" || { echo "pnr-hold-split: FLOW_HOME is not set (the flow scripts are read from it)"; exit 1; }
	@test -n "$(PNR_OPENROAD_EXE)" || { echo "pnr-hold-split: FAIL: the router is not installed"; exit 1; }
	@test -n "$(UNIT)" || { echo "pnr-hold-split: name one unit with UNIT="; exit 1; }
	@test -s $(PNR_SNAPSHOT) || { echo "pnr-hold-split: FAIL: no snapshot before hold repair in $(PNR_OUT)/$(UNIT) (run make pnr UNIT=$(UNIT))"; exit 1; }
	@echo "pnr-hold-split: $(UNIT)$(if $(HOLD_SPLIT_TRIAL), trial repair at $(HOLD_SPLIT_TRIAL) ps), log in $(PNR_OUT)/$(UNIT)/hold_split.log"
	@$(MAKE) --no-print-directory -C $(PNR_OUT)/$(UNIT) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  DESIGN_NAME=$(UNIT) \
	  WORK_HOME=$(abspath $(PNR_OUT)/$(UNIT)) \
	  SYNTH_NETLIST_FILES=$(abspath $(BUILD)/synth/$(UNIT)/$(UNIT).v) \
	  SDC_FILE=$(abspath $(BUILD)/synth/$(UNIT)/constraints.sdc) \
	  OPENROAD_EXE=$(PNR_OPENROAD_EXE) \
	  NUM_CORES=$(PNR_CORES) \
	  RUN_SCRIPT=$(abspath syn/pnr/hold_split.tcl) \
	  run > $(PNR_OUT)/$(UNIT)/hold_split.log 2>&1; \
	  status=$$?; grep '^pnr: ' $(PNR_OUT)/$(UNIT)/hold_split.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^pnr: wrote' $(PNR_OUT)/$(UNIT)/hold_split.log; then \
	    echo "pnr-hold-split: FAIL: $(UNIT)"; tail -5 $(PNR_OUT)/$(UNIT)/hold_split.log; exit 1; fi
