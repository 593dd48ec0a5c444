// ============================================================================
// tb_line_groups.sv  Harness for sixteen line engines and the accumulator
// ============================================================================

module tb_line_groups
  import gmb_pkg::*;
#(
    localparam int MAX_LINES         = LINES_PER_GROUP * MAX_GROUPS,
    localparam int ISSUE_COUNT_WIDTH = $clog2(MAX_LINES + 1)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // Line mode and group clock enables
    input  logic    [              LINE_MODE_WIDTH-1:0] line_mode,
    input  logic                                        wake,
    input  logic    [                   MAX_GROUPS-1:0] group_en,
    // Transfer from the read scheduler side
    input  logic                                        valid,
    output logic                                        stop,
    input  tag_t                                        tag,
    input  logic    [                              2:0] channel,
    input  logic    [   MAX_GROUPS*$bits(window_t)-1:0] window,
    input  logic    [   MAX_LINES*TAP_OFFSET_WIDTH-1:0] tap_offset,
    input  logic    [        MAX_LINES*PHASE_WIDTH-1:0] phase,
    input  weight_t                                     weight,
    // Group tokens
    output logic                                        acc_valid,
    input  logic                                        acc_stop,
    output tag_t                                        acc_tag,
    output logic    [             LINE_GROUP_WIDTH-1:0] acc_group,
    output logic    [LINES_PER_GROUP*PARTIAL_WIDTH-1:0] acc_partial,
    output logic    [            ISSUE_COUNT_WIDTH-1:0] issue_count,
    // Clock edges of each group since reset
    output logic    [                MAX_GROUPS*16-1:0] group_edges
);

  // Reset held from time 0
  // The simulator can evaluate a clock edge at time 0 from its random start
  // state, before the testbench drives rst_n. Reset is therefore forced until
  // the first edge of clk, so no flop or assertion sees that edge out of reset.
  logic clk_seen = 1'b0;
  logic rst_held_n;

  always @(posedge clk) clk_seen <= 1'b1;

  assign rst_held_n = rst_n && clk_seen;

  // ==========================================================================
  // Group clocks
  // ==========================================================================

  // Group 0 stands for the compute clock of the slice
  logic group_clk[MAX_GROUPS];

  for (genvar group = 0; group < MAX_GROUPS; group++) begin : g_gate
    logic [15:0] edges_r;

    gmb_clock_gate u_gate (
        .i_clk  (clk),
        .i_rst_n(rst_held_n),
        .i_en   (group_en[group]),
        .o_gclk (group_clk[group])
    );

    always_ff @(posedge group_clk[group]) begin
      if (!rst_held_n) begin
        edges_r <= '0;
      end else begin
        edges_r <= edges_r + 1'b1;
      end
    end

    assign group_edges[group*16+:16] = edges_r;
  end

  // ==========================================================================
  // Engines
  // ==========================================================================

  logic                              line_valid  [MAX_LINES];
  logic                              line_stop   [MAX_LINES];
  logic                              line_issued [MAX_LINES];
  tag_t                              line_tag    [MAX_LINES];
  logic        [                2:0] line_channel[MAX_LINES];
  logic signed [  CONTRIB_WIDTH-1:0] line_z      [MAX_LINES];
  logic                              acc_full;
  partial_t    [LINES_PER_GROUP-1:0] partial;

  for (genvar line = 0; line < MAX_LINES; line++) begin : g_line
    gmb_line_engine u_engine (
        .i_clk       (group_clk[line/LINES_PER_GROUP]),
        .i_rst_n     (rst_held_n),
        .i_valid     (valid),
        .o_stop      (line_stop[line]),
        .i_tag       (tag),
        .i_channel   (channel),
        .i_window    (window[(line/LINES_PER_GROUP)*$bits(window_t)+:$bits(window_t)]),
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

  gmb_slice_acc #(
      .MAX_LINES(MAX_LINES)
  ) u_acc (
      .i_clk        (group_clk[0]),
      .i_group_clk  ({group_clk[3], group_clk[2], group_clk[1]}),
      .i_rst_n      (rst_held_n),
      .i_wake       (wake),
      .i_line_mode  (line_mode),
      .i_valid      (line_valid[0]),
      .o_stop       (acc_full),
      .i_tag        (line_tag[0]),
      .i_channel    (line_channel[0]),
      .i_issued     (line_issued),
      .i_z          (line_z),
      .o_acc_valid  (acc_valid),
      .i_acc_stop   (acc_stop),
      .o_acc_tag    (acc_tag),
      .o_acc_group  (acc_group),
      .o_acc_partial(partial),
      .o_issue_count(issue_count)
  );

  assign stop        = line_stop[0];
  assign acc_partial = partial;

endmodule
