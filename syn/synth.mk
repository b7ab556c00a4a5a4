# Synthesis of the design, or of one unit with UNIT=mnu_xxx

SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
# Map to regular and low threshold cells, so synthesis can speed up the paths
# that need it with low threshold cells
SYNTH_VTS ?= RVT LVT
SYNTH_CELL_LIBS ?= $(foreach vt,$(SYNTH_VTS),$(addprefix $(SYNTH_LIB_DIR)/, \
  asap7sc7p5t_SEQ_$(vt)_SS_nldm_220123.lib \
  asap7sc7p5t_INVBUF_$(vt)_SS_nldm_220122.lib.gz \
  asap7sc7p5t_SIMPLE_$(vt)_SS_nldm_211120.lib.gz \
  asap7sc7p5t_AO_$(vt)_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_$(vt)_SS_nldm_211120.lib.gz))
SYNTH_MACRO_SHAPES ?= 64x256 64x21 64x25 256x256 256x32 2048x39
SYNTH_MACRO_LIBS ?= $(foreach shape,$(SYNTH_MACRO_SHAPES),$(SYNTH_LIB_DIR)/fakeram7_$(shape).lib)
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
# Slew in ps that synthesis buffers every net to. It lies below the lowest
# limit of the cells and macros (227 ps at the fakeram pins), because the
# reports time some nets well above the aim.
SYNTH_MAX_SLEW ?= 160
SYNTH_THREADS ?= $(shell nproc 2>/dev/null || echo 1)
# Folder for the inner stages that guide the equivalence checker, empty for none
SYNTH_STAGES ?=
# Modules whose borders stay in the netlist, each built in place
SYNTH_KEEP ?=

UNIT ?=
SYNTH_TOP = $(if $(UNIT),$(UNIT),$(TOP))
SYNTH_OUT ?= $(BUILD)/synth$(if $(UNIT),/$(UNIT))
SYNTH_TARGET ?= make synth$(if $(UNIT), UNIT=$(UNIT))

# A unit with a budget takes the clock and its own port budget, any other run
# the top-level constraints
SYNTH_BUDGET = $(if $(UNIT),$(wildcard syn/budgets/$(UNIT).sdc))
SYNTH_SDC ?= $(if $(SYNTH_BUDGET),$(SYNTH_OUT)/constraints.sdc,syn/mnu.sdc)

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set (the ASAP7 platform is read from it)"; exit 1; }
	@echo "synth: $(SYNTH_TOP) into $(SYNTH_OUT)"
	@mkdir -p $(SYNTH_OUT)
	@rm -rf $(SYNTH_OUT)/summary.txt $(SYNTH_OUT)/synth.status $(SYNTH_STAGES)
	@$(if $(SYNTH_BUDGET),cat syn/clock.sdc $(SYNTH_BUDGET) > $(SYNTH_OUT)/constraints.sdc)
	@echo "synth: constraints $(if $(SYNTH_BUDGET),syn/clock.sdc and $(SYNTH_BUDGET),$(SYNTH_SDC))"
	@{ $(SYNTH_CMD) $(SYNTH_SCRIPT) \
	  top=$(SYNTH_TOP) \
	  files=$(RTL_LIST) \
	  sdc=$(SYNTH_SDC) \
	  out=$(SYNTH_OUT) \
	  "target=$(SYNTH_TARGET)" \
	  "cell_libs=$(SYNTH_CELL_LIBS)" \
	  "macro_libs=$(SYNTH_MACRO_LIBS)" \
	  "dont_use=$(SYNTH_DONT_USE)" \
	  threads=$(SYNTH_THREADS) \
	  max_slew=$(SYNTH_MAX_SLEW) \
	  $(if $(SYNTH_KEEP),"keep=$(SYNTH_KEEP)") \
	  $(if $(SYNTH_STAGES),stages=$(SYNTH_STAGES)) \
	  2>&1; echo $$? > $(SYNTH_OUT)/synth.status; } | tee $(SYNTH_OUT)/synth.log
	@test "$$(cat $(SYNTH_OUT)/synth.status)" = 0 || { echo "synth: FAIL: synthesis of $(SYNTH_TOP) exited with status $$(cat $(SYNTH_OUT)/synth.status)"; exit 1; }
	@test -s $(SYNTH_OUT)/summary.txt || { echo "synth: FAIL: no summary in $(SYNTH_OUT)"; exit 1; }

# Port budgets of the units that make pnr lays out, from a run of the whole
# design that keeps their borders in place

BUDGET_OUT = $(BUILD)/budgets
BUDGET_UNITS ?= $(PNR_UNITS)
# A unit to budget alone against the committed budgets of its neighbours,
# which stay as they are
BUDGET_NEW ?=
BUDGET_KEEP = $(strip $(BUDGET_UNITS) $(filter-out $(BUDGET_UNITS),$(BUDGET_NEW)))
BUDGET_THREADS ?= $(SYNTH_THREADS)
BUDGET_GRID ?= 5
# Time in ps that each port on a path keeps for its buffer and wire before the
# rest of the period is shared
BUDGET_ALLOWANCE ?= 50
# Delay in ps that each side of a border counts as at least, when the slack of
# its path is shared
BUDGET_FLOOR ?= 500
# Earliest change at a border in ps after the clock at the registers: the
# receiving unit assumes it and the driving unit is held to it
BUDGET_MIN_DELAY ?= 0
# Every unit input is driven by a buffer, and every output drives about 55 um
# of signal wire (0.17 fF/um) and the input of the next unit's port buffer
BUDGET_DRIVING_CELL ?= BUFx4_ASAP7_75t_R
BUDGET_DRIVING_PIN ?= Y
BUDGET_LOAD ?= 10
# Resets reach every unit from the top's port through a buffer tree, and the
# whole design leaves them untimed, so each unit takes the top-level budget on them
BUDGET_RESETS ?= rst_ni

.PHONY: budgets budget-times

budgets: budget-times
	@$(PNR_PYTHON) syn/budgets.py --times $(BUDGET_OUT)/times.txt \
	  --clock-sdc syn/clock.sdc --top-sdc syn/mnu.sdc --out syn/budgets \
	  --report $(BUDGET_OUT)/report.txt --grid $(BUDGET_GRID) --allowance $(BUDGET_ALLOWANCE) \
	  --floor $(BUDGET_FLOOR) --min-delay $(BUDGET_MIN_DELAY) \
	  --driving-cell $(BUDGET_DRIVING_CELL) --driving-pin $(BUDGET_DRIVING_PIN) \
	  --load $(BUDGET_LOAD) $(addprefix --clock ,$(EQUIV_CLOCKS)) $(addprefix --reset ,$(BUDGET_RESETS)) \
	  $(addprefix --new ,$(BUDGET_NEW)) $(BUDGET_KEEP)

budget-times:
	@test -n "$(PNR_OPENROAD_EXE)" || { echo "budgets: FAIL: the router is not installed"; exit 1; }
	@$(MAKE) --no-print-directory synth UNIT= SYNTH_OUT=$(BUDGET_OUT)/synth \
	  SYNTH_KEEP="$(BUDGET_KEEP)" SYNTH_THREADS=$(BUDGET_THREADS) \
	  SYNTH_TARGET="make budgets$(if $(BUDGET_NEW), BUDGET_NEW=$(BUDGET_NEW))"
	@echo "budgets: timing the unit borders, log in $(BUDGET_OUT)/times.log"
	@BORDER_NETLIST=$(BUDGET_OUT)/synth/$(TOP).v BORDER_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" \
	  BORDER_SDC=$(SYNTH_SDC) BORDER_TOP=$(TOP) BORDER_MODULES="$(BUDGET_KEEP)" \
	  BORDER_ALLOWANCE=$(BUDGET_ALLOWANCE) BORDER_OUT=$(BUDGET_OUT)/times.txt \
	  $(PNR_OPENROAD_EXE) -exit syn/border_times.tcl > $(BUDGET_OUT)/times.log 2>&1; \
	  status=$$?; grep '^budgets: ' $(BUDGET_OUT)/times.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^budgets: wrote' $(BUDGET_OUT)/times.log; then \
	    echo "budgets: FAIL: the border timing stopped"; tail -5 $(BUDGET_OUT)/times.log; exit 1; fi
