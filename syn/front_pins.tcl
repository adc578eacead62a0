# Pin constraints of the update engine's front end
#
# A re-cut move passes from the move port through one select gate to the
# rule ports towards the placement. With the IO placer's free choice they
# came out on opposite edges of the 485 um die and the wire took the whole
# 550 ps feedthrough budget, so both groups go on the right edge.
set move_ports [get_ports {move[*]}]
set rule_ports [get_ports {rule_valid rule_profile rule_value[*] rule_mask[*]}]
if {[llength $move_ports] == 0 || [llength $rule_ports] < 3} {
  error "front_pins.tcl: move or rule ports not found"
}
set feedthrough_names {}
foreach port [concat $move_ports $rule_ports] {
  lappend feedthrough_names [get_full_name $port]
}
set_io_pin_constraint -pin_names $feedthrough_names -region right:*
