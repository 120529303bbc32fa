# Worst setup and hold slack of a flow result over the slow and fast scenes.
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(HRT_STA_DESIGN) $::env(HRT_STA_SDC)

# Before placement the reset tree is unbuffered, so recovery and removal
# checks are left to the routed netlist.
if { $::env(HRT_STA_STAGE) == "synth" } {
  set sta_recovery_removal_checks_enabled 0
} else {
  set sta_recovery_removal_checks_enabled 1
}

set report $::env(HRT_STA_REPORT)
set out [open $report w]
puts $out "scenes [sta::scenes]"
close $out
report_worst_slack -max -digits 1 >> $report
report_worst_slack -min -digits 1 >> $report
report_checks -path_delay max -group_path_count 5 > $report.paths
