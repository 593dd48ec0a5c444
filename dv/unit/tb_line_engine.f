// ============================================================================
// tb_line_engine.f  Sources of the line engine harness
// ============================================================================

../../rtl/gmb_pkg.sv
../../rtl/common/gmb_sync_fifo.sv
../../rtl/engine/gmb_coeff_table.sv
../../rtl/engine/gmb_line_engine.sv
../../rtl/engine/gmb_slice_acc.sv
tb_line_engine.sv
