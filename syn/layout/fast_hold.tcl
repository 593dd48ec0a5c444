# ============================================================================
# fast_hold.tcl  Hold of the routed unit on fast-corner cells alone
# ============================================================================

# The flow links the slow-corner cells and maps the fast corner onto their
# arcs. The fast-corner XNOR2x2 and XOR2x2 carry a non-unate arc from each
# input that the slow-corner cells lack, so the flow passes that arc by at
# the fast corner, and it can be up to 6 ps faster than the arcs that are
# timed. Here the fast-corner cells are linked alone, so every arc is timed,
# on the same layout, constraints and parasitics as the final report.

set results $::env(LAYOUT_RESULTS)

foreach library $::env(FAST_LIBS) {
  read_liberty $library
}
read_db   [file join $results 6_final.odb]
read_sdc  $::env(LAYOUT_SDC)
set_propagated_clock [all_clocks]
read_spef [file join $results 6_final.spef]

set channel [open $::env(FAST_HOLD_REPORT) w]
puts $channel [format "fast corner hold worst slack %.2f" [worst_slack -min]]
puts $channel "fast corner hold violation count [sta::endpoint_violation_count min]"

# Paths through the cells with the extra arc
set xor_cells {}
foreach master {XNOR2x2_ASAP7_75t_R XOR2x2_ASAP7_75t_R} {
  set xor_cells [concat $xor_cells [get_cells -quiet -filter "ref_name == $master" *]]
}
puts $channel "fast corner XNOR2x2 and XOR2x2 cells [llength $xor_cells]"
if {[llength $xor_cells] > 0} {
  set xor_outputs [get_pins -of_objects $xor_cells -filter "direction == output"]
  set xor_paths [find_timing_paths -path_delay min -through $xor_outputs]
  if {[llength $xor_paths] > 0} {
    set xor_slack [get_property [lindex $xor_paths 0] slack]
    puts $channel [format "fast corner hold worst slack through them %.2f" $xor_slack]
  }
}
close $channel

report_checks -path_delay min -group_path_count 3 -format full_clock_expanded
