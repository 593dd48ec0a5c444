# ============================================================================
# buffer_faults.sby  No fault on lawful buffer reads
# ============================================================================

[options]
mode prove
depth 10
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D GMB_FV_BUFFER_FAULTS gmb_pkg.sv gmb_ram_1rw.sv gmb_clock_gate.sv gmb_fv_clock_cell.sv fakeram_256x128.sv gmb_sync_fifo.sv gmb_group_windows.sv gmb_read_address.sv gmb_read_base.sv gmb_read_issue.sv gmb_read_scheduler.sv gmb_sample_buffer.sv gmb_fv_buffer_reads.sv --top gmb_fv_buffer_reads
hierarchy -top gmb_fv_buffer_reads
tcl gmb_fv_clock_enable.tcl gmb_fv_buffer_reads i_clk u_record_gate.enable record_clk dut.i_record_clk
cutpoint w:*u_macro.rd_out
prep -top gmb_fv_buffer_reads

[files]
gmb_pkg.sv $GMB_FORMAL_PACKAGES/buffer_faults/gmb_pkg.sv
rtl/common/gmb_ram_1rw.sv
rtl/common/gmb_clock_gate.sv
formal/gmb_fv_clock_cell.sv
formal/gmb_fv_clock_enable.tcl
rtl/macros/fakeram_256x128.sv
rtl/common/gmb_sync_fifo.sv
rtl/buffer/gmb_group_windows.sv
rtl/buffer/gmb_read_address.sv
rtl/buffer/gmb_read_base.sv
rtl/buffer/gmb_read_issue.sv
rtl/buffer/gmb_read_scheduler.sv
rtl/buffer/gmb_sample_buffer.sv
formal/gmb_fv_buffer_reads.sv
