source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set sta_recovery_removal_checks_enabled 0

# named paths of the bank engine, each given as report_checks arguments over nets and
# registers that keep their names through synthesis
set macros [get_cells -hierarchical -filter "ref_name == fakeram7_256x256"]
if {[llength $macros] == 0} {
  error "ct_paths: no fakeram7_256x256 macro in the netlist"
}
set ram_controls {}
foreach macro $macros {
  foreach pin [get_pins -of_objects $macro] {
    if {[regexp {/(addr_in|ce_in|we_in)} [get_full_name $pin]]} {
      lappend ram_controls $pin
    }
  }
}
if {[llength $ram_controls] == 0} {
  error "ct_paths: no address, enable or write pin on the way RAM macros"
}

# -through takes the driving pins, because two -through lists of nets crash the search.
# every pattern must match, so that a renamed net or register fails the run
proc nets {patterns} {
  set pins {}
  foreach pattern $patterns {
    set found {}
    foreach net [get_nets -quiet $pattern] {
      foreach pin [get_pins -quiet -of_objects $net] {
        if {[get_property $pin direction] eq "output"} {
          lappend found $pin
        }
      }
    }
    if {[llength $found] == 0} {
      error "ct_paths: no driven net matches $pattern"
    }
    lappend pins {*}$found
  }
  return $pins
}

proc cells {patterns} {
  set cells {}
  foreach pattern $patterns {
    set found [get_cells -quiet $pattern]
    if {[llength $found] == 0} {
      error "ct_paths: no cell matches $pattern"
    }
    lappend cells {*}$found
  }
  return $cells
}

set paths [list \
  relocate_to_issue [list -through [nets update_relocate] -through [nets issue]] \
  relocate_to_ram [list -through [nets update_relocate] -through [nets issue] -to $ram_controls] \
  relocate_to_pop [list -through [nets update_relocate] -to [get_ports packet_pop_o]] \
  issue_any_to_ram [list -through [nets issue] -to $ram_controls] \
  issue_to_ram [list -from [cells {u_stages/c_op* u_stages/u_op* u_stages/w_op*}] -through [nets issue] -to $ram_controls] \
  issue_to_pop [list -from [cells {u_stages/c_op* u_stages/u_op* u_stages/w_op*}] -to [get_ports packet_pop_o]] \
  update_write [list -through [nets {source_rows*}] -through [nets {update_write*}]] \
  update_rows [list -through [nets {source_rows*}] -through [nets {update_rows*}]] \
  compare [list -from $macros -to [cells {u_read/u_location*}]] \
  aging [list -through [nets {update_expired*}]] \
]

if {[info exists ::env(CT_PATHS)]} {
  set selected $::env(CT_PATHS)
} else {
  set selected {}
}

set report [file join $::env(REPORTS_DIR) ct_paths.txt]
set summary [open $report w]
set missing {}
foreach {name arguments} $paths {
  if {[llength $selected] && [lsearch -exact $selected $name] < 0} {
    continue
  }
  set ends [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1 \
    {*}$arguments]
  if {[llength $ends] == 0} {
    puts $summary [format "%-18s no path" $name]
    lappend missing $name
    continue
  }
  set end [lindex $ends 0]
  set slack [get_property $end slack]
  set start [get_full_name [get_property $end startpoint]]
  set finish [get_full_name [get_property $end endpoint]]
  puts $summary [format "%-18s %8.1f  %s -> %s" $name $slack $start $finish]
}
close $summary

foreach {name arguments} $paths {
  if {[llength $selected] && [lsearch -exact $selected $name] < 0} {
    continue
  }
  set channel [open $report a]
  puts $channel "\npath $name"
  close $channel
  report_checks -path_delay max -group_path_count 1 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 1 {*}$arguments >> $report
}
puts "wrote $report"

# a named path that no longer exists means a pattern has lost its net or register
if {[llength $missing]} {
  puts "ct_paths: no path for $missing"
  exit 1
}
