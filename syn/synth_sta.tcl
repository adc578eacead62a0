# Slow-corner timing of the synthesized netlist

foreach variable {CZ_NETLIST CZ_SDC CZ_LIBS} {
  if {![info exists ::env($variable)] || $::env($variable) eq ""} {
    puts "synth: FAIL, $variable is not set"
    exit 1
  }
}

foreach library $::env(CZ_LIBS) {
  read_liberty $library
}
read_verilog $::env(CZ_NETLIST)
link_design cz_acl_top
read_sdc $::env(CZ_SDC)

# Before placement the reset tree is one unbuffered net, so leave the
# asynchronous reset pins out of this report and time data pins only
set reset_nets [get_nets -hierarchical rst_sync_n]
if {[llength $reset_nets] == 0} {
  puts "synth: FAIL, the internal reset net rst_sync_n is missing from the netlist"
  exit 1
}
set_false_path -through $reset_nets

report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} -digits 1
report_checks -path_delay min -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1
