# times in ps, the unit of the ASAP7 libraries
set clock_period 2222

# the same budget as synthesis: about 30% of the period outside the block at
# every port, with a small minimum delay for the hold checks
set input_max 667
set input_min 44
set output_max 667
set output_min 44

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The synchronized reset drives every control flop and is one unbuffered net
# until placement repairs it, so its recovery and removal checks are left out
# of floorplan and placement. reset_timing.tcl removes this exception before
# the clock tree is built, and every later step times the reset.
set_false_path -through [get_nets rst_sync_n]
