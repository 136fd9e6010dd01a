# Fetch unit constraints, one 360 MHz clock, times in ps

set clk_period 2778
set input_max 833
set input_min 100
set output_max 833
set output_min 0

create_clock -name clk_i -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk_i]
set_clock_uncertainty -hold 20 [get_clocks clk_i]

# Boundary
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -clock clk_i -max $input_max $data_inputs
set_input_delay -clock clk_i -min $input_min $data_inputs
set_output_delay -clock clk_i -max $output_max [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# The reset net reaches every flop unbuffered until placement builds its tree,
# so its recovery and removal paths are left out of timing before then.
set_false_path -from [get_ports rst_ni]
