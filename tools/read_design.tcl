# ============================================================================
# read_design.tcl  File list, libraries and sources for gatesyn
# ============================================================================

# File list, one level, with // and # comments
proc read_file_list {path} {
  set folder [file dirname [file normalize $path]]
  set channel [open $path r]
  set sources {}
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {$word eq "-F" || $word eq "-f"} {
        close $channel
        error "nested lists are not handled in $path"
      }
      set source [file join $folder $word]
      if {![file isfile $source]} {
        close $channel
        error "$source from $path does not exist"
      }
      lappend sources $source
    }
  }
  close $channel
  return $sources
}

# Libraries, slow corner first and macros last, since the first file sets the
# time unit
proc read_libraries {libraries} {
  if {[llength $libraries] == 0} {
    error "no Liberty files given"
  }
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*} {*}$libraries
}

# Design, rules and constraints, the same for every build. Modules in keep
# stay in the netlist with the names and ports of the text, so that each can
# be proved alone and the layout can keep them.
proc read_design {top file_list sdc_file keep rtl_options {reset_to_layout 1}} {
  read_rtl -top $top {*}$rtl_options {*}[read_file_list $file_list]
  if {[llength $keep] > 0} {
    set_keep_hierarchy -ports {*}$keep
  }
  set_design_rules -same_polarity
  set_reset_inputs i_rst_n

  # Read by the SDC, which then leaves the reset untimed
  uplevel #0 [list set sdc_reset_to_layout $reset_to_layout]

  # Also read by the SDC, which picks its border budgets by the design's
  # name. current_design in gatesyn returns a handle, not the name.
  uplevel #0 [list set sdc_design $top]
  read_sdc $sdc_file
}
