# Layout of one unit on ASAP7

# Name the unit, its netlist and its constraints on the command line:
# DESIGN_NAME, SYNTH_NETLIST_FILES and SDC_FILE
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Place regular and low threshold cells, as synthesis maps to both
export ASAP7_USE_VT = RVT LVT

# Time both corners, and size at the slow one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Add the macros of the units that hold them
ifeq ($(DESIGN_NAME),mnu_icache)
export ADDITIONAL_LEFS = $(foreach shape,64x256 64x21 64x25,$(PLATFORM_DIR)/lef/fakeram7_$(shape).lef)
export ADDITIONAL_LIBS = $(foreach shape,64x256 64x21 64x25,$(PLATFORM_DIR)/lib/NLDM/fakeram7_$(shape).lib)
endif
ifeq ($(DESIGN_NAME),mnu_stream_pred)
export ADDITIONAL_LEFS = $(foreach shape,256x256 256x32 2048x39,$(PLATFORM_DIR)/lef/fakeram7_$(shape).lef)
export ADDITIONAL_LIBS = $(foreach shape,256x256 256x32 2048x39,$(PLATFORM_DIR)/lib/NLDM/fakeram7_$(shape).lib)
endif
export MACRO_PLACE_HALO = 2 2

# Leave the ports of the aligner's shared logic without buffers of their own.
# Its budget comes from its neighbours' budgets, and a path through it, such as
# the one-hot decode of a free count, has one gate's time between them, while
# the driving cell and the load of its constraints already stand for the
# neighbours' port buffers.
ifeq ($(DESIGN_NAME),mnu_align_share)
export DONT_BUFFER_PORTS = 1
endif
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# Spread a unit whose ports need more die edge than its cells give
export CORE_UTILIZATION := $(shell python3 $(dir $(DESIGN_CONFIG))utilization.py $(SYNTH_NETLIST_FILES) $(DESIGN_NAME))
ifeq ($(strip $(CORE_UTILIZATION)),)
$(error no core utilization for $(DESIGN_NAME))
endif

# Repair 20 ps past zero, because the final timing reads extracted wires
# where the repair steps only estimated them
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 20

# Keep the design as clock tree synthesis leaves it before timing repair, for
# make pnr-hold-split
export CTS_SNAPSHOTS = 1

# Time the reset once placement has buffered it
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))reset_timing.tcl

# Repair hold again after clock tree synthesis and global route, with up to
# this many hold buffers per hundred cells
export HOLD_BUFFER_PERCENT = 100
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold_cts.tcl
export POST_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))hold_grt.tcl

# Check the routing, the final layout's violations and each corner after
# extraction, and keep the constraints they were timed under
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))checks.tcl
