# Pin constraints of the update engine's front end
#
# A re-cut move passes from the move port through one select gate to the
# rule ports towards the placement. With the IO placer's free choice they
# came out on opposite edges of the 485 um die and the wire took the whole
# 550 ps feedthrough budget, so both groups go on the right edge.
set feedthrough_names {}
foreach pattern {move[*] rule_valid rule_profile rule_value[*] rule_mask[*]} {
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] == 0} {
    error "front_pins.tcl: no port matches $pattern"
  }
  foreach port $ports {
    lappend feedthrough_names [get_full_name $port]
  }
}
set_io_pin_constraint -pin_names $feedthrough_names -region right:*
