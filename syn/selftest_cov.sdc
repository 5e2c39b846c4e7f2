# Checker and commit gate alone, for the self-test coverage run

set clock_period 2500
set input_delay_max 500
set output_delay_max 500

create_clock -name clk -period $clock_period [get_ports clk_i]
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
