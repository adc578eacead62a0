# Slow-corner timing of the synthesized netlist

foreach variable {CZ_TOP CZ_NETLIST CZ_SDC CZ_LIBS} {
  if {![info exists ::env($variable)] || $::env($variable) eq ""} {
    puts "synth: FAIL, $variable is not set"
    exit 1
  }
}

foreach library $::env(CZ_LIBS) {
  read_liberty $library
}
read_verilog $::env(CZ_NETLIST)
link_design $::env(CZ_TOP)
read_sdc $::env(CZ_SDC)

# Before placement the reset tree is one unbuffered net, so leave the
# asynchronous reset pins out of this report and time data pins only. A unit
# resets from its rst_n port.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] == 0} {
  puts "synth: FAIL, $::env(CZ_TOP) has no rst_n port"
  exit 1
}
set_false_path -from $reset_ports

# Report port paths apart from internal ones, because a unit's ports carry
# the block's port budgets and not the budget of its neighbour units
group_path -name feedthrough -from [all_inputs -no_clocks] -to [all_outputs]
group_path -name inputs -from [all_inputs -no_clocks]
group_path -name outputs -to [all_outputs]

puts "synth: $::env(CZ_TOP) at the slow corner"

report_checks -path_delay max -group_path_count 10 -format end -digits 1
report_checks -path_delay max -group_path_count 3 -fields {slew cap fanout} -digits 1
report_checks -path_delay min -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1

# Summarize the worst path of each group
foreach group {clk inputs outputs feedthrough} {
  puts "synth: worst path, group $group"
  report_checks -path_delay max -path_group $group -group_path_count 1 -format summary -digits 1
}

# Report each kind of path apart from the others. The groups above overlap,
# because a feedthrough is also reported as an input and an output path.
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fake*" *]
set data_inputs [all_inputs -no_clocks]
set capture_pins [all_registers -data_pins]
set launch_points [all_registers -clock_pins]
if {[llength $macros] > 0} {
  set capture_pins [concat $capture_pins [get_pins -of_objects $macros -filter "direction == input"]]
  set launch_points [concat $launch_points $macros]
}
foreach {kind group from to} [list internal clk $launch_points $capture_pins \
                                inputs inputs $data_inputs $capture_pins outputs outputs $launch_points [all_outputs] \
                                feedthrough feedthrough $data_inputs [all_outputs]] {
  puts "synth: worst path, $kind only"
  report_checks -path_delay max -path_group $group -from $from -to $to -group_path_count 1 -format summary \
    -digits 1
}

# Judge the setup slack
set worst [worst_slack -max]
if {$worst >= 1e29} {
  puts "synth: FAIL, no timed path"
  exit 1
}
if {$worst < 0.0} {
  puts [format "synth: FAIL, worst setup slack %.1f ps" $worst]
  exit 1
}
puts [format "synth: PASS, worst setup slack %+.1f ps" $worst]
