# ============================================================================
# keep_module_ports.tcl  laypnr setting for layouts with kept modules
# ============================================================================

# Buffers, clock trees, ties and new logic stay on one side of each port of a
# kept module, so that every module of the routed netlist has the ports of
# its text and can be proved alone. Without it the repairs and the clock tree
# gave the delay generator's parts up to 23 new ports each.
set_opt_config -keep_module_ports 1

# Logic behind an output of a kept module that the unit does not read stays
# as well. The floorplan's dead-logic pass had removed the knot schedule's
# transmit-term outputs, which a four-line delay generator leaves unread, so
# the routed part no longer matched its text.
proc eliminate_dead_logic {args} {
  puts "keep_module_ports: dead logic of the kept modules left in place"
}
