source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# the reset tree is not buffered before placement, so recovery and removal checks on the
# asynchronous pins are left to the placed design
set sta_recovery_removal_checks_enabled 0

set scene [sta::find_scene WC]
set report [file join $::env(REPORTS_DIR) synth_sta.txt]
set channel [open $report w]
# unrounded, because a slack of -0.04 ps printed as -0.0 would read as met
puts $channel "worst slack [sta::time_sta_ui [sta::worst_slack_scene $scene max]]"
puts $channel "total negative slack [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene max]]"
close $channel
report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $report
puts "wrote $report"
