// ============================================================================
// gmb_tb_pkg.sv  Testbench counters shared by bound probes
// ============================================================================

package gmb_tb_pkg;

  longint unsigned ram_accesses = 0;
  longint unsigned ram_clock_faults = 0;

endpackage
