# The unit, its netlist and the folders are given by the project's Makefile.
export PLATFORM = asap7
export DESIGN_NAME ?= esn_intake
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(LAYOUT_DIR)esn_acl.sdc

# CORNERS
# The macros have one timing view, which both corners read.
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib))
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef))
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY_LB_ADDON = 0.20
# Units with several thousand ports need every track of the die edge for pins.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# TIMING
export HOLD_SLACK_MARGIN = 15
export SETUP_SLACK_MARGIN = 0

# HOOKS
# The hook before the clock tree is put together by the project's Makefile
# from reset_timing.tcl and the tool settings.
export POST_CTS_TCL = $(LAYOUT_DIR)hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)summary.tcl
