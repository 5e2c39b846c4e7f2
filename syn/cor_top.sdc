# Core clock and port constraints
# Times are in picoseconds and capacitances in femtofarads, the units of the ASAP7 libraries.

set clock_period 2500
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 50

# Clock at 400 MHz
create_clock -name clk -period $clock_period [get_ports clk_i]

# Reset inputs
# The three reset pins are asynchronous to clk_i and pass a synchronizer, so they are not timed.
set reset_ports [get_ports {rst_ni bus_rst_ni dbg_rst_ni}]
set_false_path -from $reset_ports

# Time data pins only
# Reset trees are buffered after placement, so recovery checks on asynchronous set and clear pins
# wait for the layout's timing.
set_false_path -to [all_registers -async_pins]

# Port delays against clk
set data_inputs [delete_from_list [all_inputs -no_clocks] $reset_ports]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
