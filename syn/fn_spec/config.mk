export DESIGN_NAME = fn_spec
export DESIGN_NICKNAME = fn_spec
include $(dir $(DESIGN_CONFIG))../layout.mk
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# Detailed routing takes some 35 ps of hold back from the outputs, so hold is
# repaired with 60 ps in hand and past the flow's buffer cap
export HOLD_SLACK_MARGIN = 60
export HOLD_BUFFER_PERCENT = 50
