# OpenROAD-flow-scripts design config, one unit or the whole default build
# Use with DESIGN_NAME=bm_pad_engine (or any top with a list rtl/<top>.f); bm_top by default.

BM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME ?= bm_top
export DESIGN_NICKNAME = blida_mee_$(DESIGN_NAME)
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(BM_ROOT)/,$(shell grep -v '^\s*\(\#\|$$\|+\)' $(BM_ROOT)/rtl/$(DESIGN_NAME).f))
export SDC_FILE = $(BM_ROOT)/syn/bm.sdc

# Macros that the RAM wrappers can place
BM_MACROS = fakeram_256x128 fakeram_256x64 fakeram7_128x64 fakeram7_64x256 fakeram7_256x256 \
  fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(BM_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BM_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair aims 20 ps above zero, because it works on estimated wires and the final
# extraction moved some paths by a few picoseconds
export HOLD_SLACK_MARGIN = 20

# Margins of the timing repair on extracted wires after detailed routing, which the route stage
# gets under these names because it drops the flow's own margins. The repairs before routing work
# on estimated wires, which read the metadata cache's late-input paths up to 35 ps better than
# their extraction. Setup aims 15 ps above zero, because that repair reads most wires by a quick
# extraction and fill is laid after it.
export ROUTED_SETUP_MARGIN = 15
export ROUTED_HOLD_MARGIN = $(HOLD_SLACK_MARGIN)

export CORE_UTILIZATION = 40

# The pad and MAC shares and the top-level glue are a few hundred cells or fewer behind up to
# 1,700 ports, so their die is sized for the pins
ifneq ($(filter bm_pad_share bm_mac_share bm_top_glue,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 4
endif
export PLACE_DENSITY = 0.60
# Room for the routes in front of the macros' pin edges
export MACRO_PLACE_HALO = 6 6
export GDS_ALLOW_EMPTY = fake.*

# Slack per corner, routed nets and size for the report check
export POST_FINAL_REPORT_TCL = $(BM_ROOT)/syn/pnr_corners.tcl
