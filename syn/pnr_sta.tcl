source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef [file join $::env(RESULTS_DIR) 6_final.spef]
if {![file exists $spef]} {
  error "missing $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set report [file join $::env(REPORTS_DIR) layout_sta.txt]
set channel [open $report w]

# cell and macro count, fill and tap cells left out
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {[string match CORE* $type] && $type ni {CORE_SPACER CORE_WELLTAP}} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $channel "cells $cells"
puts $channel "macros $macros"
puts $channel "area [format %.1f $area]"

# signal nets with two or more pins and no wire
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
  }
}
puts $channel "unrouted $unrouted"

foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  foreach {check type} {setup max hold min} {
    set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $type]]
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $type]]
    # unrounded, because a slack of -0.04 ps printed as -0.0 would read as met
    puts $channel "$check $corner $worst $total"
  }
}
close $channel

# worst paths of each corner with their clock paths, and the clock arrival at the flip-flops
# and the macros (cza_report_insertion, from hold_repair.tcl)
set paths [file join $::env(REPORTS_DIR) layout_paths.txt]
close [open $paths w]
foreach corner {WC BC} {
  foreach type {max min} {
    report_checks -path_delay $type -group_path_count 3 -endpoint_path_count 1 -digits 1 \
      -scenes [sta::find_scene $corner] -format full_clock_expanded >> $paths
  }
}
source [file join [file dirname $::env(SDC_FILE)] hold_repair.tcl]
set channel [open $paths a]
cza_report_insertion $channel
close $channel
puts "wrote $report"
