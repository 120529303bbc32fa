# Setup and hold slack of a flow result at every corner, in picoseconds.
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(HRT_STA_DESIGN) $::env(HRT_STA_SDC)

# Before placement the reset tree is unbuffered, so recovery and removal
# checks are left to the routed netlist.
if { $::env(HRT_STA_STAGE) == "synth" } {
  set sta_recovery_removal_checks_enabled 0
} else {
  set sta_recovery_removal_checks_enabled 1
}

set out [open $::env(HRT_STA_REPORT) w]
foreach corner [sta::corners] {
  set name [$corner name]
  set setup [sta::worst_slack_corner $corner max]
  set hold [sta::worst_slack_corner $corner min]
  puts $out [format "corner %s setup_wns %.1f hold_wns %.1f" $name \
    [sta::time_sta_ui $setup] [sta::time_sta_ui $hold]]
}
puts $out [format "cells %d" [llength [get_cells -hierarchical *]]]
close $out

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded \
  > $::env(HRT_STA_REPORT).paths
