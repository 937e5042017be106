# The scratchpad with one macro per bank, for layout only
include $(dir $(DESIGN_CONFIG))../fn_spad/config.mk
export DESIGN_NAME = fn_spad_reduced
export DESIGN_NICKNAME = fn_spad_reduced

# Banks in groups around channels, with a street across the middle. The die
# leaves 30 um around the array for the pin wires.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 1139 879
export CORE_AREA = 2 2 1137 877
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl
export MACRO_ROWS_HALO_X = 10

# Spread the lane stages and answer registers along the street
export PLACE_DENSITY = 0.45

# Pins on the left and right edges took the wires to the lane registers
# sideways across the macro columns, where only M6 runs horizontally. On the
# top and bottom edges they reach the street vertically over the macros.
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*

# The first attempt spent 30 minutes in 14 rounds of rerouting without clearing
# the overflow, so global routing gives up after 10
export GLOBAL_ROUTE_ARGS = -congestion_iterations 10 -congestion_report_iter_step 5 -verbose
