# Layout of one unit on ASAP7 from its synthesized netlist
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= $(PNR_UNIT)
export SDC_FILE = $(PNR_ROOT)/syn/mch_ofdm.sdc

# RAM wrapper macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The macros have one timing view, so both corners time them with it.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 0

# The stage's repair runs in the hook, once port delays count the clock tree.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PNR_ROOT)/pnr/post_cts.tcl
# Hold is repaired once more on the routed wires. The flow drops
# HOLD_SLACK_MARGIN before routing, so the hook reads its own copy.
export ROUTED_HOLD_SLACK_MARGIN = $(HOLD_SLACK_MARGIN)
export POST_DETAIL_ROUTE_TCL = $(PNR_ROOT)/pnr/post_route.tcl
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/signoff.tcl
