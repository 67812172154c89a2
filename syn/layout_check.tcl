source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set report [open $::env(REPORTS_DIR)/7_layout_check.rpt w]
set failed 0

# cells and macros without fill, and the share of the core they take
set cells 0
set area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $micron / $micron}]
puts $report "cells $cells"
puts $report [format "area %.1f" $area]
puts $report [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# signal nets of two or more pins, with and without routed metal
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "routed nets $routed"
puts $report "unrouted nets $unrouted"
if {$unrouted != 0} {
  incr failed
}

# opens and dead ends in the routed metal
set wiring_faults [check_wiring]
puts $report "wiring faults $wiring_faults"
if {$wiring_faults != 0} {
  incr failed
}

# The minimum port delays take the capturing register's hold time at a clock slew of 60 ps, so
# a tree that is slower at any register fails the check.
set clock_slew_limit 60.0
set clock_slew 0.0
foreach pin [all_registers -clock_pins] {
  set clock_slew [expr {max($clock_slew, [get_property $pin slew_max])}]
}
puts $report [format "clock slew %.1f" $clock_slew]
if {$clock_slew > $clock_slew_limit} {
  incr failed
}

# setup and hold at every corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    puts $report [format "%s %s slack %.1f" $corner $check $slack]
    if {$slack < 0} {
      incr failed
    }
  }
}
close $report

if {$failed != 0} {
  puts "layout: $failed checks failed"
  exit 1
}
