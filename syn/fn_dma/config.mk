export DESIGN_NAME = fn_dma
export DESIGN_NICKNAME = fn_dma
include $(dir $(DESIGN_CONFIG))../layout.mk
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

# K realigner staging RAMs
export ADDITIONAL_LEFS = $(call FAKERAM_LEF,fakeregfile_128x64)
export ADDITIONAL_LIBS = $(call FAKERAM_LIB,fakeregfile_128x64)

# The die holds the 9,820 port pins only below 30% utilization
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.60

# Detailed routing gives the launching flops less clock insertion than the
# global route estimate, which took up to 53 ps of hold slack from the outputs
# at BC. Hold is repaired with 70 ps in hand and up to 50% new buffers.
export HOLD_SLACK_MARGIN = 70
export HOLD_BUFFER_PERCENT = 50
