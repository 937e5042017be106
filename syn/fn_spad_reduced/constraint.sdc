# Layout constraints of the reduced scratchpad, times in ps
current_design fn_spad_reduced

set clock_period 2604.0
set reset_port [get_ports rst_ni]

# Clock
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk_i]
set_clock_uncertainty -hold 20 [get_clocks clk_i]

# Port groups
set data_inputs [lsearch -all -inline -not -exact [all_inputs -no_clocks] $reset_port]
set data_outputs [all_outputs]

# Clock insertion
# The block's tree brings the clock to the earliest flop of every unit at the
# same time. Inputs are credited with input_insertion, which must not exceed
# this unit's earliest clock arrival at BC, and outputs are held until
# output_insertion, which must not fall below it ("Layout" in Microarchitecture).
# Only the hold budget takes them, so setup is timed as before.
set input_insertion 250.0
set output_insertion 320.0

# Input delays
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk_i $data_inputs
set_input_delay -min [expr {0.05 * $clock_period + $input_insertion}] -clock clk_i $data_inputs
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk_i $reset_port
set_input_delay -min [expr {0.05 * $clock_period + $input_insertion}] -clock clk_i $reset_port

# Output delays
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk_i $data_outputs
set_output_delay -min [expr {-(0.05 * $clock_period + $output_insertion)}] -clock clk_i $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# The reset net has no buffers until placement, so only the data pins are
# timed here. The layout flow takes the cut back from clock tree synthesis on.
set_false_path -from $reset_port
