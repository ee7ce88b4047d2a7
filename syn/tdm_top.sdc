# Teesdale-MIMO timing constraints

# Times are in picoseconds, the time unit of the ASAP7 libraries
set clock_period 1667
set input_delay_max 333
set input_delay_min 33
set output_delay_max 333
set output_delay_min -33

# Clock
create_clock -name clk -period $clock_period [get_ports clk]

# Data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set data_outputs [all_outputs]

# Time data ports only. The reset is left untimed until the layout has buffered it, because its
# unbuffered fan-out to every register would hide the real paths.
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max $data_outputs
set_output_delay -clock clk -min $output_delay_min $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs
