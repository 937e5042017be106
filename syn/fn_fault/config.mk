export DESIGN_NAME = fn_fault
export DESIGN_NICKNAME = fn_fault
include $(dir $(DESIGN_CONFIG))../layout.mk
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
