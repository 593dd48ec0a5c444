# ============================================================================
# equiv_units.tcl  gatesyn build of one unit or of the glue
# ============================================================================

# Arguments: top, file list, SDC, output folder, thread count, black boxes
# (one Tcl list), parameters of the top as name=value (one Tcl list), then
# the libraries. The glue of a build is synthesized with its units as black
# boxes named by their parameters, and each unit alone with the parameters
# of its instances, so that every part has stages of its own to guide the
# equivalence check.
lassign $argv top file_list sdc_file out_dir threads blackboxes parameters
set libraries [lrange $argv 7 end]

if {[llength $libraries] == 0} {
  error "equiv_units.tcl: no Liberty files given"
}

# File list
proc read_file_list {path} {
  set folder [file dirname [file normalize $path]]
  set channel [open $path r]
  set sources {}
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {$word eq "-F" || $word eq "-f"} {
        error "equiv_units.tcl: nested lists are not handled in $path"
      }
      set source [file join $folder $word]
      if {![file isfile $source]} {
        error "equiv_units.tcl: $source from $path does not exist"
      }
      lappend sources $source
    }
  }
  close $channel
  return $sources
}

file mkdir $out_dir
set_thread_count $threads

# Libraries
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*} {*}$libraries

# Design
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
read_rtl -top $top {*}$options {*}[read_file_list $file_list]
set_design_rules -same_polarity
set_reset_inputs i_rst_n

# Constraints
set sdc_pre_placement 1
read_sdc $sdc_file

# Build
synthesize -stages [file join $out_dir stages]

# Reports
report_results
report_cell_usage

write_netlist [file join $out_dir $top.v]
