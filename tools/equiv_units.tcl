# ============================================================================
# equiv_units.tcl  gatesyn build of one part of a design
# ============================================================================

# Arguments: top, file list, SDC, output folder, thread count, black boxes
# (one Tcl list), parameters of the top as name=value (one Tcl list), then
# the libraries. Each part is built with the parts below it as black boxes
# named by their parameters, so that it has stages of its own to guide the
# equivalence check.
lassign $argv top file_list sdc_file out_dir threads blackboxes parameters
set libraries [lrange $argv 7 end]

source [file join [file dirname [info script]] read_design.tcl]

file mkdir $out_dir
set_thread_count $threads
read_libraries $libraries

set options {}
foreach box $blackboxes {
  lappend options -blackbox $box
}
if {[llength $blackboxes] > 0} {
  lappend options -boxes_by_parameters
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_design $top $file_list $sdc_file {} $options

# Build
synthesize -stages [file join $out_dir stages]

# Reports
report_results
report_cell_usage

write_netlist [file join $out_dir $top.v]
