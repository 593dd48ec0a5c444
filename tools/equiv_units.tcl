# ============================================================================
# equiv_units.tcl  gatesyn build with every unit kept apart
# ============================================================================

# Arguments: top, file list, SDC, output folder, thread count, unit modules
# (one Tcl list), libraries. Each unit is built on its own, with its ports
# as written and nothing optimised across them, so that the equivalence
# check can take the units one at a time.
lassign $argv top file_list sdc_file out_dir threads units
set libraries [lrange $argv 6 end]

if {[llength $libraries] == 0} {
  error "equiv_units.tcl: no Liberty files given"
}
if {[llength $units] == 0} {
  error "equiv_units.tcl: no unit modules given"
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

# Design, units kept
set_keep_hierarchy -ports $units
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
report_cell_usage

write_netlist [file join $out_dir $top.v]
