source $::env(SCRIPTS_DIR)/util.tcl

# the block's top from the shell's netlist and the units' models, or a layout of the whole block
if {$::env(TIMING_SCOPE) eq "whole"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  source $::env(SCRIPTS_DIR)/read_liberty.tcl
  set models [lsort [glob -nocomplain $::env(MODEL_DIR)/*.lef]]
  if {$models eq ""} {
    error "timing: no unit model in $::env(MODEL_DIR)"
  }
  foreach corner $::env(CORNERS) {
    foreach model $models {
      read_liberty -corner $corner [file rootname $model]_$corner.lib
    }
  }
  read_lef $::env(TECH_LEF)
  read_lef $::env(SC_LEF)
  foreach lef [concat $::env(ADDITIONAL_LEFS) $models] {
    read_lef $lef
  }
  read_verilog $::env(TOP_NETLIST)
  link_design -hier $::env(DESIGN_NAME)
  read_sdc $::env(SDC_FILE)
  source $::env(PLATFORM_DIR)/setRC.tcl
  if {[env_var_exists_and_non_empty SHELL_SPEF]} {
    read_spef $::env(SHELL_SPEF)
  }
}
set_propagated_clock [all_clocks]

# units, as instances of a model or as the registers under an instance's name
set units {}
if {$::env(TIMING_SCOPE) eq "whole"} {
  set units $::env(UNIT_INSTANCES)
  foreach unit $units {
    set inside_clocks($unit) {}
    set inside_data($unit) {}
  }
  set all_clocks [all_registers -clock_pins]
  set all_data [all_registers -data_pins]
  foreach {pins kind} [list $all_clocks inside_clocks $all_data inside_data] {
    foreach pin $pins {
      set name [get_full_name $pin]
      foreach unit $units {
        if {[string first "$unit." $name] == 0} {
          lappend ${kind}($unit) $pin
          break
        }
      }
    }
  }
} else {
  set model_names [lmap model $models {file rootname [file tail $model]}]
  foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell ref_name] in $model_names} {
      lappend units [get_full_name $cell]
    }
  }
  set all_clocks [all_registers -clock_pins]
  set all_data [all_registers -data_pins]
  foreach unit $units {
    set inside_clocks($unit) [get_pins $unit/clk]
    set inside_data($unit) [get_pins -of_objects [get_cells $unit] \
      -filter "direction == input && name != clk"]
    lappend all_clocks {*}$inside_clocks($unit)
    lappend all_data {*}$inside_data($unit)
  }
}

proc outside {pins inside} {
  set names {}
  foreach pin $inside {
    dict set names [get_full_name $pin] 1
  }
  set result {}
  foreach pin $pins {
    if {![dict exists $names [get_full_name $pin]]} {
      lappend result $pin
    }
  }
  return $result
}

proc worst {corner delay from to} {
  if {$from eq "" || $to eq ""} {
    return {}
  }
  set result {}
  foreach path [find_timing_paths -from $from -to $to -path_delay $delay -corner $corner \
    -group_path_count 1] {
    set slack [get_property $path slack]
    if {$result eq "" || $slack < [lindex $result 0]} {
      set result [list $slack [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
  return $result
}

# worst paths into and out of each unit from the other units and the shell's registers
set report [open $::env(TIMING_REPORT) w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts $report [format "%s %s worst %.1f" $corner $check [worst_slack -$delay -corner $corner]]
  }
}
foreach corner $::env(CORNERS) {
  foreach check {setup hold} {
    set between($corner,$check) {}
  }
}
foreach unit $units {
  set outside_clocks [outside $all_clocks $inside_clocks($unit)]
  set outside_data [outside $all_data $inside_data($unit)]
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      foreach {way from to} [list into $outside_clocks $inside_data($unit) \
        out $inside_clocks($unit) $outside_data] {
        set path [worst $corner $delay $from $to]
        if {$path eq ""} {
          puts $report "unit $unit $way $corner $check none"
        } else {
          lassign $path slack start end
          puts $report [format "unit %s %s %s %s %.1f %s %s" $unit $way $corner $check $slack \
            $start $end]
          if {$between($corner,$check) eq "" || $slack < $between($corner,$check)} {
            set between($corner,$check) $slack
          }
        }
      }
    }
  }
}
foreach corner $::env(CORNERS) {
  foreach check {setup hold} {
    if {$between($corner,$check) eq ""} {
      puts $report "$corner $check between units none"
    } else {
      puts $report [format "%s %s between units %.1f" $corner $check $between($corner,$check)]
    }
  }
}
close $report

# the latest and earliest paths of the whole top, clock by clock
set report [open $::env(TIMING_PATHS) w]
close $report
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -format full_clock_expanded -digits 1 >> $::env(TIMING_PATHS)
  }
}
