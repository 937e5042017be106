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

# The register file's abstract leaves M4 open for 76 nm inside its pin edge,
# beside the ends of its 96 nm power stripes, and the router put pin access
# metal there, closer than the 72 nm that wide M4 needs. We route against a
# copy that blocks M4 over the whole macro, as the platform's fakeram7 abstracts do.
FAKERAM_LEF = $(if $(1),$(shell python3 $(LAYOUT_SCRIPTS)/full_obstruction.py \
  $(PLATFORM_DIR)/lef/$(1).lef $(WORK_HOME)/macros/$(1).lef))
FAKERAM_LIB = $(PLATFORM_DIR)/lib/NLDM/$(1).lib

# Reset timing from clock tree synthesis on
LAYOUT_SCRIPTS := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/layout
export PRE_CTS_TCL = $(LAYOUT_SCRIPTS)/reset_timing.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LAYOUT_SCRIPTS)/reset_timing.tcl
export PRE_DETAIL_ROUTE_TCL = $(LAYOUT_SCRIPTS)/reset_timing.tcl
export PRE_FINAL_REPORT_TCL = $(LAYOUT_SCRIPTS)/reset_timing.tcl

# Sign-off figures per corner
export POST_FINAL_REPORT_TCL = $(LAYOUT_SCRIPTS)/signoff_report.tcl

# Hold repair past the buffer cap, where a unit sets HOLD_BUFFER_PERCENT, then slew and load repair
export POST_GLOBAL_ROUTE_TCL = $(LAYOUT_SCRIPTS)/hold_repair.tcl
