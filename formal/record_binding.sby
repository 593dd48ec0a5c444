# ============================================================================
# record_binding.sby  One parameter record per transmit
# ============================================================================

# make formal runs the proof task. The reach task shows the covers of the
# harness and is run by hand. Both take the memories as registers, because
# the stored records held as arrays kept the induction past its limit.
[tasks]
proof default
reach

[options]
proof: mode prove
proof: depth 2
reach: mode cover
reach: depth 30
timeout 600

[engines]
proof: smtbmc --nomem bitwuzla
reach: smtbmc --nomem yices

[script]
read_slang -D SYNTHESIS gmb_pkg.sv gmb_record_multiplier.sv gmb_record_check.sv gmb_record_line_unit.sv gmb_record_wide_fields.sv gmb_record_check_wide.sv gmb_sequencer.sv gmb_window_ctrl.sv gmb_fv_record_binding.sv --top gmb_fv_record_binding
hierarchy -top gmb_fv_record_binding
cutpoint w:u_sequencer.u_check.o_busy w:u_sequencer.u_check.o_done w:u_sequencer.u_check.o_pass
cutpoint w:u_sequencer.u_check_wide.o_busy w:u_sequencer.u_check_wide.o_done w:u_sequencer.u_check_wide.o_pass
prep -top gmb_fv_record_binding

[files]
gmb_pkg.sv $GMB_FORMAL_PACKAGES/record_binding/gmb_pkg.sv
rtl/control/gmb_record_multiplier.sv
rtl/control/gmb_record_check.sv
rtl/control/gmb_record_line_unit.sv
rtl/control/gmb_record_wide_fields.sv
rtl/control/gmb_record_check_wide.sv
rtl/control/gmb_sequencer.sv
rtl/control/gmb_window_ctrl.sv
formal/gmb_fv_record_binding.sv
