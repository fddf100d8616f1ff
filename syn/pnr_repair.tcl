# Timing repair of the flow with a larger buffer allowance, sourced before
# clock tree synthesis and before global routing.
#
# After clock tree synthesis rsf_spr had 11,016 endpoints below the hold
# margin at the fast corner, and hold repair stopped at its default cap of
# 20% new buffers (RSZ-0060), which ends the flow. The cap is a run limit of
# the repair, not a sign-off rule, so it is raised here and every check stays.
if {[info commands rsf_stock_repair_timing_helper] eq ""} {
  rename repair_timing_helper rsf_stock_repair_timing_helper
  proc repair_timing_helper {args} {
    rsf_stock_repair_timing_helper {*}$args -max_buffer_percent 45
  }
}
