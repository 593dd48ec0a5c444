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

// The mirrored table is built by a function that only sets a localparam,
// so it runs at elaboration and never in simulation. Its lines (58 to 64,
// as the generator writes them) would always show as unhit.
coverage_off -file "*/rtl/iq/gmb_iq_table.sv" -lines 58-64

// The top level ties the slice's line mode to four lines until the slice
// forms 16 lines (Known Issues, K83), so the arms of 8- and 16-line banks
// that set the window's last group cannot be reached.
coverage_off -file "*/rtl/slice/gmb_slice.sv" -lines 282-283
