# ============================================================================
# iq_sum.sby  IQ outputs sum exactly their own samples
# ============================================================================

# make formal runs the proof task. The bounded task runs the deliberate test
# bugs to a trace from reset, and the reach task shows the covers of the
# harness. Both are run by hand.
[tasks]
proof default
bounded
reach

[options]
proof: mode prove
proof: depth 2
bounded: mode bmc
bounded: depth 18
reach: mode cover
reach: depth 26
timeout 600

[engines]
proof: smtbmc bitwuzla
bounded: abc bmc3
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS -D GMB_FV_IQ_PROOF gmb_pkg.sv gmb_clock_gate.sv gmb_fv_clock_cell.sv gmb_fv_iq_mixer.sv gmb_iq_filter.sv gmb_iq_queue.sv gmb_iq_demod.sv gmb_fv_bind_iq.sv gmb_fv_iq_sum.sv gmb_fv_iq_sum_invariants.sv --top gmb_fv_iq_sum
hierarchy -top gmb_fv_iq_sum
# The accumulators are memories and the gated flops have enables, so both
# become plain flops before the gated clock is moved to the harness clock.
memory
dffunmap
rename -enumerate t:$dff
tcl gmb_fv_clock_enable.tcl gmb_fv_iq_sum i_clk dut.u_gate.enable dut.iq_clk dut.u_mixer.i_clk dut.u_filter.i_clk
cutpoint w:dut.u_filter.s6_term_i_r* w:dut.u_filter.s6_term_q_r*
prep -top gmb_fv_iq_sum
bmuxmap
opt -full

[files]
gmb_pkg.sv $GMB_FORMAL_PACKAGES/iq_sum/gmb_pkg.sv
rtl/common/gmb_clock_gate.sv
formal/gmb_fv_clock_cell.sv
formal/gmb_fv_clock_enable.tcl
formal/gmb_fv_iq_mixer.sv
rtl/iq/gmb_iq_filter.sv
rtl/iq/gmb_iq_queue.sv
rtl/iq/gmb_iq_demod.sv
formal/gmb_fv_bind_iq.sv
formal/gmb_fv_iq_sum.sv
formal/gmb_fv_iq_sum_invariants.sv
