export DESIGN_NAME = fn_rot
export DESIGN_NICKNAME = fn_rot
include $(dir $(DESIGN_CONFIG))../layout.mk
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

# Block buffer of the order-m stage
export ADDITIONAL_LEFS = $(call FAKERAM_LEF,fakeregfile_128x64)
export ADDITIONAL_LIBS = $(call FAKERAM_LIB,fakeregfile_128x64)

# Global routing overflowed at 40%
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.60

# Detailed routing gives the launching flops less clock insertion than the
# global route estimate, which took up to 31 ps of hold slack from the outputs
# at BC. Hold is repaired with 60 ps in hand and up to 50% new buffers.
export HOLD_SLACK_MARGIN = 60
export HOLD_BUFFER_PERCENT = 50
