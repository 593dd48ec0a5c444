# ============================================================================
# hold_repair.tcl  Larger buffer allowance for the timing repairs
# ============================================================================

# A unit with many short port and enable paths can use up the repair's
# default allowance of buffers before hold is met at the fast corner. The
# repairs after clock-tree synthesis and after global routing therefore get
# HOLD_BUFFER_PERCENT of the instance count instead.
if {[info procs flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
  }
}
