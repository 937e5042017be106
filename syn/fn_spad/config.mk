export DESIGN_NAME = fn_spad
export DESIGN_NICKNAME = fn_spad
include $(dir $(DESIGN_CONFIG))../layout.mk
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

# TB, WB and KVB banks
export ADDITIONAL_LEFS = $(call FAKERAM_LEF,fakeram7_256x256)
export ADDITIONAL_LIBS = $(call FAKERAM_LIB,fakeram7_256x256)

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60

# Detailed routing took up to 10 ps of hold slack from RAM write data pins at
# BC, so hold is repaired with 20 ps in hand
export HOLD_SLACK_MARGIN = 20
