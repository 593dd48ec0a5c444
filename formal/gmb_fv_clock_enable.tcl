# ============================================================================
# gmb_fv_clock_enable.tcl  Gated-clock flops as enable flops for proofs
# ============================================================================

# Arguments: module, ungated clock, enable, then every wire that carries
# the gated clock. The proofs accept no derived clock, so each flop on these
# wires is moved to the ungated clock as an enable flop, which holds its
# value in a cycle where the gate's enable is low. Run on the flattened
# design before prep, while the flops are still plain $dff cells.

lassign $argv module clock enable
set gated_clocks [lrange $argv 3 end]

# Gated flops
set wires {}
foreach gated_clock $gated_clocks {
  lappend wires $module/w:$gated_clock
  if {[llength $wires] > 1} {
    lappend wires %u
  }
}
set gated [yosys tee -q -s result.string select -list {*}$wires %co:+\[CLK\] $module/c:* %i]
set plain [yosys tee -q -s result.string select -list {*}$wires %co:+\[CLK\] $module/t:\$dff %i]
yosys select -assert-count 1 $module/w:$enable
yosys select -assert-count 1 $module/w:$clock

if {[llength $gated] == 0} {
  error "no flop is clocked by $gated_clocks in $module"
}
if {[llength $gated] != [llength $plain]} {
  error "a flop on $gated_clocks in $module is not a plain \$dff"
}

# Enable from the gate
foreach path $gated {
  set cell [string range $path [string length $module/] end]
  yosys chtype -set \$dffe $path
  yosys setparam -set EN_POLARITY 1'1 $path
  yosys cd $module
  yosys connect -port $cell EN $enable
  yosys connect -port $cell CLK $clock
  yosys cd ..
}

puts "gmb_fv_clock_enable: [llength $gated] flops of $module take $enable on $clock"
