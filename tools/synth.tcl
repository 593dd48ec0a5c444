# ============================================================================
# synth.tcl  gatesyn synthesis of one build
# ============================================================================

# Arguments: top, file list, SDC, output folder, thread count, libraries.
# The libraries come slow corner first, macros last, since the first file
# sets the time unit.
lassign $argv top file_list sdc_file out_dir threads
set libraries [lrange $argv 5 end]

if {[llength $libraries] == 0} {
  error "synth.tcl: no Liberty files given"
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
        error "synth.tcl: nested lists are not handled in $path"
      }
      set source [file join $folder $word]
      if {![file isfile $source]} {
        error "synth.tcl: $source from $path does not exist"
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
read_rtl -top $top {*}[read_file_list $file_list]
set_design_rules -same_polarity
set_reset_inputs i_rst_n

# Constraints
set sdc_pre_placement 1
read_sdc $sdc_file

# Build
synthesize -stages [file join $out_dir stages]

# Reports
report_results
report_memories
report_cell_usage
report_checks -path_count 5 -path_delay min_max

# Every failing endpoint, one line each with its start point
report_checks -path_count 1000 -slack_max 0 -format end
report_wns
report_tns

write_netlist [file join $out_dir $top.v]
write_reference [file join $out_dir $top.ref.v]
