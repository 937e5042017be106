export DESIGN_NAME = fn_regs
export DESIGN_NICKNAME = fn_regs
include $(dir $(DESIGN_CONFIG))../layout.mk
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

# The control and status ports need 5,877 pins, which a smaller die cannot hold
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.60

# Every output is a register that must hold for the receivers' insertion, which
# takes more hold buffers than the flow's cap allows. Detailed routing takes
# some 35 ps of it back, so hold is repaired with 60 ps in hand.
export HOLD_SLACK_MARGIN = 60
export HOLD_BUFFER_PERCENT = 100
