# Merge equal instance modules

# The slang frontend elaborates every instance into a module of its own, so
# the sixteen bucket bank groups of the minimum build are sixteen modules to
# synthesize and sixteen copies in the netlist. Two modules are merged when
# their RTLIL is equal up to the generated names, which differ only by a
# counter. Equal text is the only test, so a module that differs in any
# constant, width or connection stays a module of its own.

proc gate_instance_modules {} {
  set names {}
  foreach name [split [tee -q -s result.string select -list-mod =*] "\n"] {
    set name [string trim $name]
    if {[string match {cz_*\$*} $name]} {
      lappend names $name
    }
  }
  return $names
}

# Replace every generated name (two or more dollar signs) by its order of
# first use, so that two modules built the same way read the same
proc gate_module_key {module scratch} {
  select $module
  write_rtlil -selected $scratch
  select -clear
  set channel [open $scratch r]
  set text [read $channel]
  close $channel
  set start [string first "\nmodule " $text]
  set start [string first "\n" $text [expr {$start + 1}]]
  set text [string range $text $start end]

  set key {}
  set position 0
  set names [dict create]
  foreach match [regexp -all -inline -indices {\$[^\s$]+\$\S*} $text] {
    lassign $match first last
    set name [string range $text $first $last]
    if {![dict exists $names $name]} {
      dict set names $name "\$g[dict size $names]"
    }
    append key [string range $text $position [expr {$first - 1}]] [dict get $names $name]
    set position [expr {$last + 1}]
  }
  append key [string range $text $position end]
  return $key
}

set gate_scratch [file join $::env(RESULTS_DIR) gate_dedup.rtlil]

# Give each instance module a plain name, because the brackets of the
# instance path read as selection patterns
set gate_count [dict create]
set gate_modules {}
foreach name [gate_instance_modules] {
  set unit [lindex [split $name "\$"] 0]
  dict incr gate_count $unit
  set plain "${unit}_[dict get $gate_count $unit]"
  yosys rename $name $plain
  chtype -map $name $plain
  lappend gate_modules $plain
}
set gate_before [llength $gate_modules]

# Merge in rounds until no two modules are equal. A parent can only match
# once its children have been merged, so each round reaches one level more.
set gate_round 0
while {1} {
  incr gate_round
  set seen [dict create]
  set kept {}
  set merged 0
  foreach module $gate_modules {
    set key [gate_module_key $module $gate_scratch]
    if {[dict exists $seen $key]} {
      chtype -map $module [dict get $seen $key]
      delete $module
      incr merged
    } else {
      dict set seen $key $module
      lappend kept $module
    }
  }
  set gate_modules $kept
  puts "gate: dedup round $gate_round merged $merged modules"
  if {$merged == 0} {
    break
  }
}
file delete $gate_scratch
puts "gate: $gate_before instance modules merged into [llength $gate_modules]"
