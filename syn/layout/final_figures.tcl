# ============================================================================
# final_figures.tcl  Slack of each corner, cells and unrouted nets
# ============================================================================

set figures_report [file join $::env(REPORTS_DIR) 6_figures.rpt]
set channel [open $figures_report w]

# Slack by corner
foreach corner $::env(CORNERS) {
  set setup_slack [worst_slack -max -corner $corner]
  set hold_slack  [worst_slack -min -corner $corner]
  puts $channel [format "corner %s setup worst slack %.2f" $corner $setup_slack]
  puts $channel [format "corner %s hold worst slack %.2f" $corner $hold_slack]
}

# Register clock pins that no clock reaches, whose paths are not timed
set register_pins [llength [all_registers -clock_pins]]
set clocked_pins  [llength [all_registers -clock [all_clocks] -clock_pins]]
puts $channel "unclocked register pins [expr {$register_pins - $clocked_pins}]"

# Cells and macros
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  switch [[$inst getMaster] getType] {
    CORE    { incr cells }
    BLOCK   { incr macros }
    default {}
  }
}
puts $channel "logic cells $cells"
puts $channel "macros $macros"

# Nets of two or more pins without a wire
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $channel "signal nets $signal_nets"
puts $channel "unrouted nets $unrouted_nets"

close $channel
