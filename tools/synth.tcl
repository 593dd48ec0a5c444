# ============================================================================
# synth.tcl  gatesyn synthesis of one build or unit
# ============================================================================

# Arguments: top, file list, SDC, output folder, thread count, modules kept
# (one Tcl list, may be empty), then the libraries.
lassign $argv top file_list sdc_file out_dir threads keep
set libraries [lrange $argv 6 end]

source [file join [file dirname [info script]] read_design.tcl]

file mkdir $out_dir
set_thread_count $threads
read_libraries $libraries
read_design $top $file_list $sdc_file $keep {}

# Build
synthesize -stages [file join $out_dir stages]

# Reports
report_results
report_memories
report_cell_usage
report_checks -path_count 5 -path_delay min_max

# Worst endpoints from register to register, which port paths can hide above
puts "register to register"
report_checks -path_count 5 -from [all_registers -clock_pins] -to [all_registers -data_pins] -format end
puts "end of register to register"

# Every failing endpoint, one line each with its start point
report_checks -path_count 1000 -slack_max 0 -format end
report_wns
report_tns

# Worst path of every port, one bus at a time
proc port_bus {port} {
  regsub {(\[[0-9]+\])+$} [get_full_name $port] {} name
  return $name
}

proc report_port_paths {direction ports} {
  set buses [dict create]
  foreach port $ports {
    dict lappend buses [port_bus $port] $port
  }
  foreach bus [lsort [dict keys $buses]] {
    puts "port path $direction $bus"
    report_checks -$direction [dict get $buses $bus] -path_count 1 -format full
  }
}

report_port_paths from [all_inputs -no_clocks]
report_port_paths to [all_outputs]

write_netlist [file join $out_dir $top.v]
write_reference [file join $out_dir $top.ref.v]
