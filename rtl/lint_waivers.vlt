// ============================================================================
// lint_waivers.vlt  Lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package holds the constants of every unit, and a single top or unit
// does not read all of them.
lint_off -rule UNUSEDPARAM -file "*/gmb_pkg.sv"
