// ============================================================================
// tb_delay_gen.sv  Harness for every delay generator of both builds
// ============================================================================

module tb_delay_gen
  import gmb_pkg::*;
#(
    localparam int SMALL_CHANNELS = 64,
    localparam int LARGE_CHANNELS = 128,
    localparam int SMALL_SLICES   = SMALL_CHANNELS / CHANNELS_PER_SLICE,
    localparam int LARGE_SLICES   = LARGE_CHANNELS / CHANNELS_PER_SLICE,
    localparam int INSTANCES      = LARGE_SLICES + SMALL_SLICES,
    localparam int RESULT_WIDTH   = 64
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Window control
    input  logic                                           open,
    input  window_id_t                                     window_id,
    input  logic                                           skip,
    input  sine_t                                          sine_tx,
    input  logic          [             FNUMBER_WIDTH-1:0] fnumber,
    input  logic          [               SHAPE_WIDTH-1:0] shape,
    input  sample_index_t                                  length,
    input  logic          [               PITCH_WIDTH-1:0] pitch,
    input  logic          [            LARGE_CHANNELS-1:0] dead_large,
    input  logic          [            SMALL_CHANNELS-1:0] dead_small,
    input  logic                                           stop,
    // Time base seen by the units, {period, slot}
    output logic          [             16+SLOT_WIDTH-1:0] time_base,
    output logic                                           window_start,
    // Outputs, large build first
    output logic          [                 INSTANCES-1:0] valid,
    // Instance results, then {mismatch, channel, tag} of instance 0
    output logic          [(INSTANCES+1)*RESULT_WIDTH-1:0] result
);

  // ==========================================================================
  // Time base and window control
  // ==========================================================================

  localparam logic [15:0] IDLE_PERIOD = 16'hffff;

  logic        tick;
  logic        open_pending_r;
  logic        record_valid;
  logic [ 3:0] slot_r;
  logic [15:0] period_r;
  logic [15:0] period_now;

  // The period index is that of the period in progress, tick cycle included
  assign tick = slot_r == 4'd0;
  assign window_start = tick && (open || open_pending_r);
  assign period_now = window_start ? 16'd0
                    : (tick && period_r != IDLE_PERIOD) ? period_r + 1'b1 : period_r;
  assign record_valid = tick && period_now == 16'(RECORD_DEADLINE);
  assign time_base = {period_now, slot_r};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_r         <= '0;
      period_r       <= IDLE_PERIOD;
      open_pending_r <= 1'b0;
    end else begin
      slot_r   <= (slot_r == 4'(CYCLES_PER_PERIOD - 1)) ? '0 : slot_r + 1'b1;
      period_r <= period_now;
      if (window_start) begin
        open_pending_r <= 1'b0;
      end else if (open) begin
        open_pending_r <= 1'b1;
      end
    end
  end

  record_t record;

  always_comb begin
    record         = '0;
    record.sine_tx = sine_tx;
    record.fnumber = fnumber;
    record.shape   = shape;
  end

  // ==========================================================================
  // Units
  // ==========================================================================

  logic [INSTANCES-1:0] unit_mismatch;
  tag_t                 unit_tag      [INSTANCES];
  logic [          2:0] unit_channel  [INSTANCES];

  for (genvar unit = 0; unit < INSTANCES; unit++) begin : g_unit
    localparam bit LARGE = unit < LARGE_SLICES;
    localparam int CHANNELS = LARGE ? LARGE_CHANNELS : SMALL_CHANNELS;
    localparam int SLICE = LARGE ? unit : unit - LARGE_SLICES;

    logic       dead       [CHANNELS_PER_SLICE];
    delay_int_t delay_int  [         NUM_LINES];
    phase_t     delay_phase[         NUM_LINES];
    weight_t    weight;

    for (genvar c = 0; c < CHANNELS_PER_SLICE; c++) begin : g_dead
      assign dead[c] = LARGE ? dead_large[CHANNELS_PER_SLICE*SLICE+c]
                             : dead_small[CHANNELS_PER_SLICE*SLICE+c];
    end

    gmb_delay_gen #(
        .NUM_CHANNELS(CHANNELS),
        .SLICE_INDEX (SLICE)
    ) u_delay_gen (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_tick        (tick),
        .i_slot        (slot_r),
        .i_window_start(window_start),
        .i_window_id   (window_id),
        .i_period      (period_now),
        .i_record      (record),
        .i_record_valid(record_valid),
        .i_skip        (skip),
        .i_length      (length),
        .i_pitch       (pitch),
        .i_dead        (dead),
        .o_dly_valid   (valid[unit]),
        .i_dly_stop    (stop),
        .o_dly_tag     (unit_tag[unit]),
        .o_dly_channel (unit_channel[unit]),
        .o_dly_int     (delay_int),
        .o_dly_phase   (delay_phase),
        .o_dly_weight  (weight)
    );

    assign result[unit*RESULT_WIDTH+:RESULT_WIDTH] = RESULT_WIDTH'({
      delay_int[0], delay_phase[0], weight
    });

    // Lines of this release carry one delay
    logic lines_differ;

    always_comb begin
      lines_differ = 1'b0;
      for (int line = 1; line < NUM_LINES; line++) begin
        lines_differ |= delay_int[line] != delay_int[0] || delay_phase[line] != delay_phase[0];
      end
    end

    assign unit_mismatch[unit] = valid[unit]
        && (lines_differ || unit_tag[unit] != unit_tag[0] || unit_channel[unit] != unit_channel[0]);
  end

  assign result[INSTANCES*RESULT_WIDTH+:RESULT_WIDTH] = RESULT_WIDTH'({
    |unit_mismatch, unit_channel[0], unit_tag[0]
  });

endmodule
