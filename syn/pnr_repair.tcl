# HOLD BUFFER LIMIT
# A block whose inputs reach registers through no logic needs several hold buffers per input
# bit against its own clock tree, more than the resizer's default limit of 20% of the cells.
if {[info exists ::env(OKR_HOLD_BUFFER_PERCENT)] && $::env(OKR_HOLD_BUFFER_PERCENT) ne ""} {
  rename repair_timing_helper okr_repair_timing_helper
  proc repair_timing_helper {args} {
    okr_repair_timing_helper {*}$args -max_buffer_percent $::env(OKR_HOLD_BUFFER_PERCENT)
  }
}

# PLACEMENT OF HOLD BUFFERS
# Those buffers crowd the rows next to the input pins, so detailed placement may move a
# cell further than its default reach to find a free site.
if {[info exists ::env(OKR_DPL_DISPLACEMENT)] && $::env(OKR_DPL_DISPLACEMENT) ne ""} {
  rename detailed_placement okr_detailed_placement
  proc detailed_placement {args} {
    okr_detailed_placement -max_displacement $::env(OKR_DPL_DISPLACEMENT) {*}$args
  }
}
