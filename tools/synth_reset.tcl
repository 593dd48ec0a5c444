# ============================================================================
# synth_reset.tcl  gatesyn estimate of the reset tree of a build
# ============================================================================

# Arguments: top, file list, SDC, output folder, thread count, 1 to leave the
# reset to layout as make synth does, then the libraries.
lassign $argv top file_list sdc_file out_dir threads reset_to_layout
set libraries [lrange $argv 6 end]

source [file join [file dirname [info script]] read_design.tcl]

file mkdir $out_dir
set_thread_count $threads
read_libraries $libraries
read_design $top $file_list $sdc_file {} {} $reset_to_layout

# Buffer every net of 16 register pins or more in the netlist, the reset
# among them, and keep those buffers, so that the reset is timed through a
# tree rather than as one net of every register.
set_layout_estimate -figures {pin_trees 16 hand_over 0}

synthesize
report_results
report_estimate

# Counts
set reset_port [get_ports i_rst_n]
set register_pins [all_registers -data_pins]
set gate_pins [get_pins -quiet -hierarchical */ENA]

# The reset also reaches the clock pins behind the clock gates, so only the
# data pins of registers count as reached registers.
set data_pins [dict create]
foreach pin $register_pins {
  dict set data_pins [get_full_name $pin] 1
}
set reached_registers 0
foreach pin [get_fanout -from $reset_port -endpoints_only] {
  if {[dict exists $data_pins [get_full_name $pin]]} {
    incr reached_registers
  }
}
set reached_gates 0
foreach pin $gate_pins {
  foreach start [get_fanin -to $pin -startpoints_only] {
    if {[get_full_name $start] eq "i_rst_n"} {
      incr reached_gates
    }
  }
}
puts "reset count registers [llength [all_registers -cells]]"
puts "reset count register data pins [llength $register_pins]"
puts "reset count clock gates [llength $gate_pins]"
puts "reset count registers reached $reached_registers"
puts "reset count clock gates reached $reached_gates"

# Worst paths
puts "reset section worst"
report_checks -from $reset_port -path_count 1 -format full
puts "reset section clock gates"
if {[llength $gate_pins] > 0} {
  report_checks -from $reset_port -to $gate_pins -path_count 1 -format full
} else {
  puts "no clock gate"
}
puts "reset section readies"
foreach ready {o_afe_tready* o_axi_bready o_axi_rready} {
  set ports [get_ports -quiet $ready]
  if {[llength $ports] > 0} {
    report_checks -from $reset_port -to $ports -path_count 1 -format full
  }
}

# Every endpoint timed from the reset, one line each
puts "reset section endpoints"
report_checks -from $reset_port -path_count 100000000 -format end
puts "reset section end"

write_netlist [file join $out_dir $top.v]
