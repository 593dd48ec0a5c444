# ============================================================================
# floorplan_post.tcl  Reset timed again from placement on
# ============================================================================

unset_path_exceptions -from [get_ports i_rst_n]
