# ============================================================================
# cascade_sum.sby  One contribution per issued channel-line
# ============================================================================

[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS gmb_pkg.sv gmb_sync_fifo.sv gmb_slice_acc.sv gmb_cascade_node.sv gmb_fv_cascade_sum.sv --top gmb_fv_cascade_sum
prep -top gmb_fv_cascade_sum

[files]
gmb_pkg.sv $GMB_FORMAL_PACKAGES/cascade_sum/gmb_pkg.sv
rtl/common/gmb_sync_fifo.sv
rtl/engine/gmb_slice_acc.sv
rtl/cascade/gmb_cascade_node.sv
formal/gmb_fv_cascade_sum.sv
