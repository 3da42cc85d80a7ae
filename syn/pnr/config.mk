# Futtsu-ACL layout settings

LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Unit and constraints
export PLATFORM    = asap7
export DESIGN_NAME ?= fa_result_fifo
export SDC_FILE    = $(LAYOUT_DIR)/../fa_acl.sdc

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros of the platform
MACRO_NAMES = fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS  = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Settings of one unit, where it has its own
-include $(LAYOUT_DIR)/units/$(DESIGN_NAME).mk

# Repair hold with 10 ps in hand, because detailed routing comes after the last repair
export HOLD_SLACK_MARGIN ?= 10

# Floorplan
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.60
export CORE_ASPECT_RATIO ?= 1
ifeq ($(strip $(DIE_AREA)),)
  export CORE_UTILIZATION ?= 50
endif

# Time the unit resets from placement on
export POST_FLOORPLAN_TCL = $(LAYOUT_DIR)/reset_timing.tcl

# Per-corner slack and wiring, written beside the final report
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/final_checks.tcl
