// ============================================================================
// tb_delay_gen.sv  Harness for every delay generator of both builds
// ============================================================================

module tb_delay_gen
  import gmb_pkg::*;
#(
    // Every slice of both builds, or the two outer slices of the large one
    parameter  bit ALL_SLICES     = 1'b1,
    localparam int SMALL_CHANNELS = 64,
    localparam int LARGE_CHANNELS = 128,
    localparam int SMALL_SLICES   = SMALL_CHANNELS / CHANNELS_PER_SLICE,
    localparam int LARGE_SLICES   = LARGE_CHANNELS / CHANNELS_PER_SLICE,
    localparam int INSTANCES      = ALL_SLICES ? LARGE_SLICES + SMALL_SLICES : 2,
    localparam int RESULT_WIDTH   = 128,
    localparam int PROBE_WIDTH    = 96
) (
    input logic clk,
    input logic rst_n,
    // Window control
    input logic open,
    // Period index at the window start, above 0 to skip idle periods
    input logic [15:0] first_period,
    input sample_index_t wake_sample,
    input window_id_t window_id,
    input logic skip,
    input sine_t sine_tx,
    input sine_t [NUM_LINES-1:0] sine_line,
    input logic [NUM_ZONES-2:0][ZONE_BOUND_WIDTH-1:0] zone_bound,
    input logic [NUM_ZONES-1:0][SPACING_WIDTH-1:0] spacing_log2,
    input logic [FNUMBER_WIDTH-1:0] fnumber,
    input logic [SHAPE_WIDTH-1:0] shape,
    input sample_index_t length,
    input logic [PITCH_WIDTH-1:0] pitch,
    input logic [LARGE_CHANNELS-1:0] dead_large,
    input logic [SMALL_CHANNELS-1:0] dead_small,
    input logic stop,
    // Time base seen by the units, {period, slot}
    output logic [16+SLOT_WIDTH-1:0] time_base,
    output logic window_start,
    // Outputs, large build first
    output logic [INSTANCES-1:0] valid,
    // Instance results and the status of instance 0
    output logic [INSTANCES*RESULT_WIDTH-1:0] result,
    output logic [PROBE_WIDTH-1:0] status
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
  // Time base and window control
  // ==========================================================================

  localparam logic [15:0] IDLE_PERIOD = 16'hffff;

  logic        tick;
  logic        open_pending_r;
  logic        wake;
  logic        wake_due_r;
  logic [15:0] wake_period;
  logic [ 3:0] slot_r;
  logic [15:0] period_r;
  logic [15:0] period_now;

  // The period index is that of the period in progress, tick cycle included
  assign tick = slot_r == 4'd0;
  assign window_start = tick && (open || open_pending_r);
  assign period_now = window_start ? first_period
                    : (tick && period_r != IDLE_PERIOD) ? period_r + 1'b1 : period_r;

  // One wake per window that is not skipped, at the tick of period w + 242.
  // The skip input is read directly, because a window can open in the cycle
  // in which the testbench sets it.
  assign wake_period = 16'(wake_sample) + 16'(WAKE_PERIOD);
  assign wake = tick && wake_due_r && !window_start && period_now == wake_period;
  assign time_base = {period_now, slot_r};

  always_ff @(posedge clk) begin
    if (!rst_held_n) begin
      slot_r         <= '0;
      period_r       <= IDLE_PERIOD;
      open_pending_r <= 1'b0;
      wake_due_r     <= 1'b0;
    end else begin
      if (window_start) begin
        wake_due_r <= !skip;
      end else if (wake) begin
        wake_due_r <= 1'b0;
      end
      slot_r   <= (slot_r == 4'(CYCLES_PER_PERIOD - 1)) ? '0 : slot_r + 1'b1;
      period_r <= period_now;
      if (window_start) begin
        open_pending_r <= 1'b0;
      end else if (open) begin
        open_pending_r <= 1'b1;
      end
    end
  end

  // The window's parameters are registered, because the simulator evaluates
  // all logic that hangs on a top-level input whenever any input changes.
  record_t                            record_r;
  sample_index_t                      length_r;
  logic          [   PITCH_WIDTH-1:0] pitch_r;
  logic          [LARGE_CHANNELS-1:0] dead_large_r;
  logic          [SMALL_CHANNELS-1:0] dead_small_r;

  always_ff @(posedge clk) begin
    record_r              <= '0;
    record_r.sine_tx      <= sine_tx;
    record_r.sine         <= sine_line;
    record_r.fnumber      <= fnumber;
    record_r.shape        <= shape;
    record_r.zone_bound   <= zone_bound;
    record_r.spacing_log2 <= spacing_log2;
    length_r              <= length;
    pitch_r               <= pitch;
    dead_large_r          <= dead_large;
    dead_small_r          <= dead_small;
  end

  // ==========================================================================
  // Compute clock
  // ==========================================================================

  // As in the slice, the generators run on a gated clock that starts with
  // the wake pulse. It stops at the next window start, after the last
  // transfer of the window.
  logic compute_en_r;
  logic compute_clk;

  always_ff @(posedge clk) begin
    if (!rst_held_n) begin
      compute_en_r <= 1'b0;
    end else if (window_start) begin
      compute_en_r <= 1'b0;
    end else if (wake) begin
      compute_en_r <= 1'b1;
    end
  end

  gmb_clock_gate u_compute_gate (
      .i_clk  (clk),
      .i_rst_n(rst_held_n),
      .i_en   (wake || compute_en_r),
      .o_gclk (compute_clk)
  );

  // ==========================================================================
  // Units
  // ==========================================================================

  logic          [INSTANCES-1:0] unit_mismatch;
  tag_t                          unit_tag      [INSTANCES];
  logic          [          2:0] unit_channel  [INSTANCES];
  logic                          offset_valid  [INSTANCES];
  sample_index_t                 offset_sample [INSTANCES];
  logic          [          2:0] offset_channel[INSTANCES];

  for (genvar unit = 0; unit < INSTANCES; unit++) begin : g_unit
    localparam bit LARGE = !ALL_SLICES || unit < LARGE_SLICES;
    localparam int CHANNELS = LARGE ? LARGE_CHANNELS : SMALL_CHANNELS;
    localparam int SLICE = !ALL_SLICES ? unit * (LARGE_SLICES - 1) : LARGE ? unit : unit - LARGE_SLICES;

    logic       dead       [CHANNELS_PER_SLICE];
    delay_int_t delay_int  [         NUM_LINES];
    phase_t     delay_phase[         NUM_LINES];
    weight_t    weight;

    for (genvar c = 0; c < CHANNELS_PER_SLICE; c++) begin : g_dead
      assign dead[c] = LARGE ? dead_large_r[CHANNELS_PER_SLICE*SLICE+c]
                             : dead_small_r[CHANNELS_PER_SLICE*SLICE+c];
    end

    gmb_delay_gen #(
        .NUM_CHANNELS(CHANNELS),
        .SLICE_INDEX (SLICE)
    ) u_delay_gen (
        .i_clk        (compute_clk),
        .i_rst_n      (rst_held_n),
        .i_tick       (tick),
        .i_slot       (slot_r),
        .i_wake       (wake),
        .i_wake_sample(wake_sample),
        .i_window_id  (window_id),
        .i_period     (period_now),
        .i_record     (record_r),
        .i_length     (length_r),
        .i_pitch      (pitch_r),
        .i_dead       (dead),
        .o_dly_valid  (valid[unit]),
        .i_dly_stop   (stop),
        .o_dly_tag    (unit_tag[unit]),
        .o_dly_channel(unit_channel[unit]),
        .o_dly_int    (delay_int),
        .o_dly_phase  (delay_phase),
        .o_dly_weight (weight)
    );

    // Line delays as {weight, D3, D2, D1, D0}
    logic [NUM_LINES*DELAY_WIDTH-1:0] delays;

    always_comb begin
      for (int line = 0; line < NUM_LINES; line++) begin
        delays[line*DELAY_WIDTH+:DELAY_WIDTH] = {delay_int[line], delay_phase[line]};
      end
    end

    assign result[unit*RESULT_WIDTH+:RESULT_WIDTH] = RESULT_WIDTH'({weight, delays});

    // Offset head, for the deadline margin and the lockstep check
    assign offset_valid[unit] = u_delay_gen.offset_valid;
    assign offset_sample[unit] = u_delay_gen.offset_tag.sample;
    assign offset_channel[unit] = u_delay_gen.offset_channel;

    assign unit_mismatch[unit] = valid[unit] != valid[0] || offset_valid[unit] != offset_valid[0]
        || (valid[unit] && (unit_tag[unit] != unit_tag[0] || unit_channel[unit] != unit_channel[0]))
        || (offset_valid[unit] && (offset_sample[unit] != offset_sample[0]
                                || offset_channel[unit] != offset_channel[0]));
  end

  // Probes of instance 0 for the deadline margins
  logic       knot_channel_written;
  logic       knot_written;
  logic [2:0] knot_channel;
  logic       result_pushed;

  assign knot_channel_written = g_unit[0].u_delay_gen.u_offset_gen.channel_done;
  assign knot_written = g_unit[0].u_delay_gen.u_offset_gen.knot_done;
  assign knot_channel = g_unit[0].u_delay_gen.u_offset_gen.root_tag.channel;
  assign result_pushed = g_unit[0].u_delay_gen.delay_valid;

  // Sticky flags of the window, so that the testbench can skip idle periods
  logic output_seen_r;
  logic offset_seen_r;
  logic early_output_r;
  logic mismatch_seen_r;
  logic woken_r;

  always_ff @(posedge clk) begin
    if (!rst_held_n || window_start) begin
      output_seen_r   <= 1'b0;
      offset_seen_r   <= 1'b0;
      early_output_r  <= 1'b0;
      mismatch_seen_r <= 1'b0;
      woken_r         <= 1'b0;
    end else begin
      output_seen_r   <= output_seen_r || (|valid);
      offset_seen_r   <= offset_seen_r || offset_valid[0];
      early_output_r  <= early_output_r || ((|valid) && !woken_r);
      mismatch_seen_r <= mismatch_seen_r || (|unit_mismatch);
      woken_r         <= woken_r || wake;
    end
  end

  // {period, slot, sticky flags, valid, pushed, knot channel, knot written,
  //  channel written, offset channel, offset sample, offset valid, mismatch,
  //  channel, tag}
  assign status = PROBE_WIDTH'({
    time_base,
    mismatch_seen_r,
    early_output_r,
    offset_seen_r,
    output_seen_r,
    valid[0],
    result_pushed,
    knot_channel,
    knot_written,
    knot_channel_written,
    offset_channel[0],
    offset_sample[0],
    offset_valid[0],
    |unit_mismatch,
    unit_channel[0],
    unit_tag[0]
  });

endmodule
