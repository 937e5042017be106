export DESIGN_NAME = fn_tensor
export DESIGN_NICKNAME = fn_tensor
include $(dir $(DESIGN_CONFIG))../layout.mk
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

# Drain RAMs of the partial sums
export ADDITIONAL_LEFS = $(call FAKERAM_LEF,fakeregfile_128x64)
export ADDITIONAL_LIBS = $(call FAKERAM_LIB,fakeregfile_128x64)

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.62

# The RAMs are placed by hand, on tracks and with their pins towards the logic.
# Rows stop 10 um short of every RAM edge, so the pin edge has a channel free of
# cells and of rail vias for the pin wires to leave by.
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl
export MACRO_ROWS_HALO_X = 10

# Detailed routing took up to 10 ps of hold slack from RAM write data pins at
# BC in the other units with RAMs, so hold is repaired with 20 ps in hand
export HOLD_SLACK_MARGIN = 20
