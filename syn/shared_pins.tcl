# Pin constraints of the bucket match's shared unit
#
# The die is sized by the unit's 6,773 ports at the minimum build, not by its
# logic, so its edge is about 440 um long. Each lane status and re-cut grant
# passes through one gate from its lane input to its output, and ports on
# opposite edges would spend the 550 ps feedthrough budget on wire, so every
# feedthrough port goes on the left edge.
set feedthrough_names {}
foreach pattern {lane_queue_full[*] lane_queue_empty[*] push_full queues_empty lane_inject_taken[*] inject_taken
  lane_recut_free[*] lane_recut_read[*]} {
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] == 0} {
    error "shared_pins.tcl: no port matches $pattern"
  }
  foreach port $ports {
    lappend feedthrough_names [get_full_name $port]
  }
}
set_io_pin_constraint -pin_names $feedthrough_names -region left:*
