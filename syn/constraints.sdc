# Block constraints

# Clock
set clk_period 10.417
create_clock -name clk_i -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 0.30 [get_clocks clk_i]
set_clock_uncertainty -hold 0.05 [get_clocks clk_i]
set_clock_transition 0.15 [get_clocks clk_i]

# Port budgets as shares of the period
set input_max_share 0.30
set input_min_share 0.05
set output_max_share 0.30
set output_min_share 0.05

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set data_outputs [all_outputs]

# Data inputs
set_input_delay -clock clk_i -max [expr {$input_max_share * $clk_period}] $data_inputs
set_input_delay -clock clk_i -min [expr {$input_min_share * $clk_period}] $data_inputs
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs

# Data outputs
set_output_delay -clock clk_i -max [expr {$output_max_share * $clk_period}] $data_outputs
set_output_delay -clock clk_i -min [expr {$output_min_share * $clk_period}] $data_outputs
set_load 0.010 $data_outputs

# Reset input
# The reset is released synchronously to clk_i by the integrator, so its recovery and
# removal are timed like an input once the layout has buffered the net. Before placement
# the net has no buffers, and its thousands of loads would swamp the data paths, so the
# path is cut here and reset_timing.tcl lifts the cut at the end of the floorplan.
set_input_delay -clock clk_i -max [expr {$input_max_share * $clk_period}] [get_ports rst_ni]
set_input_delay -clock clk_i -min [expr {$input_min_share * $clk_period}] [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
