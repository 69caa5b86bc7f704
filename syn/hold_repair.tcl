# hold repair at a unit's inputs needs a buffer on nearly every input bit, more than the
# resizer's default cap of 20 percent of the instances, so the cap is lifted to its limit of
# 100. a unit with fewer cells than the hold buffers it needs (the default table, whose port
# paths to the macros need about three buffers each) still reaches that cap, so the repair is
# called again, with the cap taken from the grown design, and a run that is still capped fails
if {[info procs cza_repair_timing_helper] eq ""} {
  rename repair_timing_helper cza_repair_timing_helper
  proc repair_timing_helper { args } {
    cza_report_insertion
    for {set pass 1} {$pass <= 4} {incr pass} {
      if {![catch {cza_repair_timing_helper {*}$args -max_buffer_percent 100} message]} {
        return
      }
      if {![string match *RSZ-0060* $message]} {
        error $message
      }
      puts "cza repair pass $pass reached the buffer cap"
    }
    error "timing repair still at the buffer cap after four passes"
  }
}

# the clock arrival at the flip-flops and at the RAM macros, printed into the stage log before
# each timing repair: CTS builds the macro sinks and the register sinks as two trees, and the
# skew between the two groups is what the hold repair at the macro pins has to pay for.
# late is the max arrival (the WC corner), early the min arrival (the BC corner)
proc cza_report_insertion { {channel stdout} } {
  set groups [dict create flops {} macros {}]
  foreach pin [get_pins -hierarchical -filter "is_clock"] {
    set master [get_property [get_cells -of_objects $pin] ref_name]
    if {[string match fake* $master]} {
      dict lappend groups macros $pin
    } elseif {[string match DFF* $master]} {
      dict lappend groups flops $pin
    }
  }
  dict for {group pins} $groups {
    if {![llength $pins]} {
      continue
    }
    foreach {edge property} {late arrival_max_rise early arrival_min_rise} {
      set values {}
      foreach pin $pins {
        set value [get_property $pin $property]
        if {[string is double -strict $value]} {
          lappend values $value
        }
      }
      if {[llength $values]} {
        set values [lsort -real $values]
        set sum [tcl::mathop::+ {*}$values]
        puts $channel [format "cza insertion %s %s: %d pins, min %.1f, mean %.1f, max %.1f ps" $group \
          $edge [llength $values] [lindex $values 0] [expr {$sum / [llength $values]}] \
          [lindex $values end]]
      }
    }
  }
}
