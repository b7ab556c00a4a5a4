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
SYNTH_SDC ?= syn/mnu.sdc
# Slew in ps that synthesis buffers every net to. It lies below the lowest
# limit of the cells and macros (227 ps at the fakeram pins), because the
# reports time some nets well above the aim.
SYNTH_MAX_SLEW ?= 160
SYNTH_THREADS ?= $(shell nproc 2>/dev/null || echo 1)
# Folder for the inner stages that guide the equivalence checker, empty for none
SYNTH_STAGES ?=

UNIT ?=
SYNTH_TOP = $(if $(UNIT),$(UNIT),$(TOP))
SYNTH_OUT = $(BUILD)/synth$(if $(UNIT),/$(UNIT))
SYNTH_TARGET = make synth$(if $(UNIT), UNIT=$(UNIT))

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set (the ASAP7 platform is read from it)"; exit 1; }
	@echo "synth: $(SYNTH_TOP) into $(SYNTH_OUT)"
	@mkdir -p $(SYNTH_OUT)
	@rm -rf $(SYNTH_OUT)/summary.txt $(SYNTH_OUT)/synth.status $(SYNTH_STAGES)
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
	  $(if $(SYNTH_STAGES),stages=$(SYNTH_STAGES)) \
	  2>&1; echo $$? > $(SYNTH_OUT)/synth.status; } | tee $(SYNTH_OUT)/synth.log
	@test "$$(cat $(SYNTH_OUT)/synth.status)" = 0 || { echo "synth: FAIL: synthesis of $(SYNTH_TOP) exited with status $$(cat $(SYNTH_OUT)/synth.status)"; exit 1; }
	@test -s $(SYNTH_OUT)/summary.txt || { echo "synth: FAIL: no summary in $(SYNTH_OUT)"; exit 1; }
