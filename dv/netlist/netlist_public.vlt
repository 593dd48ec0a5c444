// ============================================================================
// netlist_public.vlt  Testbench ports visible to cocotb
// ============================================================================

`verilator_config

public_flat_rw -module "gmb_tb_top" -var "*"
