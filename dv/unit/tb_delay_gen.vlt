`verilator_config

// Only the harness ports are reached from the testbench
public_flat_rw -module "tb_delay_gen" -var "*"
