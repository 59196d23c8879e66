# times in ps, the unit of the ASAP7 libraries
set clock_period 2222

# about 30% of the period is left to the logic outside the block, and the
# minimum delays give the hold checks a small margin at every port
set input_max 667
set input_min 44
set output_max 667
set output_min 44

create_clock -name clk -period $clock_period [get_ports clk]

# every port but the clock, reset included
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The synchronized reset fans out to every control flop and is buffered only at
# placement, so its recovery and removal checks are left to the layout timing.
set_false_path -through [get_nets rst_sync_n]
