// ============================================================================
// tb_power_ctrl.sv  Harness for the power controller and its clock gates
// ============================================================================

module tb_power_ctrl
  import gmb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 64,
    localparam int NUM_SLICES   = NUM_CHANNELS / CHANNELS_PER_SLICE,
    localparam int EDGE_WIDTH   = 16
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Window control and ingress front
    input  logic                                            tick,
    input  logic [                          SLOT_WIDTH-1:0] slot,
    input  logic [                        PERIOD_WIDTH-1:0] period,
    input  logic                                            window_start,
    input  logic [                     WINDOW_ID_WIDTH-1:0] window_id,
    input  logic                                            recording,
    input  logic                                            beat_valid,
    input  logic                                            record_valid,
    input  logic [                       FNUMBER_WIDTH-1:0] fnumber,
    input  logic                                            skip,
    input  logic [                  SAMPLE_INDEX_WIDTH-1:0] length,
    input  logic [                         PITCH_WIDTH-1:0] pitch,
    input  logic [                        NUM_CHANNELS-1:0] dead,
    input  logic [                     LINE_MODE_WIDTH-1:0] line_mode,
    // Slice accumulators
    input  logic [                          NUM_SLICES-1:0] acc_valid,
    input  logic [                          NUM_SLICES-1:0] acc_stop,
    input  logic [                          NUM_SLICES-1:0] acc_last,
    // Controller outputs
    output logic [                          NUM_SLICES-1:0] record_en,
    output logic [                          NUM_SLICES-1:0] compute_en,
    output logic [           NUM_SLICES*(MAX_GROUPS-1)-1:0] group_en,
    output logic [                          NUM_SLICES-1:0] wake,
    output logic [                     WINDOW_ID_WIDTH-1:0] wake_window,
    output logic [       NUM_SLICES*SAMPLE_INDEX_WIDTH-1:0] wake_sample,
    output logic                                            wake_valid,
    output logic [       NUM_SLICES*SAMPLE_INDEX_WIDTH-1:0] resume_sample,
    output logic [                          NUM_SLICES-1:0] resume,
    output logic [                          NUM_SLICES-1:0] abandon,
    output logic [                     WINDOW_ID_WIDTH-1:0] abandon_id,
    // Edges of the gated clocks, counted from a random start
    output logic [               NUM_SLICES*EDGE_WIDTH-1:0] record_edges,
    output logic [               NUM_SLICES*EDGE_WIDTH-1:0] compute_edges,
    output logic [NUM_SLICES*(MAX_GROUPS-1)*EDGE_WIDTH-1:0] group_edges
);

  // Reset held from time 0
  // The simulator can evaluate a clock edge at time 0 from its random start
  // state, before the testbench drives rst_n. Reset is therefore forced until
  // the first edge of clk, so no flop or assertion sees that edge out of reset.
  logic clk_seen = 1'b0;
  logic rst_held_n;

  always @(posedge clk) clk_seen <= 1'b1;

  assign rst_held_n = rst_n && clk_seen;

  sample_index_t                  wake_sample_array  [NUM_SLICES];
  sample_index_t                  resume_sample_array[NUM_SLICES];
  logic          [MAX_GROUPS-1:1] group_en_array     [NUM_SLICES];

  gmb_power_ctrl #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_held_n),
      .i_tick         (tick),
      .i_slot         (slot),
      .i_period       (period),
      .i_window_start (window_start),
      .i_window_id    (window_id),
      .i_recording    (recording),
      .i_beat_valid   (beat_valid),
      .i_record_valid (record_valid),
      .i_fnumber      (fnumber),
      .i_skip         (skip),
      .i_length       (length),
      .i_pitch        (pitch),
      .i_dead         (dead),
      .i_line_mode    (line_mode),
      .i_acc_valid    (acc_valid),
      .i_acc_stop     (acc_stop),
      .i_acc_last     (acc_last),
      .o_record_en    (record_en),
      .o_compute_en   (compute_en),
      .o_group_en     (group_en_array),
      .o_wake         (wake),
      .o_wake_window  (wake_window),
      .o_wake_sample  (wake_sample_array),
      .o_wake_valid   (wake_valid),
      .o_resume_sample(resume_sample_array),
      .o_resume       (resume),
      .o_abandon      (abandon),
      .o_abandon_id   (abandon_id)
  );

  always_comb begin
    for (int k = 0; k < NUM_SLICES; k++) begin
      wake_sample[SAMPLE_INDEX_WIDTH*k+:SAMPLE_INDEX_WIDTH]   = wake_sample_array[k];
      resume_sample[SAMPLE_INDEX_WIDTH*k+:SAMPLE_INDEX_WIDTH] = resume_sample_array[k];
      group_en[(MAX_GROUPS-1)*k+:(MAX_GROUPS-1)]              = group_en_array[k];
    end
  end

  // ==========================================================================
  // Clock gates
  // ==========================================================================

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_slice
    logic                  record_gclk;
    logic                  compute_gclk;
    logic [EDGE_WIDTH-1:0] record_edges_r;
    logic [EDGE_WIDTH-1:0] edges_r;

    gmb_clock_gate u_record_gate (
        .i_clk  (clk),
        .i_rst_n(rst_held_n),
        .i_en   (record_en[k]),
        .o_gclk (record_gclk)
    );

    always_ff @(posedge record_gclk) begin
      record_edges_r <= record_edges_r + 1'b1;
    end

    assign record_edges[EDGE_WIDTH*k+:EDGE_WIDTH] = record_edges_r;

    gmb_clock_gate u_compute_gate (
        .i_clk  (clk),
        .i_rst_n(rst_held_n),
        .i_en   (compute_en[k]),
        .o_gclk (compute_gclk)
    );

    always_ff @(posedge compute_gclk) begin
      edges_r <= edges_r + 1'b1;
    end

    assign compute_edges[EDGE_WIDTH*k+:EDGE_WIDTH] = edges_r;

    for (genvar g = 1; g < MAX_GROUPS; g++) begin : g_group
      localparam int INDEX = (MAX_GROUPS - 1) * k + g - 1;

      logic                  group_gclk;
      logic [EDGE_WIDTH-1:0] group_edges_r;

      gmb_clock_gate u_group_gate (
          .i_clk  (clk),
          .i_rst_n(rst_held_n),
          .i_en   (group_en_array[k][g]),
          .o_gclk (group_gclk)
      );

      always_ff @(posedge group_gclk) begin
        group_edges_r <= group_edges_r + 1'b1;
      end

      assign group_edges[EDGE_WIDTH*INDEX+:EDGE_WIDTH] = group_edges_r;
    end
  end

endmodule
