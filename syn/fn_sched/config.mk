export DESIGN_NAME = fn_sched
export DESIGN_NICKNAME = fn_sched
include $(dir $(DESIGN_CONFIG))../layout.mk
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

# Program banks
export ADDITIONAL_LEFS = $(call FAKERAM_LEF,fakeram7_256x256)
export ADDITIONAL_LIBS = $(call FAKERAM_LIB,fakeram7_256x256)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Detailed routing takes some 35 ps of hold back from the outputs, so hold is
# repaired with 60 ps in hand and past the flow's buffer cap
export HOLD_SLACK_MARGIN = 60
export HOLD_BUFFER_PERCENT = 50

# The hold buffers took the last picoseconds of a WC path from the decoder to
# the fetch stage's base registers, so repair keeps 20 ps of setup in hand
export SETUP_SLACK_MARGIN = 20
