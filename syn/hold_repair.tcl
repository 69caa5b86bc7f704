# hold repair at a unit's inputs needs a buffer on nearly every input bit, more than the
# resizer's default cap of 20 percent of the instances, so the cap is lifted
if {[info procs cza_repair_timing_helper] eq ""} {
  rename repair_timing_helper cza_repair_timing_helper
  proc repair_timing_helper { args } {
    cza_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
