# Chenzhou-ACL timing constraints

set clk_period 3000.0
set clk_uncertainty_setup 50.0
set clk_uncertainty_hold 20.0
set input_delay_max 1200.0
set input_delay_min 50.0
set output_delay_max 1200.0
set output_delay_min -50.0

# One clock shared by the lanes, the update engine and both AXI ports
create_clock -name clk -period $clk_period [get_ports clk]

# Hold is checked on one edge, so source jitter cancels and the smaller hold
# figure covers only skew that the propagated tree does not model. With the
# setup figure on hold as well, every direct flop-to-flop step of a delay
# line needed two hold buffers at the fast corner, which exceeded the
# repair's buffer limit on pipeline-heavy tops.
set_clock_uncertainty -setup $clk_uncertainty_setup [get_clocks clk]
set_clock_uncertainty -hold $clk_uncertainty_hold [get_clocks clk]

# Reference every port delay to the clock pin of one of the top's own flops.
# The flops on the other side of a port hang on the same balanced clock tree,
# so they see the clock when this flop does. A port delay against the ideal
# clock would leave every input short of hold by the whole insertion delay
# once the tree is built. A virtual clock with a fixed source latency was not
# used because it carries one latency for both corners, while the tree is
# faster at the fast corner. The reference pin is timed at each corner.
# The linked whole design holds every flop inside a unit instance, so take
# the first flop of the hierarchy where the top has none of its own.
set reference_flops [get_cells -filter "ref_name =~ DFF*"]
if {[llength $reference_flops] == 0} {
  set reference_flops [get_cells -hierarchical -filter "ref_name =~ DFF*"]
}
if {[llength $reference_flops] == 0} {
  error "cz_acl.sdc: no flop to reference the port delays to"
}
set reference_pin [get_pins [get_full_name [lindex $reference_flops 0]]/CLK]

# Separate minimum and maximum delays on every port. The layout tops meet
# through plain wires, so the hold budgets of a boundary must add up: the
# driving top holds its outputs for input_delay_min after the edge (the
# negative minimum output delay), and the receiving top counts on exactly
# that much. A positive minimum on both sides would let each top take the
# same margin for itself, and no check would cover the path between them.
if {$output_delay_min != -$input_delay_min} {
  error "cz_acl.sdc: the minimum output delay must be the negated minimum input delay"
}
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $reference_pin [all_outputs]
