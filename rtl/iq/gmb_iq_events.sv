// ============================================================================
// gmb_iq_events.sv  Bank hold and counts of both IQ lanes
// ============================================================================

module gmb_iq_events
  import gmb_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Lanes 0 and 1
    input  logic [                   1:0] i_bank_hold    [NUM_LANES],
    input  logic [ IQ_OPS_STEP_WIDTH-1:0] i_ops_increment[NUM_LANES],
    input  logic [ IQ_SAT_STEP_WIDTH-1:0] i_sat_increment[NUM_LANES],
    // To the registers
    output logic [                   1:0] o_bank_hold,
    output logic [IQ_EVENT_OPS_WIDTH-1:0] o_ops_increment,
    output logic [IQ_EVENT_SAT_WIDTH-1:0] o_sat_increment
);

  // Both lane counts are registers, so the sums go straight to the event
  // stage of the registers and keep the timing of one lane.
  assign o_bank_hold = i_bank_hold[0] | i_bank_hold[1];
  assign o_ops_increment = IQ_EVENT_OPS_WIDTH'(i_ops_increment[0]) + IQ_EVENT_OPS_WIDTH'(i_ops_increment[1]);
  assign o_sat_increment = IQ_EVENT_SAT_WIDTH'(i_sat_increment[0]) + IQ_EVENT_SAT_WIDTH'(i_sat_increment[1]);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_lane_ops_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(i_ops_increment[0]) <= IQ_BRANCH_TAPS && 32'(i_ops_increment[1]) <= IQ_BRANCH_TAPS);

  a_lane_sat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(i_sat_increment[0]) <= 2 * IQ_MAX_PUSH && 32'(i_sat_increment[1]) <= 2 * IQ_MAX_PUSH);
`endif

endmodule
