# Chenzhou-ACL timing constraints

set clk_period 3000.0
set clk_uncertainty 50.0
set input_delay_max 1200.0
set input_delay_min 100.0
set output_delay_max 1200.0
set output_delay_min 100.0

# One clock shared by the lanes, the update engine and both AXI ports
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

# Reference every port delay to the clock pin of one of the top's own flops.
# The flops on the other side of a port hang on the same balanced clock tree,
# so they see the clock when this flop does. A port delay against the ideal
# clock would leave every input short of hold by the whole insertion delay
# once the tree is built. A virtual clock with a fixed source latency was not
# used because it carries one latency for both corners, while the tree is
# faster at the fast corner. The reference pin is timed at each corner.
set reference_flops [get_cells -filter "ref_name =~ DFF*"]
if {[llength $reference_flops] == 0} {
  error "cz_acl.sdc: no flop to reference the port delays to"
}
set reference_pin [get_pins [get_full_name [lindex $reference_flops 0]]/CLK]

# Separate minimum and maximum delays on every port
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $reference_pin [all_outputs]
