# ============================================================================
# cascade_abandon.sby  One contribution per channel-line, abandonment free
# ============================================================================

# make formal runs the bounded task. The reach task shows the covers of the
# harness and is run by hand.
[tasks]
bounded default
reach

[options]
bounded: mode bmc
bounded: depth 16
reach: mode cover
reach: depth 12
timeout 600

[engines]
bounded: abc bmc3 -c
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS gmb_pkg.sv gmb_sync_fifo.sv gmb_slice_acc.sv gmb_cascade_node.sv gmb_fv_cascade_abandon.sv --top gmb_fv_cascade_abandon
prep -top gmb_fv_cascade_abandon

[files]
gmb_pkg.sv $GMB_FORMAL_PACKAGES/cascade_abandon/gmb_pkg.sv
rtl/common/gmb_sync_fifo.sv
rtl/engine/gmb_slice_acc.sv
rtl/cascade/gmb_cascade_node.sv
formal/gmb_fv_cascade_abandon.sv
