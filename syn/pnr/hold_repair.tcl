# Hold repair buffer limit

# Pass the repair a larger share of buffers than its default 20 % of the
# instances. The hold margin applies at every endpoint, and at BC each data
# input of a register file macro needs about three hold buffers to reach it,
# so the default limit stops the flow (RSZ-0060) before the repair is done.
if {[info commands sfr_orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper sfr_orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    sfr_orfs_repair_timing_helper {*}$args -max_buffer_percent $::env(SFR_HOLD_BUFFER_PERCENT)
  }
}
