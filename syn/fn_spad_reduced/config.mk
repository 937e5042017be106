# The scratchpad with one macro per bank, for layout only
include $(dir $(DESIGN_CONFIG))../fn_spad/config.mk
export DESIGN_NAME = fn_spad_reduced
export DESIGN_NICKNAME = fn_spad_reduced

# Banks in groups around channels. The utilization leaves about 40 um around
# the array, and the channels hold the 16,000 um² of logic with room to spare.
export CORE_UTILIZATION = 37
export CORE_ASPECT_RATIO = 1.03
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl
export MACRO_ROWS_HALO_X = 10

# The first attempt spent 30 minutes in 14 rounds of rerouting without clearing
# the overflow, so global routing gives up after 10
export GLOBAL_ROUTE_ARGS = -congestion_iterations 10 -congestion_report_iter_step 5 -verbose
