# layout build: one engine, 4,096-point acquisition, one dwell
LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(LAYOUT_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME = dm_top
export DESIGN_NICKNAME = dm_top

# the gate netlist comes in through SYNTH_NETLIST_FILES
export VERILOG_FILES =
export SDC_FILE = $(PROJECT_DIR)/syn/dm_top.sdc

# fakeram macros behind the RAM wrapper
LAYOUT_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 fakeram7_64x28
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow corner for optimization, both for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# per-corner slack at the end of the flow
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corners.tcl
