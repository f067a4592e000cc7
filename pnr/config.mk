# Layout of one unit harness or of the block on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PNR_SDC)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register-file macros behind the RAM wrapper
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# Hooks
export PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export PRE_FLOORPLAN_TCL = $(PNR_DIR)reset_hold_off.tcl
export POST_FLOORPLAN_TCL = $(PNR_DIR)reset_release.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)final_report.tcl
