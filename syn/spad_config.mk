# SPAD histogram processor layout on ASAP7 at reduced size

export PLATFORM = asap7
export DESIGN_NAME = blr_spad_top
export DESIGN_NICKNAME = blr_spad

SPAD_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SPAD_RTL_DIR := $(abspath $(SPAD_SYN_DIR)/../rtl)

# Sources in the order of the file list
export VERILOG_FILES = $(addprefix $(SPAD_RTL_DIR)/,$(shell sed -e 's@//.*@@' $(SPAD_RTL_DIR)/blr_spad.f))
export VERILOG_DEFINES = -D BLR_ASAP7_MACROS
export VERILOG_TOP_PARAMS = NUM_CHANNELS 4
export SDC_FILE = $(SPAD_SYN_DIR)/blr_spad_top.sdc

# Single-port RAM macros of the banks, one per channel and one for the
# exposure in each of the two sets
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60

# Repair hold with a small margin at both corners
export HOLD_SLACK_MARGIN = 5

# Stop the router after 12 passes, as for Bichir-LRP
export DETAILED_ROUTE_END_ITERATION = 12

# Leave the reset untimed until placement has buffered it
export PRE_FLOORPLAN_TCL = $(SPAD_SYN_DIR)/layout_reset_untimed.tcl
export PRE_CTS_TCL = $(SPAD_SYN_DIR)/layout_reset_timed.tcl

# Write the sign-off figures of every corner once the router is done
export POST_DETAIL_ROUTE_TCL = $(SPAD_SYN_DIR)/layout_signoff.tcl
