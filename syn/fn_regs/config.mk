export DESIGN_NAME = fn_regs
export DESIGN_NICKNAME = fn_regs
include $(dir $(DESIGN_CONFIG))../layout.mk
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

# The control and status ports need 5,877 pins, which a smaller die cannot hold
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.60
