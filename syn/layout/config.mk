# Layout block: one bank of 64 sets with the shared units, on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = lt_l2
export DESIGN_NICKNAME = lt_l2_layout

LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

# Take the synthesized netlist of rtl/lt_l2_layout.f from the caller
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES must name the synthesized netlist of the layout block)
endif
export SDC_FILE = $(LAYOUT_DIR)/../lt_l2.sdc

# RAM macros that the wrappers can choose
LAYOUT_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256 \
                fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Time the slow and fast corners, with the macros in both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Leave 10 um around every macro, as the platform does by default, so that the router can reach
# the pins of the monitor's shadow-tag macros, which stood 2 um apart with a 2 um halo
export MACRO_PLACE_HALO = 10 10

# Cut the rows over the whole halo, so that no cell, supply rail or rail via stands near the pins
export MACRO_ROWS_HALO_X = 10
export MACRO_ROWS_HALO_Y = 10

# Keep the shadow-tag macros' pins off the M5 supply stripes, and check the built grid
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)/stripe_clearance.tcl
export POST_PDN_TCL = $(LAYOUT_DIR)/stripe_check.tcl

# Timing repair
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 10

# Ask more hold slack at the macros and inputs while the clock tree and global routing stages repair
export POST_CTS_TCL = $(LAYOUT_DIR)/hold_margin_end.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LAYOUT_DIR)/hold_margin.tcl
export POST_GLOBAL_ROUTE_TCL = $(LAYOUT_DIR)/hold_margin_end.tcl

# Reach the macros' pins on M4 only
export PRE_DETAIL_ROUTE_TCL = $(LAYOUT_DIR)/pin_access.tcl

# Time the reset's asynchronous pins from the repair of the placed design on
export PRE_RESIZE_TCL = $(LAYOUT_DIR)/reset_timing.tcl
export PRE_CTS_TCL = $(LAYOUT_DIR)/cts_start.tcl

# Write the per-corner slack, the routing check and the area for the report script
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/final_checks.tcl
