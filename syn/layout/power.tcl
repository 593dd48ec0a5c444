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

# Activity of the unit's instance in the top-level run
read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_ACTIVITY)

# Reports
set report $::env(POWER_REPORT)
set channel [open $report w]
puts $channel "unit $::env(POWER_TOP)"
puts $channel "activity $::env(POWER_ACTIVITY)"
puts $channel "scope $::env(POWER_SCOPE)"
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
set cycles ""
set edges ""
set channel [open $::env(POWER_SPAN) r]
foreach line [split [read $channel] "\n"] {
  if {[lindex $line 0] eq "cycles"} {
    set cycles [lindex $line 1]
  } elseif {[lrange $line 0 2] eq [list clock $::env(POWER_SCOPE) i_clk]} {
    set edges [lindex $line 3]
  }
}
close $channel
if {$cycles eq "" || $edges eq ""} {
  error "power.tcl: $::env(POWER_SPAN) gives no cycle count or no i_clk edges of $::env(POWER_SCOPE)"
}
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
