# Hold repair may add buffers up to 40 % of the cells instead of 20 %, because
# the unit's ports reach thousands of registers and macro pins directly.
if {[info procs ::stock_repair_timing_helper] eq ""} {
  rename ::repair_timing_helper ::stock_repair_timing_helper
  proc ::repair_timing_helper {args} {
    ::stock_repair_timing_helper {*}$args -max_buffer_percent 40
  }
}
