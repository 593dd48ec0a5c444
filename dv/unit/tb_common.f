// ============================================================================
// tb_common.f  Sources of the wrapper harness
// ============================================================================

-F ../../rtl/sim_models.f
../../rtl/common/gmb_ram_1rw.sv
../../rtl/common/gmb_sync_fifo.sv
../../rtl/common/gmb_clock_gate.sv
tb_common.sv
