# Elaboration check: latches, loops and bad drivers
#
# usage: yosys -c syn/elab.tcl -- <build> <TREES> <LEAVES> <SLOTS> <OVERFLOW> <sources...>

yosys -import

if {[llength $argv] < 6} {
  puts "elab: FAIL, expected a build name, four parameters and the sources"
  exit 1
}
lassign $argv build trees leaves slots overflow
set sources [lrange $argv 5 end]
set work [expr {[info exists ::env(ELAB_WORK)] ? $::env(ELAB_WORK) : "/tmp"}]
file mkdir $work

# Read and flatten the build. The SECDED tables need more constant evaluation
# steps than slang allows by default, and the maximum build resets 32,768 leaf
# counters in one loop, past the default unroll limit.
puts "elab $build: reading [llength $sources] sources, TREES=$trees LEAVES=$leaves SLOTS=$slots OVERFLOW=$overflow"
read_slang --top cz_acl_top --no-synthesis-define --max-constexpr-steps 100000000 --unroll-limit 1000000 \
  -G TREES=$trees -G LEAVES=$leaves -G SLOTS=$slots -G OVERFLOW=$overflow {*}$sources
hierarchy -check -top cz_acl_top
yosys proc

# Run the structural checks into a report
set report [file join $work "elab_${build}_check.txt"]
tee -q -o $report check -nolatches
set handle [open $report r]
set text [read $handle]
close $handle
set latches [regexp -all -line {is a latch of type} $text]
set loops [regexp -all -line {found logic loop} $text]
set multiple [regexp -all -line {multiple conflicting drivers} $text]
set undriven [regexp -all -line {is used but has no driver} $text]

# read_slang ties a variable that nothing assigns to x through a buffer, so
# count those buffers as undriven nets too
set netlist [file join $work "elab_${build}.il"]
write_rtlil $netlist
set handle [open $netlist r]
set text [read $handle]
close $handle
set unassigned [regexp -all -inline -line {^\s*connect \\A [0-9]+'x+\n\s*connect \\Y (\S+)} $text]
set unassigned_names {}
foreach {match name} $unassigned {
  lappend unassigned_names $name
}
set unassigned_count [llength $unassigned_names]
file delete $netlist

puts "elab $build: latches $latches, logic loops $loops, multiple drivers $multiple, undriven $undriven, unassigned $unassigned_count"
foreach name [lrange $unassigned_names 0 19] {
  puts "elab $build: unassigned $name"
}
if {$latches + $loops + $multiple + $undriven + $unassigned_count > 0} {
  puts "elab $build: FAIL, see $report"
  exit 1
}
puts "elab $build: PASS"
