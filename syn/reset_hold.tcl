# ============================================================================
# reset_hold.tcl  Fast-corner hold of the reset paths in OpenSTA
# ============================================================================

# Environment: RESET_TOP, RESET_NETLIST, RESET_SDC and FAST_LIBS. The netlist
# has no parasitics, so wires carry no load and clocks are ideal.
foreach library $::env(FAST_LIBS) {
  read_liberty $library
}
read_verilog $::env(RESET_NETLIST)
link_design $::env(RESET_TOP)

set sdc_reset_to_layout 0
read_sdc $::env(RESET_SDC)

puts "reset hold section worst"
report_checks -path_delay min -from [get_ports i_rst_n] -format full
set paths [find_timing_paths -path_delay min -from [get_ports i_rst_n] \
  -group_path_count 100000000 -endpoint_path_count 1]
set worst ""
set negative 0
foreach path $paths {
  set slack [get_property $path slack]
  if {$worst eq "" || $slack < $worst} {
    set worst $slack
  }
  if {$slack < 0} {
    incr negative
  }
}
puts "reset hold count endpoints [llength $paths]"
puts "reset hold count negative $negative"
puts "reset hold worst slack $worst"
