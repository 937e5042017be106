export DESIGN_NAME = fn_tensor
export DESIGN_NICKNAME = fn_tensor
include $(dir $(DESIGN_CONFIG))../layout.mk
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

# Drain weight lane RAMs
export ADDITIONAL_LEFS = $(call FAKERAM_LEF,fakeregfile_128x64)
export ADDITIONAL_LIBS = $(call FAKERAM_LIB,fakeregfile_128x64)

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.62
