# ============================================================================
# constraints.sdc  Core clock and port timing
# ============================================================================

# Units are those of the ASAP7 libraries: ps and fF.

# ============================================================================
# Clock
# ============================================================================

set clock_period       2778
set clock_uncertainty  50
set clock_transition   20

create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty $clock_uncertainty [get_clocks i_clk]
set_clock_transition  $clock_transition  [get_clocks i_clk]

# The sample buffer laid out alone takes its recording and compute clocks on
# ports of its own, and its registers on them were not timed without a clock
# there. In a slice the same clocks leave the clock gates on i_clk, which the
# timers follow, so these ports get the period of i_clk and are timed
# against it as one synchronous group.
foreach gated_clock {i_record_clk i_compute_clk} {
  set gated_port [get_ports -quiet $gated_clock]
  if {[llength $gated_port] > 0} {
    create_clock -name $gated_clock -period $clock_period $gated_port
    set_clock_uncertainty $clock_uncertainty [get_clocks $gated_clock]
    set_clock_transition  $clock_transition  [get_clocks $gated_clock]
  }
}

# ============================================================================
# Ports
# ============================================================================

# Every port is registered at both ends of the block, so the outside logic
# gets 30 % of the period on the way in and out. The minimum input delay
# stands for the launching register of the neighbouring unit, which sits at
# the end of a clock tree like this one: about 100 ps of insertion delay and
# 50 ps of clock-to-output delay. The minimum output delay is a 20 ps hold
# margin at the capturing register.
set input_delay_max    [expr {0.3 * $clock_period}]
set input_delay_min    150
set output_delay_max   [expr {0.3 * $clock_period}]
set output_delay_min   -20
set port_load          4.0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock i_clk -max $input_delay_max  $data_inputs
set_input_delay  -clock i_clk -min $input_delay_min  $data_inputs
set_output_delay -clock i_clk -max $output_delay_max [all_outputs]
set_output_delay -clock i_clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load [all_outputs]

# ============================================================================
# Border budgets
# ============================================================================

# A port with logic on both sides of a border between units laid out apart
# would let each unit spend 70 % of the period on it. Such a port gets a
# stamp in ps after the clock edge, by which the driving unit has settled the
# value and from which the receiving unit may use it, so the two sides add up
# to one period. A receiver fed through top-level glue from several drivers
# takes the latest driver's stamp plus 200 ps for the glue.
set border_budgets {
  gmb_ingress_front       o_tick             850
  gmb_window_ctrl         i_tick             850
  gmb_slice               i_tick             850
  gmb_cascade_node        i_tick             850
  gmb_power_ctrl          i_tick             850

  gmb_window_ctrl         o_recording        1500
  gmb_window_ctrl         o_window_start     1650
  gmb_window_ctrl         o_accept           1650
  gmb_window_ctrl         o_deadline         1800
  gmb_window_ctrl         o_overrun          1650
  gmb_window_ctrl         o_swap             1650
  gmb_regs                i_recording        1500
  gmb_regs                i_accept           1650
  gmb_regs                i_overrun          1650
  gmb_regs                i_swap             1650
  gmb_ingress_front       i_recording        1500
  gmb_power_ctrl          i_recording        1500
  gmb_power_ctrl          i_window_start     1650
  gmb_slice               i_recording        1500
  gmb_slice               i_window_start     1650
  gmb_sequencer           i_accept           1650
  gmb_sequencer           i_deadline         1800

  gmb_power_ctrl          o_record_en        2200
  gmb_slice               i_record_en        2200

  gmb_power_ctrl          o_abandon          900
  gmb_cascade_node        i_abandon          900
  gmb_slice               i_abandon          900
  gmb_regs                i_fault_event      1100
  gmb_window_ctrl         i_abandon_event    1100

  gmb_slice               o_acc_valid        1389
  gmb_slice               o_acc_tag          1389
  gmb_slice               o_acc_partial      1389
  gmb_slice               o_acc_final        1389
  gmb_cascade_node        i_acc_valid        1389
  gmb_cascade_node        i_acc_tag          1389
  gmb_cascade_node        i_acc_partial      1389
  gmb_power_ctrl          i_acc_valid        1389
  gmb_power_ctrl          i_acc_last         1389

  gmb_artifact_corrector  o_chain_stop       900
  gmb_cascade_node        i_chain_stop       1100
  gmb_artifact_corrector  o_upper_addr       1944
  gmb_artifact_corrector  o_table_addr       1944
  gmb_regs                i_upper_addr       1944
  gmb_regs                i_table_addr       1944
  gmb_regs                o_table_data       1389
  gmb_regs                o_upper_data       1389
  gmb_artifact_corrector  i_table_data       1389
  gmb_artifact_corrector  i_upper_data       1389

  gmb_sequencer           o_bind_extension   2100
  gmb_sequencer           o_bind_record      2100
  gmb_sequencer           o_bind_valid       1111
  gmb_sequencer           o_bind_ready       1500
  gmb_sequencer           o_bind_bus_error   1500
  gmb_sequencer           o_bind_reject      1500
  gmb_window_ctrl         i_bind_extension   2100
  gmb_window_ctrl         i_bind_record      2100
  gmb_window_ctrl         i_bind_valid       1111
  gmb_window_ctrl         i_bind_ready       1500
  gmb_window_ctrl         i_bind_bus_error   1500
  gmb_window_ctrl         i_bind_reject      1500

  gmb_regs                o_offset           1111
  gmb_regs                o_remap            1389
  gmb_slice               i_offset           1111
  gmb_slice               i_remap            1389

  gmb_output_dma          o_dma_idle         1200
  gmb_regs                i_dma_idle         1200
  gmb_iq_demod            o_bank_hold        1111
  gmb_window_ctrl         o_bank_busy        1111
  gmb_regs                i_bank_busy        1311
}

# Synthesis gives the name of the design in sdc_design, because its
# current_design returns no name. The router's current_design does.
if {[info exists sdc_design]} {
  set border_design $sdc_design
} else {
  set border_design [current_design]
}

# A driver holds its value for the minimum input delay of its receiver. A
# row whose port is missing stops the run, so that a renamed port cannot
# lose its budget unseen.
foreach {unit port_name stamp} $border_budgets {
  if {$unit eq $border_design} {
    set border_port [get_ports -quiet $port_name]
    if {[llength $border_port] == 0} {
      error "border budget of $unit names $port_name, which it does not have"
    }
    if {[llength [get_ports -quiet -filter {direction == output} $port_name]] > 0} {
      set_output_delay -clock i_clk -max [expr {$clock_period - $stamp}] $border_port
      set_output_delay -clock i_clk -min [expr {-$input_delay_min}] $border_port
    } else {
      set_input_delay -clock i_clk -max $stamp $border_port
    }
  }
}

# ============================================================================
# Exceptions
# ============================================================================

# A run that sets sdc_reset_to_layout leaves the reset untimed. make synth
# sets it, because it builds no buffer tree for the reset, which reaches most
# registers of a build as one net. make synth-reset clears it and times the
# reset from the block pin through the buffer tree of its estimate. The
# layout of each unit times the reset from the unit's own port.
if {[info exists sdc_reset_to_layout] && $sdc_reset_to_layout} {
  set_false_path -from [get_ports i_rst_n]
}
