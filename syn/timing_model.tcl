source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# one Liberty model a corner and one abstract, named as the instances that they stand for
set design [current_design]
set abstract $::env(MODEL_DIR)/$design.abstract.lef
write_abstract_lef -bloat_occupied_layers $abstract
set channel [open $abstract r]
set text [read $channel]
close $channel
file delete $abstract

foreach cell $::env(MODEL_CELLS) {
  foreach corner $::env(CORNERS) {
    write_timing_model -corner $corner -library_name ${cell}_$corner -cell_name $cell \
      $::env(MODEL_DIR)/${cell}_$corner.lib
  }
  set channel [open $::env(MODEL_DIR)/$cell.lef w]
  puts -nonewline $channel [regsub -all -line "^(MACRO|END) $design\$" $text "\\1 $cell"]
  close $channel
}
