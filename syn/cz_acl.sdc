# Chenzhou-ACL timing constraints

set clock_period 3000.0
set input_delay_max 1200.0
set input_delay_min 100.0
set output_delay_max 1200.0
set output_delay_min 100.0

# One clock shared by the lanes, the update engine and both AXI ports
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50.0 [get_clocks clk]

# Separate minimum and maximum delays on every port
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
