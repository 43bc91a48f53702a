set clock_period 1876

# external budgets in ps
set input_max 375
set input_min 20
set output_max 375
set output_min -20

create_clock -name clk -period $clock_period [get_ports clk]

# data ports only, because rst_n is asynchronous and its tree is built at placement
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set data_outputs [all_outputs]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max $data_outputs
set_output_delay -clock clk -min $output_min $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
