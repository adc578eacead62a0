# Pin constraints of the update engine's front end
#
# A re-cut move passes from the move port through one select gate to the
# rule ports towards the placement. With the IO placer's free choice they
# came out on opposite edges of the 485 um die and the wire took the whole
# 550 ps feedthrough budget, so both groups go on the right edge.
set feedthrough_ports [get_ports {move[*] rule_valid rule_profile rule_value[*] rule_mask[*]}]
set feedthrough_names {}
foreach port $feedthrough_ports {
  lappend feedthrough_names [get_full_name $port]
}
if {[llength $feedthrough_names] != 1434} {
  error "front_pins.tcl: expected 1434 move and rule ports, found [llength $feedthrough_names]"
}
set_io_pin_constraint -pin_names $feedthrough_names -region right:*
