# Sign-off report of a finished layout
#
# Runs inside the ORFS final report step (POST_FINAL_REPORT_TCL), after the
# routed design has been extracted. ORFS reports the worst slack over both
# corners together, so this report gives each corner on its own.

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt

# Record whether every net is routed
set stream [open $signoff_file w]
puts $stream "routed [design_is_routed -verbose]"
close $stream

# Report the worst endpoint of each path group at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set stream [open $signoff_file a]
    puts $stream "section $corner $check"
    close $stream
    report_checks -path_delay $delay -scenes $corner -format end -group_path_count 1 >> $signoff_file
  }
}

puts "pnr: sign-off report in $signoff_file"
