export DESIGN_NAME = fn_tensor
export DESIGN_NICKNAME = fn_tensor
include $(dir $(DESIGN_CONFIG))../layout.mk
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

# Drain RAMs of the partial sums
export ADDITIONAL_LEFS = $(call FAKERAM_LEF,fakeregfile_128x64)
export ADDITIONAL_LIBS = $(call FAKERAM_LIB,fakeregfile_128x64)

# Room for the hold buffers of the insertion budget, which the repair could
# not place at 50% in rows that were packed
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55

# The RAMs are placed by hand, on tracks and with their pins towards the logic.
# Rows stop 10 um short of every RAM edge, so the pin edge has a channel free of
# cells and of rail vias for the pin wires to leave by.
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl
export MACRO_ROWS_HALO_X = 10

# Detailed routing gives the launching flops less clock insertion than the
# global route estimate, which took up to 82 ps of hold slack from the outputs
# at BC. Hold is repaired with 90 ps in hand and up to 60% new buffers.
export HOLD_SLACK_MARGIN = 90
export HOLD_BUFFER_PERCENT = 60
