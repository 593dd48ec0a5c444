# ============================================================================
# floorplan_pre.tcl  Reset left untimed before placement
# ============================================================================

# The reset is one unbuffered net of very high fanout until placement buffers
# it, so the floorplan repair times data pins only. floorplan_post.tcl takes
# the exception back before the constraints are written for placement.
set_false_path -from [get_ports i_rst_n]
