# Felting-NPU constraints, times in ps

set clock_period 2604.0
set clock_port [get_ports clk_i]
set reset_port [get_ports rst_ni]

# Clock
create_clock -name clk_i -period $clock_period $clock_port
set_clock_uncertainty -setup 50 [get_clocks clk_i]
set_clock_uncertainty -hold 20 [get_clocks clk_i]

# Port groups
set data_inputs [lsearch -all -inline -not -exact [all_inputs -no_clocks] $reset_port]
set data_outputs [all_outputs]

# Clock insertion
# The unit budgets of "Layout" in Microarchitecture with ideal clocks, where
# every insertion is 0. Synthesis times setup only, so the minimum delays
# set no check here.
set input_insertion 0.0
set output_insertion 0.0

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

# Reset is asynchronous and its net is unbuffered until placement, so only
# the data pins are timed.
set_false_path -from $reset_port
