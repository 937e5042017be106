# The scratchpad with one macro per bank, for layout only
include $(dir $(DESIGN_CONFIG))../fn_spad/config.mk
export DESIGN_NAME = fn_spad_reduced
export DESIGN_NICKNAME = fn_spad_reduced
