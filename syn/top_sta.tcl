# Slow-corner timing of the linked whole design

foreach variable {CZ_NETLIST CZ_SDC CZ_LIBS CZ_UNITS} {
  if {![info exists ::env($variable)] || $::env($variable) eq ""} {
    puts "synth-top: FAIL, $variable is not set"
    exit 1
  }
}

proc elapsed {start} {
  return [format "%.0f s" [expr {([clock milliseconds] - $start) / 1000.0}]]
}

# Read and link the netlist
set start [clock milliseconds]
foreach library $::env(CZ_LIBS) {
  read_liberty $library
}
read_verilog $::env(CZ_NETLIST)
link_design cz_acl_top
puts "synth-top: linked in [elapsed $start]"

# Check that every unit linked to its netlist. OpenSTA turns a module it
# cannot find into an empty black box, which would hide every path into it.
set unit_kind [dict create]
set unit_instance [dict create]
foreach unit $::env(CZ_UNITS) {
  set instances [get_cells -quiet -filter "ref_name == $unit" *]
  if {[llength $instances] == 0} {
    puts "synth-top: FAIL, no instance of $unit in the top"
    exit 1
  }
  foreach instance $instances {
    if {[$instance is_leaf]} {
      puts "synth-top: FAIL, [get_full_name $instance] ($unit) has no netlist"
      exit 1
    }
    dict set unit_kind [get_full_name $instance] $unit
    dict set unit_instance [get_full_name $instance] $instance
  }
  puts "synth-top: [llength $instances] x $unit"
}

read_sdc $::env(CZ_SDC)

# Before placement the reset tree is one unbuffered net, so cut the paths
# through its driver and time data pins only. Every unit but the one holding
# the synchronizer takes the same synchronized reset at its rst_n port, and
# that one takes the rst_n port of the top, which has no cell driver.
set reset_driver {}
foreach instance [dict values $unit_instance] {
  set drivers {}
  set reset_pin [$instance find_pin rst_n]
  if {$reset_pin eq "NULL" || $reset_pin eq ""} {
    continue
  }
  set iterator [$reset_pin connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {[$pin is_leaf] && [$pin is_driver]} {
      lappend drivers $pin
    }
  }
  $iterator finish
  if {[llength $drivers] > 1} {
    puts "synth-top: FAIL, [get_full_name $instance] takes a reset with [llength $drivers] drivers"
    exit 1
  }
  if {[llength $drivers] == 0} {
    continue
  }
  if {[llength $reset_driver] == 0} {
    set reset_driver $drivers
  } elseif {[get_full_name $drivers] ne [get_full_name $reset_driver]} {
    puts "synth-top: FAIL, [get_full_name $instance] takes a reset other than [get_full_name $reset_driver]"
    exit 1
  }
}
if {[llength $reset_driver] != 1} {
  puts "synth-top: FAIL, found no driver of the synchronized reset"
  exit 1
}
puts "synth-top: reset cut through [get_full_name $reset_driver]"
set_false_path -through $reset_driver

# Report the top's port paths apart from internal ones
group_path -name feedthrough -from [all_inputs -no_clocks] -to [all_outputs]
group_path -name inputs -from [all_inputs -no_clocks]
group_path -name outputs -to [all_outputs]

# Count cells, flops and macros
set macros [get_cells -hierarchical -filter "ref_name =~ fake*" *]
set flops [get_cells -hierarchical -filter "ref_name =~ DFF*" *]
puts "synth-top: [sta::network_leaf_instance_count] cells, [llength $flops] flops,\
  [llength $macros] macros"
unset flops

# Time the whole design
set start [clock milliseconds]
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1
puts "synth-top: timed in [elapsed $start]"
report_worst_slack -max -digits 1
report_tns -digits 1

# List every endpoint within 100 ps of the clock
puts "synth-top: endpoints with less than 100 ps of setup slack"
report_checks -path_delay max -slack_max 100 -group_path_count 1000 -endpoint_path_count 1 \
  -format end -digits 1

# Find the worst slack through each unit port from the slacks of the leaf
# pins on its net. A load inside the unit gives an input's slack, a load in
# the top's own logic or a top port gives an output's. An output that drives
# another unit directly is reported as that unit's input. The clock and the
# reset are left out, because the slack of a clock pin is that of the paths
# that start at its flop.
proc pin_side {pin unit_kind} {
  if {[$pin is_top_level_port]} {
    return port
  }
  set parent [get_full_name [[$pin instance] parent]]
  if {[dict exists $unit_kind $parent]} {
    return $parent
  }
  return top
}

proc side_kind {side unit_kind} {
  if {$side eq "port" || $side eq "top"} {
    return $side
  }
  return [dict get $unit_kind $side]
}

set start [clock milliseconds]
set pair_slack [dict create]
set pair_pin [dict create]
set unit_slack [dict create]
set crossing_count 0
foreach instance [dict keys $unit_kind] {
  set kind [dict get $unit_kind $instance]
  foreach port [get_pins -of_objects [dict get $unit_instance $instance]] {
    if {[$port port_name] in {clk rst_n}} {
      continue
    }
    set direction [get_property $port direction]
    set worst 1e30
    set worst_pin {}
    set other {}
    set iterator [$port connected_pin_iterator]
    while {[$iterator has_next]} {
      set pin [$iterator next]
      if {!([$pin is_leaf] || [$pin is_top_level_port])} {
        continue
      }
      set side [pin_side $pin $unit_kind]
      set inside [expr {$side eq $instance}]
      if {$direction eq "input" && !$inside && [$pin is_driver]} {
        set other $side
      }
      set counts [expr {$direction eq "input" ? $inside : !$inside && $side in {top port}}]
      if {$counts && [$pin is_load]} {
        set slack [get_property $pin slack_max]
        if {$slack < $worst} {
          set worst $slack
          set worst_pin $pin
        }
      }
      if {$direction eq "output" && $side in {top port}} {
        set other $side
      }
    }
    $iterator finish
    if {$worst_pin eq {} || $worst >= 1e29 || $other eq {}} {
      continue
    }
    incr crossing_count
    if {$direction eq "input"} {
      set pair "[side_kind $other $unit_kind] $kind"
      set key "$kind in"
    } else {
      set pair "$kind $other"
      set key "$kind out"
    }
    if {![dict exists $pair_slack $pair] || $worst < [dict get $pair_slack $pair]} {
      dict set pair_slack $pair $worst
      dict set pair_pin $pair $worst_pin
    }
    set keys [list $key]
    if {$direction eq "input" && $other ni {top port}} {
      lappend keys "[dict get $unit_kind $other] out"
    }
    foreach key $keys {
      if {![dict exists $unit_slack $key] || $worst < [dict get $unit_slack $key]} {
        dict set unit_slack $key $worst
      }
    }
  }
}
puts "synth-top: $crossing_count timed unit ports read in [elapsed $start]"

# Report each unit's worst slack in and out
puts "synth-top: worst slack through the ports of each unit"
puts [format "  %-24s %12s %12s" unit inputs outputs]
foreach unit $::env(CZ_UNITS) {
  set row {}
  foreach side {in out} {
    if {[dict exists $unit_slack "$unit $side"]} {
      lappend row [format "%.1f" [dict get $unit_slack "$unit $side"]]
    } else {
      lappend row -
    }
  }
  puts [format "  %-24s %12s %12s" $unit {*}$row]
}

# Report the worst path of each pair of neighbours, worst first
puts "synth-top: worst path between each pair of neighbours (top is the top's own logic)"
set pairs [lsort -real -stride 2 -index 1 $pair_slack]
set worst_crossing {}
foreach {pair slack} $pairs {
  set path {}
  foreach candidate [find_timing_paths -path_delay max -through [dict get $pair_pin $pair]] {
    if {$path eq {} || [get_property $candidate slack] < [get_property $path slack]} {
      set path $candidate
    }
  }
  if {$path eq {}} {
    puts "synth-top: FAIL, no path through [get_full_name [dict get $pair_pin $pair]]"
    exit 1
  }
  if {$worst_crossing eq {}} {
    set worst_crossing [dict get $pair_pin $pair]
  }
  puts [format "  %-22s -> %-22s %9.1f ps  %s -> %s" {*}$pair [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# Print the worst unit crossing in full
if {$worst_crossing ne {}} {
  puts "synth-top: worst path through a unit port"
  report_checks -path_delay max -through $worst_crossing -fields {fanout cap slew} -digits 1
}

# Report the worst path into and out of a macro. These reports and the
# ones above filter the search, so they come after the port slacks are read.
puts "synth-top: worst path into a macro"
report_checks -path_delay max -to [get_pins -of_objects $macros -filter "direction == input"] -digits 1
puts "synth-top: worst path out of a macro"
report_checks -path_delay max -from $macros -digits 1

# Summarize the worst path of each group
foreach group {clk inputs outputs feedthrough} {
  puts "synth-top: worst path, group $group"
  report_checks -path_delay max -path_group $group -group_path_count 1 -format summary -digits 1
}

# Judge the setup slack of the whole design
set worst [worst_slack -max]
if {$worst >= 1e29} {
  puts "synth-top: FAIL, no timed path"
  exit 1
}
if {$worst < 0.0} {
  puts [format "synth-top: FAIL, worst setup slack %.1f ps" $worst]
  exit 1
}
puts [format "synth-top: PASS, worst setup slack %+.1f ps" $worst]
