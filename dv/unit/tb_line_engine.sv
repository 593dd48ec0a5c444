// ============================================================================
// tb_line_engine.sv  Harness for four line engines and the accumulator
// ============================================================================

module tb_line_engine
  import gmb_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     abandon,
    // Transfer from the read scheduler side
    input  logic                                     valid,
    output logic                                     stop,
    input  tag_t                                     tag,
    input  logic    [                           2:0] channel,
    input  window_t                                  window,
    input  logic    [NUM_LINES*TAP_OFFSET_WIDTH-1:0] tap_offset,
    input  logic    [     NUM_LINES*PHASE_WIDTH-1:0] phase,
    input  weight_t                                  weight,
    // Partials
    output logic                                     acc_valid,
    input  logic                                     acc_stop,
    output tag_t                                     acc_tag,
    output logic    [   NUM_LINES*PARTIAL_WIDTH-1:0] acc_partial,
    output logic    [                           2:0] issue_count
);

  // Reset held from time 0
  // The simulator can evaluate a clock edge at time 0 from its random start
  // state, before the testbench drives rst_n. Reset is therefore forced until
  // the first edge of clk, so no flop or assertion sees that edge out of reset.
  logic clk_seen = 1'b0;
  logic rst_held_n;

  always @(posedge clk) clk_seen <= 1'b1;

  assign rst_held_n = rst_n && clk_seen;

  // Pipeline reset, formed as the slice forms it from a registered abandon
  logic abandon_r;
  logic pipe_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_held_n) begin
      abandon_r <= 1'b0;
    end else begin
      abandon_r <= abandon;
    end
  end

  assign pipe_rst_n = rst_held_n && !abandon_r;

  logic                            line_valid  [NUM_LINES];
  logic                            line_stop   [NUM_LINES];
  logic                            line_issued [NUM_LINES];
  tag_t                            line_tag    [NUM_LINES];
  logic        [              2:0] line_channel[NUM_LINES];
  logic signed [CONTRIB_WIDTH-1:0] line_z      [NUM_LINES];
  logic                            acc_full;
  partial_t    [    NUM_LINES-1:0] partial;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    gmb_line_engine u_engine (
        .i_clk       (clk),
        .i_rst_n     (pipe_rst_n),
        .i_valid     (valid),
        .o_stop      (line_stop[line]),
        .i_tag       (tag),
        .i_channel   (channel),
        .i_window    (window),
        .i_tap_offset(tap_offset[line*TAP_OFFSET_WIDTH+:TAP_OFFSET_WIDTH]),
        .i_phase     (phase[line*PHASE_WIDTH+:PHASE_WIDTH]),
        .i_weight    (weight),
        .o_valid     (line_valid[line]),
        .i_stop      (acc_full),
        .o_issued    (line_issued[line]),
        .o_tag       (line_tag[line]),
        .o_channel   (line_channel[line]),
        .o_z         (line_z[line])
    );
  end

  // A four-line accumulator has no group clocks and one group per sample
  /* verilator lint_off PINCONNECTEMPTY */
  gmb_slice_acc u_acc (
      .i_clk        (clk),
      .i_group_clk  ('0),
      .i_rst_n      (pipe_rst_n),
      .i_wake       (1'b0),
      .i_line_mode  (LINE_MODE_WIDTH'(LINE_MODE_4)),
      .i_valid      (line_valid[0]),
      .o_stop       (acc_full),
      .i_tag        (line_tag[0]),
      .i_channel    (line_channel[0]),
      .i_issued     (line_issued),
      .i_z          (line_z),
      .o_acc_valid  (acc_valid),
      .i_acc_stop   (acc_stop),
      .o_acc_tag    (acc_tag),
      .o_acc_group  (),
      .o_acc_partial(partial),
      .o_issue_count(issue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign stop        = line_stop[0];
  assign acc_partial = partial;

endmodule
