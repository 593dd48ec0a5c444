// ============================================================================
// lint_waivers.vlt  Lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package holds the constants of every unit, and a single top or unit
// does not read all of them.
lint_off -rule UNUSEDPARAM -file "*/gmb_pkg.sv"

// Only the head node starts its token generator on the record pulse. The
// other nodes keep the port so that every node of the chain is wired alike.
lint_off -rule UNUSEDSIGNAL -file "*/gmb_cascade_node.sv" -match "*'i_record_valid'*"
