// ============================================================================
// exclusions.vlt  Coverage exclusions, each with its reason
// ============================================================================

`verilator_config

// The macro files are simulation models of the PDK memories. The macros
// themselves are placed from the PDK, so their models are not taped-out RTL.
coverage_off -file "*/rtl/macros/*"

// The simulator never counts an if or case arm that ends in a return inside
// a function. Such arms show as uncovered and are left in, so that a real
// hole among them stays visible.
