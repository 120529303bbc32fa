# Worst and total negative setup and hold slack of a flow result in each scene.
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(HRT_STA_DESIGN) $::env(HRT_STA_SDC)

# Before placement the reset tree is unbuffered, so recovery and removal
# checks are left to the routed netlist.
if { $::env(HRT_STA_STAGE) == "synth" } {
  set sta_recovery_removal_checks_enabled 0
} else {
  set sta_recovery_removal_checks_enabled 1
  set_propagated_clock [all_clocks]
  set spef $::env(RESULTS_DIR)/6_final.spef
  if { ![file exists $spef] } {
    puts "sta_report: no $spef"
    exit 1
  }
  read_spef $spef
}

set report $::env(HRT_STA_REPORT)
set out [open $report w]
set paths_out [open $report.paths w]
foreach scene {WC BC} {
  foreach {check kind} {setup max hold min} {
    set ends [find_timing_paths -path_delay $kind -scenes $scene \
      -group_path_count 10000000 -endpoint_path_count 1 -slack_max 1e9]
    set worst ""
    set tns 0.0
    foreach path_end $ends {
      set slack [get_property $path_end slack]
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
      if { $slack < 0 } {
        set tns [expr { $tns + $slack }]
      }
    }
    if { $worst eq "" } {
      puts "sta_report: no $check paths in scene $scene"
      exit 1
    }
    puts $out [format "%s %s wns %.1f tns %.1f endpoints %d" $scene $check $worst $tns [llength $ends]]
  }
}

# OUTPUT HOLD
# The chip outputs carry their own minimum output delay, so their hold is
# reported apart from the internal endpoints.
foreach scene {WC BC} {
  set ends [find_timing_paths -path_delay min -to [all_outputs] -scenes $scene \
    -group_path_count 10000000 -endpoint_path_count 1 -slack_max 1e9]
  if { [llength $ends] == 0 } {
    puts "sta_report: no output hold paths in scene $scene"
    exit 1
  }
  set worst ""
  foreach path_end $ends {
    set slack [get_property $path_end slack]
    if { $worst eq "" || $slack < $worst } {
      set worst $slack
    }
  }
  puts $out [format "%s output_hold wns %.1f endpoints %d" $scene $worst [llength $ends]]
}
close $out
close $paths_out

foreach scene {WC BC} {
  foreach kind {max min} {
    report_checks -path_delay $kind -scenes $scene -group_path_count 3 >> $report.paths
  }
}

# WORST SETUP PATHS
# One line per endpoint for the worst WC setup endpoints: slack, start and end
# pins, then every cell on the path as instance and library cell.
set limit [expr { [info exists ::env(HRT_STA_WORST)] ? $::env(HRT_STA_WORST) : 3000 }]
set out [open $report.worst w]
set ends [find_timing_paths -path_delay max -scenes WC -sort_by_slack \
  -group_path_count $limit -endpoint_path_count 1 -slack_max 1e9]
foreach path_end $ends {
  set cells [list]
  set last ""
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    # A pin on a kept hierarchy boundary belongs to the module instances as
    # well, so only the leaf cell is listed.
    set cell ""
    foreach candidate [get_cells -quiet -of_objects $pin] {
      if { ![get_property $candidate is_hierarchical] } {
        set cell $candidate
        break
      }
    }
    if { $cell eq "" } {
      continue
    }
    set name [get_full_name $cell]
    if { $name ne $last } {
      lappend cells "$name:[get_property $cell ref_name]"
      set last $name
    }
  }
  puts $out [format "path\t%.1f\t%s\t%s\t%s" [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]] [join $cells " "]]
}
close $out

# ROUTING AND SIZE
# A signal net with two or more pins and no wire is unrouted.
set block [ord::get_db_block]
set out [open $report a]
if { $::env(HRT_STA_STAGE) != "synth" } {
  set unrouted 0
  foreach net [$block getNets] {
    if { [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
      continue
    }
    set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
    if { $pins >= 2 && [$net getWire] eq "NULL" } {
      incr unrouted
    }
  }
  puts $out "unrouted nets $unrouted"
}
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]] } {
    continue
  }
  incr cells
  set area [expr { $area + [$master getWidth] * [$master getHeight] }]
}
set dbu [$block getDbUnitsPerMicron]
puts $out [format "cells %d area %.1f" $cells [expr { $area / $dbu / $dbu }]]
close $out
