# The scratchpad with one macro per bank, for layout only
include $(dir $(DESIGN_CONFIG))../fn_spad/config.mk
export DESIGN_NAME = fn_spad_reduced
export DESIGN_NICKNAME = fn_spad_reduced

# The banks stand in regular groups around channels (macros.tcl). The core is
# sized for the array with 40 um around it, which leaves the channels mostly
# empty: the stages, arbiters and selects take about 16,000 um² of 240,000.
export CORE_UTILIZATION = 37
export CORE_ASPECT_RATIO = 1.03
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl
export MACRO_ROWS_HALO_X = 10

# The first attempt spent 30 minutes in 14 rounds of rerouting without clearing
# the overflow, so global routing gives up after 10
export GLOBAL_ROUTE_ARGS = -congestion_iterations 10 -congestion_report_iter_step 5 -verbose
