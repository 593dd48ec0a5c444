// ============================================================================
// tb_offset_gen.sv  Harness of the offset generator with line groups
// ============================================================================

module tb_offset_gen
  import gmb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 64,
    parameter  int SLICE_INDEX  = 7,
    parameter  int MAX_LINES    = LINES_PER_GROUP * MAX_GROUPS,
    localparam int ALL_LINES    = LINES_PER_GROUP * MAX_GROUPS,
    localparam int EDGE_WIDTH   = 16,
    localparam int ROOT_BITS    = (ENGINE_RADICAND_WIDTH + 1) / 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Gate enables of line groups 1 to 3, as the power controller drives them
    input logic [MAX_GROUPS-1:1] i_group_en,

    input logic                    i_tick,
    input logic [  SLOT_WIDTH-1:0] i_slot,
    input logic [PERIOD_WIDTH-1:0] i_period,

    input logic                                i_wake,
    input sample_index_t                       i_wake_sample,
    input window_id_t                          i_window_id,
    input record_t                             i_record,
    input logic          [LINE_MODE_WIDTH-1:0] i_line_mode,
    input logic                                i_diverging,
    input logic signed   [   SOURCE_WIDTH-1:0] i_source_x,
    input logic signed   [   SOURCE_WIDTH-1:0] i_source_z,
    input sine_t                               i_line_sine  [ALL_LINES],
    input sample_index_t                       i_length,
    input logic          [    PITCH_WIDTH-1:0] i_pitch,

    output logic                                  o_start_valid,
    output logic [$clog2(CHANNELS_PER_SLICE)-1:0] o_start_channel,
    output logic [                 ROOT_BITS-1:0] o_start_root,
    output logic [                   ROOT_BITS:0] o_start_remainder,
    output logic [                           2:0] o_start_fine,

    output logic                                         o_off_valid,
    input  logic                                         i_off_stop,
    output tag_t                                         o_off_tag,
    output logic        [$clog2(CHANNELS_PER_SLICE)-1:0] o_off_channel,
    output logic signed [               DELAY_WIDTH-1:0] o_off_delta  [MAX_LINES],

    // Edges that each group clock passed, counted from a random start
    output logic [(MAX_GROUPS-1)*EDGE_WIDTH-1:0] o_group_edges
);

  logic [MAX_GROUPS-1:1] group_clk;

  for (genvar group = 1; group < MAX_GROUPS; group++) begin : g_group
    logic [EDGE_WIDTH-1:0] edges_r;

    gmb_clock_gate u_group_gate (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_group_en[group]),
        .o_gclk (group_clk[group])
    );

    always_ff @(posedge group_clk[group]) begin
      edges_r <= edges_r + 1'b1;
    end

    assign o_group_edges[EDGE_WIDTH*(group-1)+:EDGE_WIDTH] = edges_r;
  end

  gmb_offset_gen #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SLICE_INDEX (SLICE_INDEX),
      .MAX_LINES   (MAX_LINES)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_group_clk      (group_clk),
      .i_tick           (i_tick),
      .i_slot           (i_slot),
      .i_period         (i_period),
      .i_wake           (i_wake),
      .i_wake_sample    (i_wake_sample),
      .i_window_id      (i_window_id),
      .i_record         (i_record),
      .i_line_mode      (i_line_mode),
      .i_diverging      (i_diverging),
      .i_source_x       (i_source_x),
      .i_source_z       (i_source_z),
      .i_line_sine      (i_line_sine),
      .i_length         (i_length),
      .i_pitch          (i_pitch),
      .o_start_valid    (o_start_valid),
      .o_start_channel  (o_start_channel),
      .o_start_root     (o_start_root),
      .o_start_remainder(o_start_remainder),
      .o_start_fine     (o_start_fine),
      .o_off_valid      (o_off_valid),
      .i_off_stop       (i_off_stop),
      .o_off_tag        (o_off_tag),
      .o_off_channel    (o_off_channel),
      .o_off_delta      (o_off_delta)
  );

endmodule
