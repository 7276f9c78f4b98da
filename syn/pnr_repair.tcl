# HOLD BUFFER LIMIT
# A block whose inputs reach registers through no logic needs several hold buffers per input
# bit against its own clock tree, more than the resizer's default limit of 20% of the cells.
if {[info exists ::env(OKR_HOLD_BUFFER_PERCENT)] && $::env(OKR_HOLD_BUFFER_PERCENT) ne ""} {
  rename repair_timing_helper okr_repair_timing_helper
  proc repair_timing_helper {args} {
    okr_repair_timing_helper {*}$args -max_buffer_percent $::env(OKR_HOLD_BUFFER_PERCENT)
  }
}
