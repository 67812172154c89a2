source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set failed 0

# opens and dead ends in the routed metal
set wiring_faults [check_wiring]
puts "layout: wiring faults $wiring_faults"
if {$wiring_faults != 0} {
  incr failed
}

# setup and hold at every corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    puts [format "layout: %s %s worst slack %.1f" $corner $check $slack]
    if {$slack < 0} {
      incr failed
    }
  }
}

if {$failed != 0} {
  puts "layout: $failed checks failed"
  exit 1
}
