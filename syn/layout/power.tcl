# ============================================================================
# power.tcl  Power of one routed unit from simulated activity
# ============================================================================

# Inputs from the environment
foreach name {POWER_TOP POWER_NETLIST POWER_SDC POWER_SPEF POWER_LIBS POWER_ACTIVITY POWER_SPAN POWER_SCOPE POWER_REPORT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "power.tcl: $name is not set"
  }
}
foreach name {POWER_NETLIST POWER_SDC POWER_SPEF POWER_ACTIVITY POWER_SPAN} {
  if {![file isfile $::env($name)]} {
    error "power.tcl: $::env($name) does not exist"
  }
}

# Design
foreach library $::env(POWER_LIBS) {
  read_liberty $library
}
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)
set_propagated_clock [all_clocks]
read_spef $::env(POWER_SPEF)

# Span and traced clocks
set span [dict create clocks {} enables {}]
set channel [open $::env(POWER_SPAN) r]
foreach line [split [read $channel] "\n"] {
  switch -- [lindex $line 0] {
    start_ps -
    end_ps -
    cycles {
      dict set span [lindex $line 0] [lindex $line 1]
    }
    clock {
      dict set span clocks [list [lindex $line 1] [lindex $line 2]] [lindex $line 3]
    }
    enable {
      dict set span enables [lindex $line 1] [lrange $line 2 3]
    }
  }
}
close $channel
foreach key {start_ps end_ps cycles} {
  if {![dict exists $span $key]} {
    error "power.tcl: $::env(POWER_SPAN) gives no $key"
  }
}
set cycles [dict get $span cycles]
set span_ps [expr {[dict get $span end_ps] - [dict get $span start_ps]}]

# Activity of the unit's instance in the top-level run
read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_ACTIVITY)

# Clock gates
# The timer derives a gated clock from the duty of the gate's enable, which
# it would otherwise estimate from the unit's inputs. Every clock-gate cell
# therefore takes the edges of its wrapper's gated clock and the duty of
# its enable from the dump, and a gate whose wrapper was not traced fails
# the run.
set gate_lines {}
foreach lib_cell [get_lib_cells *] {
  if {![get_property $lib_cell is_clock_gate]} {
    continue
  }
  foreach cell [get_cells -quiet -filter "ref_name == [get_name $lib_cell]" *] {
    set name [get_full_name $cell]
    if {![regexp {^(.+)\.u_icg$} $name -> wrapper]} {
      error "power.tcl: clock gate $name is not the cell of a clock-gate wrapper"
    }
    set scope $::env(POWER_SCOPE)/[string map {. /} $wrapper]
    set key [list $scope o_gclk]
    if {![dict exists $span clocks $key] || ![dict exists $span enables $scope]} {
      error "power.tcl: the wrapper $scope of clock gate $name is not traced in $::env(POWER_SPAN)"
    }
    set edges [dict get $span clocks $key]
    lassign [dict get $span enables $scope] toggles high_ps
    set_power_activity -pins [get_pins $name/GCLK] -clock i_clk \
      -activity [expr {2.0 * $edges / $cycles}] -duty [expr {0.5 * $edges / $cycles}]
    set_power_activity -pins [get_pins $name/ENA] -clock i_clk \
      -activity [expr {double($toggles) / $cycles}] -duty [expr {double($high_ps) / $span_ps}]
    lappend gate_lines "gate $name edges $edges enable toggles $toggles high [format %.4f [expr {double($high_ps) / $span_ps}]]"
  }
}

# Reports
set report $::env(POWER_REPORT)
set channel [open $report w]
puts $channel "unit $::env(POWER_TOP)"
puts $channel "activity $::env(POWER_ACTIVITY)"
puts $channel "scope $::env(POWER_SCOPE)"
puts $channel "gates [llength $gate_lines]"
foreach line $gate_lines {
  puts $channel $line
}
close $channel

report_activity_annotation >> $report

# Nets with a pin whose activity was read
set listing [file rootname $report].annotated
report_activity_annotation -report_annotated > $listing
set channel [open $listing r]
set annotated_nets {}
set listed 0
foreach line [split [read $channel] "\n"] {
  if {[string trim $line] eq "Annotated pins:"} {
    set listed 1
  } elseif {$listed && [llength $line] == 2} {
    set name [lindex $line 1]
    set object [get_ports -quiet $name]
    if {$object eq ""} {
      set object [get_pins -quiet $name]
    }
    if {$object eq ""} {
      error "power.tcl: annotated pin $name is neither a port nor a pin"
    }
    foreach net [get_nets -quiet -of_objects $object] {
      dict set annotated_nets [get_full_name $net] 1
    }
  }
}
close $channel
if {!$listed} {
  error "power.tcl: $listing holds no list of annotated pins"
}
set channel [open $report a]
puts $channel "nets [llength [get_nets *]] annotated [dict size $annotated_nets]"
close $channel

# Power with the clock of the constraints
set channel [open $report a]
puts $channel "section free-running clock"
close $channel
report_power -digits 4 >> $report

# Power with the clock at its traced rate
# A defined clock takes its activity from its period, whatever the dump
# says, so a gated clock would count as running. The clock is defined
# again with the mean period of its traced edges over the transmit, which
# scales the clock tree and every activity derived from the clock.
set key [list $::env(POWER_SCOPE) i_clk]
if {![dict exists $span clocks $key]} {
  error "power.tcl: $::env(POWER_SPAN) gives no i_clk edges of $::env(POWER_SCOPE)"
}
set edges [dict get $span clocks $key]
if {$edges == 0} {
  error "power.tcl: i_clk of $::env(POWER_SCOPE) has no edge in the transmit"
}
set period [get_property [get_clocks i_clk] period]
create_clock -name i_clk -period [expr {$period * $cycles / $edges}] [get_ports i_clk]
set_propagated_clock [all_clocks]

set channel [open $report a]
puts $channel "section traced clock rate"
close $channel
report_power -digits 4 >> $report
