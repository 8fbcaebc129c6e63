source $::env(SCRIPTS_DIR)/load.tcl

# After routing the clocks are propagated through the built tree and the parasitics are the
# SPEF that the flow extracted with OpenRCX. After placement the clocks are still ideal.
set routed [expr {[info exists ::env(CTG_TIMING_STAGE)] && $::env(CTG_TIMING_STAGE) eq "route"}]
if {$routed} {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  load_design 3_6_place_repair_timing.odb 3_place.sdc
  estimate_parasitics -placement
}

# Recovery and removal are checked at the clear pins, from the reset synchronizers in a build
# and from the reset ports in a unit run.
set sta_recovery_removal_checks_enabled 1

proc worst {selection corner delay} {
  set paths [find_timing_paths {*}$selection -corner $corner -path_delay $delay \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}

# Cells that drive a net along the path, counted from the launching register
proc logic_levels {path} {
  set levels 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  return [expr {max($levels - 1, 0)}]
}

proc largest_fanout {path} {
  set largest 0
  foreach point [get_property $path points] {
    set net [get_nets -quiet -of_objects [get_property $point pin]]
    if {[llength $net] == 1} {
      set largest [expr {max($largest, [llength [get_pins -of_objects $net]] - 1)}]
    }
  }
  return $largest
}

set clocks [lmap clock [all_clocks] {get_name $clock}]
set groups {}
foreach clock $clocks {
  lappend groups $clock [list -path_group $clock]
}
foreach from $clocks {
  foreach to $clocks {
    if {$from ne $to} {
      lappend groups "$from->$to" [list -from [get_clocks $from] -to [get_clocks $to]]
    }
  }
}

puts "== design"
puts "design $::env(DESIGN_NAME)"
puts "stage [expr {$routed ? {route} : {place}}]"
puts "instances [llength [get_cells *]]"
report_design_area

puts "== clocks"
foreach clock [all_clocks] {
  puts "clock [get_name $clock] [get_property $clock period]"
}

puts "== setup"
foreach {name selection} $groups {
  foreach corner {WC BC} {
    puts "setup $name $corner [worst $selection $corner max]"
  }
}

# Ports of a unit run carry the budgets of the SoC boundary, which at a unit boundary also
# apply to the unit's neighbours, so the paths between registers are given apart.
puts "== register to register"
foreach clock $clocks {
  set registers [all_registers -clock $clock]
  foreach corner {WC BC} {
    puts "internal $clock $corner [worst [list -from $registers -to $registers] $corner max]"
  }
}

puts "== hold"
foreach {name selection} $groups {
  foreach corner {WC BC} {
    puts "hold $name $corner [worst $selection $corner min]"
  }
}

# Worst recovery and removal slack at the asynchronous pins of the registers of each clock.
# These checks are also part of the setup and hold figures above.
puts "== recovery and removal"
foreach clock $clocks {
  set async_pins [all_registers -clock $clock -async_pins]
  puts "async_pins $clock [llength $async_pins]"
  foreach corner {WC BC} {
    if {[llength $async_pins] == 0} {
      puts "recovery $clock $corner none"
      puts "removal $clock $corner none"
    } else {
      puts "recovery $clock $corner [worst [list -to $async_pins] $corner max]"
      puts "removal $clock $corner [worst [list -to $async_pins] $corner min]"
    }
  }
}
foreach corner {WC BC} {
  foreach delay {max min} {
    set paths [find_timing_paths -to [all_registers -async_pins] -corner $corner -path_delay $delay \
      -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]
    puts "async_failing $corner $delay [llength $paths]"
  }
}

# Every endpoint that misses hold, and the worst hold slack at the data pins of the RAM
# macros, whose 50 ps hold requirement is the same at both corners
set macro_inputs {}
foreach cell [get_cells *] {
  if {[string match fake* [get_property $cell ref_name]]} {
    foreach pin [get_pins -of_objects $cell] {
      if {[get_property $pin direction] eq "input" && ![get_property $pin is_clock]} {
        lappend macro_inputs $pin
      }
    }
  }
}

puts "== failing hold endpoints"
foreach corner {WC BC} {
  set paths [find_timing_paths -corner $corner -path_delay min -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]
  puts "hold_failing $corner [llength $paths]"
}
foreach corner {WC BC} {
  if {[llength $macro_inputs] == 0} {
    puts "hold_macro $corner none"
  } else {
    puts "hold_macro $corner [worst [list -to $macro_inputs] $corner min]"
  }
}
foreach corner {WC BC} {
  report_clock_skew -hold -corner $corner -digits 1
}

puts "== failing setup paths"
set failing [find_timing_paths -corner WC -path_delay max -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
set shown 0
foreach path $failing {
  if {$shown == 200} {
    break
  }
  incr shown
  puts [format "failing %.1f | %s | %s | levels %d | fanout %d" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]] \
    [logic_levels $path] [largest_fanout $path]]
}
puts "failing_count [llength $failing]"

puts "== critical paths"
foreach {name selection} $groups {
  puts "critical $name"
  report_checks {*}$selection -corner WC -path_delay max -group_path_count 1 \
    -format full -fields {fanout cap slew} -digits 1
}
foreach clock $clocks {
  set registers [all_registers -clock $clock]
  puts "critical internal $clock"
  report_checks -from $registers -to $registers -corner WC -path_delay max -group_path_count 1 \
    -format full -fields {fanout cap slew} -digits 1
}

puts "== end"
