# Layout settings shared by every unit, included from each unit's config.mk

export PLATFORM = asap7

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
FAKERAM_LEF = $(PLATFORM_DIR)/lef/$(1).lef
FAKERAM_LIB = $(PLATFORM_DIR)/lib/NLDM/$(1).lib

# Reset timing from clock tree synthesis on
LAYOUT_SCRIPTS := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/layout
export PRE_CTS_TCL = $(LAYOUT_SCRIPTS)/reset_timing.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LAYOUT_SCRIPTS)/reset_timing.tcl
export PRE_DETAIL_ROUTE_TCL = $(LAYOUT_SCRIPTS)/reset_timing.tcl
export PRE_FINAL_REPORT_TCL = $(LAYOUT_SCRIPTS)/reset_timing.tcl

# Sign-off figures per corner
export POST_FINAL_REPORT_TCL = $(LAYOUT_SCRIPTS)/signoff_report.tcl
