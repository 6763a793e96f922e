# The input paths of a unit meet hold only with a buffer on most of them,
# because the port minimum starts at the ideal clock edge while the capturing
# flops sit behind the clock tree. That takes more than the resizer's default
# limit of buffers (a fifth of the instances), so the limit is raised.
rename repair_timing_helper ntw_repair_timing_helper
proc repair_timing_helper {args} {
  ntw_repair_timing_helper -max_buffer_percent 100 {*}$args
}
