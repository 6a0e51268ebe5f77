# Hold repair after the clock tree may add buffers up to 40% of the
# instances, where the resizer stops at 20%. The minimum input delays are set
# against the ideal clock, so once a unit has its own clock tree the short
# paths from its input ports need hold buffers, and ckd_cmd needs more than
# 20% of its instances.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper { args } {
  repair_timing_helper_flow {*}$args -max_buffer_percent 40
}
