set clk_period 1667
set input_max 500
set input_min 50
set output_max 500
set output_min 20

create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGETS
# The neighbouring blocks register every port and take about 30% of the period outside.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Recovery and removal checks are excluded because the reset tree is not buffered before placement.
set_false_path -to [all_registers -async_pins]
