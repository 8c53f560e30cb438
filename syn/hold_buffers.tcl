# The macro pins of the step buffer take their inputs straight from the ports and sit behind the
# insertion delay of the clock tree, so every pin needs a chain of hold buffers. That is well over
# the resizer's default cap of 20 percent of the instances, at which it stops with an error, so the cap
# is raised. The hold checks themselves are unchanged.
if {[info commands als_repair_timing_helper] eq ""} {
  rename repair_timing_helper als_repair_timing_helper
  proc repair_timing_helper {args} {
    als_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
