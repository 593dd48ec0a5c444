# ============================================================================
# keep_module_ports.tcl  laypnr setting for layouts with kept modules
# ============================================================================

# Buffers, clock trees, ties and new logic stay on one side of each port of a
# kept module, so that every module of the routed netlist has the ports of
# its text and can be proved alone. Without it the repairs and the clock tree
# gave the delay generator's parts up to 23 new ports each.
set_opt_config -keep_module_ports 1
