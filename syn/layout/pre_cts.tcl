# ============================================================================
# pre_cts.tcl  Hooks before clock-tree synthesis of one unit
# ============================================================================

# A unit may need both the skew limit of its tree and the larger buffer
# allowance of its repairs, and the flow takes one hook at this step.
if {[info exists ::env(CLOCK_SKEW_LIMIT)] && $::env(CLOCK_SKEW_LIMIT) ne ""} {
  source $::env(CLOCK_SKEW_HOOK)
}

if {[info exists ::env(HOLD_BUFFER_PERCENT)] && $::env(HOLD_BUFFER_PERCENT) ne ""} {
  source [file join [file dirname [info script]] hold_repair.tcl]
}
