export DESIGN_NAME = fn_spec
export DESIGN_NICKNAME = fn_spec
include $(dir $(DESIGN_CONFIG))../layout.mk
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
