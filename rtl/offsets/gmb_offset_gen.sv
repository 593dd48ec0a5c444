// ============================================================================
// gmb_offset_gen.sv  Per-line delay offsets from knot roots
// ============================================================================

module gmb_offset_gen
  import gmb_pkg::*;
#(
    parameter  int NUM_CHANNELS      = 64,
    parameter  int SLICE_INDEX       = 0,
    localparam int RADICAND_WIDTH    = 47,
    localparam int ENGINE_ROOT_WIDTH = (RADICAND_WIDTH + 1) / 2,
    localparam int FINE_SHIFT        = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Time base, for the deadline checks
    input logic                    i_tick,
    input logic [  SLOT_WIDTH-1:0] i_slot,
    input logic [PERIOD_WIDTH-1:0] i_period,

    // Window, taken at the wake
    input logic                            i_wake,
    input sample_index_t                   i_wake_sample,
    input window_id_t                      i_window_id,
    // The record also carries fields for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input record_t                         i_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input sample_index_t                   i_length,
    input logic          [PITCH_WIDTH-1:0] i_pitch,

    // Transmit roots at the wake sample, channels 0 to 7
    output logic                                  o_start_valid,
    output logic [$clog2(CHANNELS_PER_SLICE)-1:0] o_start_channel,
    output logic [         ENGINE_ROOT_WIDTH-1:0] o_start_root,
    output logic [           ENGINE_ROOT_WIDTH:0] o_start_remainder,
    output logic [                FINE_SHIFT-1:0] o_start_fine,

    // Offsets, one channel per transfer
    output logic                                         o_off_valid,
    input  logic                                         i_off_stop,
    output tag_t                                         o_off_tag,
    output logic        [$clog2(CHANNELS_PER_SLICE)-1:0] o_off_channel,
    output logic signed [               DELAY_WIDTH-1:0] o_off_delta  [NUM_LINES]
);

  localparam int CHANNEL_WIDTH = $clog2(CHANNELS_PER_SLICE);
  localparam int NUM_DIRECTIONS = NUM_LINES + 1;
  localparam int DIRECTION_WIDTH = $clog2(NUM_DIRECTIONS);
  localparam int KNOT_SLOTS = 3;
  localparam int KNOT_SLOT_WIDTH = 2;
  localparam int FRACTION_WIDTH = MAX_SPACING_LOG2;
  localparam int ODD_WIDTH = $clog2(NUM_CHANNELS) + 1;
  localparam int ODD_SQUARE_WIDTH = 2 * $clog2(NUM_CHANNELS);
  localparam int PITCH_SQUARE_WIDTH = 2 * PITCH_WIDTH;
  localparam int DEPTH_SQUARE_WIDTH = 2 * SAMPLE_INDEX_WIDTH;
  localparam int DEPTH_X_WIDTH = SAMPLE_INDEX_WIDTH + PITCH_WIDTH + ODD_WIDTH;
  localparam int START_ROOTS = CHANNELS_PER_SLICE;

  typedef logic [CHANNEL_WIDTH-1:0] channel_t;
  typedef logic [DIRECTION_WIDTH-1:0] direction_t;
  typedef logic [KNOT_SLOT_WIDTH-1:0] knot_slot_t;
  typedef logic [SPACING_WIDTH-1:0] spacing_t;
  typedef logic signed [OFFSET_WIDTH-1:0] offset_t;

  typedef struct packed {
    logic       epoch;
    logic       start;
    knot_slot_t slot;
    channel_t   channel;
    direction_t direction;
  } root_tag_t;

  localparam channel_t LAST_CHANNEL = channel_t'(CHANNELS_PER_SLICE - 1);
  localparam direction_t LAST_DIRECTION = direction_t'(NUM_DIRECTIONS - 1);

  // ==========================================================================
  // Window
  // ==========================================================================

  // Units on the compute clock see the record only from the wake, so every
  // field is taken there. The record and bank hold from the deadline on.
  sine_t                                                        sine_r         [NUM_DIRECTIONS];
  logic          [         NUM_ZONES-2:0][ZONE_BOUND_WIDTH-1:0] zone_start_r;
  spacing_t      [         NUM_ZONES-1:0]                       spacing_r;
  sample_index_t                                                length_r;
  sample_index_t                                                wake_sample_r;
  logic          [       PITCH_WIDTH-1:0]                       pitch_r;
  logic          [PITCH_SQUARE_WIDTH-1:0]                       pitch_square_r;
  window_id_t                                                   window_r;
  logic                                                         setup_r;
  logic                                                         interp_start_r;
  logic          [                   1:0]                       interp_delay_r;
  logic                                                         epoch_r;

  always_ff @(posedge i_clk) begin
    if (i_wake) begin
      sine_r[0]     <= i_record.sine_tx;
      zone_start_r  <= i_record.zone_bound;
      spacing_r     <= i_record.spacing_log2;
      length_r      <= i_length;
      wake_sample_r <= i_wake_sample;
      pitch_r       <= i_pitch;
      window_r      <= i_window_id;
      for (int line = 0; line < NUM_LINES; line++) begin
        sine_r[line+1] <= i_record.sine[line];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup_r) begin
      pitch_square_r <= pitch_r * pitch_r;
    end
  end

  // The interpolation starts once the first knot's fraction is known, three
  // cycles after the scheduler
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r        <= 1'b0;
      interp_delay_r <= '0;
      interp_start_r <= 1'b0;
    end else begin
      setup_r        <= i_wake;
      interp_delay_r <= {interp_delay_r[0], setup_r};
      interp_start_r <= interp_delay_r[1];
    end
  end

  // A wake retires every root still in the engine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= 1'b0;
    end else if (i_wake) begin
      epoch_r <= !epoch_r;
    end
  end

  // ==========================================================================
  // Knot schedule
  // ==========================================================================

  logic                                 schedule_active;
  knot_slot_t                           allocated;
  knot_slot_t                           completed;
  logic                                 free;
  spacing_t                             knot_spacing       [KNOT_SLOTS];
  logic        [    FRACTION_WIDTH-1:0] first_fraction;
  logic                                 issue_valid;
  logic                                 issue_start;
  knot_slot_t                           issue_slot;
  channel_t                             issue_channel;
  direction_t                           issue_direction;
  logic signed [     DEPTH_X_WIDTH-1:0] issue_depth_x;
  logic        [  ODD_SQUARE_WIDTH-1:0] issue_odd_square;
  logic        [DEPTH_SQUARE_WIDTH-1:0] issue_depth_square;

  gmb_knot_schedule #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SLICE_INDEX (SLICE_INDEX),
      .KNOT_SLOTS  (KNOT_SLOTS)
  ) u_schedule (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_flush             (i_wake),
      .i_start             (setup_r),
      .i_wake_sample       (wake_sample_r),
      .i_zone_start        (zone_start_r),
      .i_spacing           (spacing_r),
      .i_length            (length_r),
      .i_pitch             (pitch_r),
      .i_free              (free),
      .o_active            (schedule_active),
      .o_allocated         (allocated),
      .o_knot_spacing      (knot_spacing),
      .o_first_fraction    (first_fraction),
      .o_issue_valid       (issue_valid),
      .o_issue_start       (issue_start),
      .o_issue_slot        (issue_slot),
      .o_issue_channel     (issue_channel),
      .o_issue_direction   (issue_direction),
      .o_issue_depth_x     (issue_depth_x),
      .o_issue_odd_square  (issue_odd_square),
      .o_issue_depth_square(issue_depth_square)
  );

  // ==========================================================================
  // Radicand and square root
  // ==========================================================================

  logic                           radicand_valid;
  root_tag_t                      radicand_tag;
  logic      [RADICAND_WIDTH-1:0] radicand;
  logic      [    FINE_SHIFT-1:0] radicand_fine;

  gmb_radicand #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .TAG_WIDTH   ($bits(root_tag_t))
  ) u_radicand (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (issue_valid && !i_wake),
      .i_tag         ({epoch_r, issue_start, issue_slot, issue_channel, issue_direction}),
      .i_direction   (issue_direction),
      .i_sine        (sine_r),
      .i_depth_x     (issue_depth_x),
      .i_odd_square  (issue_odd_square),
      .i_pitch_square(pitch_square_r),
      .i_depth_square(issue_depth_square),
      .o_valid       (radicand_valid),
      .o_tag         (radicand_tag),
      .o_radicand    (radicand),
      .o_fine        (radicand_fine)
  );

  // Y mod 8 rides with the tag, for the start roots
  logic                              root_valid;
  logic      [ENGINE_ROOT_WIDTH-1:0] root;
  logic      [  ENGINE_ROOT_WIDTH:0] root_remainder;
  root_tag_t                         root_tag;
  logic      [       FINE_SHIFT-1:0] root_fine;

  gmb_sqrt_engine #(
      .RADICAND_WIDTH(RADICAND_WIDTH),
      .TAG_WIDTH     ($bits(root_tag_t) + FINE_SHIFT)
  ) u_sqrt_engine (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (radicand_valid),
      .i_radicand (radicand),
      .i_tag      ({radicand_tag, radicand_fine}),
      .o_valid    (root_valid),
      .o_root     (root),
      .o_remainder(root_remainder),
      .o_tag      ({root_tag, root_fine})
  );

  // ==========================================================================
  // Start roots and knot offsets
  // ==========================================================================

  logic    root_accept;
  logic    knot_write;
  logic    line_write;
  offset_t root_half;
  offset_t minus_tx_r;
  offset_t line_offset;
  logic    channel_done;
  logic    knot_done;
  logic    interp_active;

  assign root_accept = root_valid && (root_tag.epoch == epoch_r) && (schedule_active || interp_active);
  assign knot_write = root_accept && !root_tag.start;
  assign line_write = knot_write && (root_tag.direction != '0);

  assign o_start_valid = root_accept && root_tag.start;
  assign o_start_channel = root_tag.channel;
  assign o_start_root = root;
  assign o_start_remainder = root_remainder;
  assign o_start_fine = root_fine;

  // r = (m + 1) >> 1 is taken as (m >> 1) plus the carry m[0]
  assign root_half = offset_t'(root >> 1);
  assign line_offset = root_half + minus_tx_r + offset_t'(root[0]);

  always_ff @(posedge i_clk) begin
    if (knot_write && (root_tag.direction == '0)) begin
      minus_tx_r <= ~root_half + offset_t'(!root[0]);
    end
  end

  assign channel_done = knot_write && (root_tag.direction == LAST_DIRECTION);
  assign knot_done    = channel_done && (root_tag.channel == LAST_CHANNEL);

  // ==========================================================================
  // Interpolation
  // ==========================================================================

  gmb_offset_interp #(
      .KNOT_SLOTS(KNOT_SLOTS)
  ) u_interp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_wake),
      .i_start         (interp_start_r),
      .i_window        (window_r),
      .i_length        (length_r),
      .i_first_sample  (wake_sample_r),
      .i_first_fraction(first_fraction),
      .i_knot_spacing  (knot_spacing),
      .i_write_valid   (line_write),
      .i_write_slot    (root_tag.slot),
      .i_write_channel (root_tag.channel),
      .i_write_line    (LINE_WIDTH'(root_tag.direction - 1'b1)),
      .i_write_offset  (line_offset),
      .i_channel_done  (channel_done),
      .i_knot_done     (knot_done),
      .o_free          (free),
      .o_completed     (completed),
      .o_active        (interp_active),
      .o_off_valid     (o_off_valid),
      .i_off_stop      (i_off_stop),
      .o_off_tag       (o_off_tag),
      .o_off_channel   (o_off_channel),
      .o_off_delta     (o_off_delta)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Checks start at the first reset. The simulator starts from a random
  // state and can show a clock edge before the testbench drives the reset.
  /* verilator lint_off PROCASSINIT */
  logic checking_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b1;
    end
  end

  logic [3:0] start_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_wake) begin
      start_count_r <= '0;
    end else if (o_start_valid) begin
      start_count_r <= start_count_r + 1'b1;
    end
  end

  logic                                                                 due_active_r;
  sample_index_t                                                        due_sample_r;
  channel_t                                                             due_channel_r;
  logic                                                                 past_due;
  logic          [                                    PERIOD_WIDTH-1:0] due_period;
  logic          [                           NUM_LINES*DELAY_WIDTH-1:0] delta_flat;
  logic          [$bits(tag_t)+CHANNEL_WIDTH+NUM_LINES*DELAY_WIDTH-1:0] output_word;
  logic          [$bits(tag_t)+CHANNEL_WIDTH+NUM_LINES*DELAY_WIDTH-1:0] held_word_r;
  logic                                                                 zones_legal;
  int                                                                   zone_unit;

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      delta_flat[line*DELAY_WIDTH+:DELAY_WIDTH] = o_off_delta[line];
    end
  end

  assign output_word = {o_off_tag, o_off_channel, delta_flat};

  always_ff @(posedge i_clk) begin
    held_word_r <= output_word;
  end

  always_comb begin
    zones_legal = 1'b1;
    for (int zone = 0; zone < NUM_ZONES; zone++) begin
      if (i_record.spacing_log2[zone] < spacing_t'(MIN_SPACING_LOG2) ||
          i_record.spacing_log2[zone] > spacing_t'(MAX_SPACING_LOG2)) begin
        zones_legal = 1'b0;
      end
    end
    for (int bound = 0; bound < NUM_ZONES - 1; bound++) begin
      zone_unit = 1 << ((i_record.spacing_log2[bound] > i_record.spacing_log2[bound+1]) ?
          i_record.spacing_log2[bound] : i_record.spacing_log2[bound+1]);
      if ((int'(i_record.zone_bound[bound]) & (zone_unit - 1)) != 0) begin
        zones_legal = 1'b0;
      end
      if (bound > 0 && i_record.zone_bound[bound] < i_record.zone_bound[bound-1]) begin
        zones_legal = 1'b0;
      end
    end
    if (i_record.zone_bound[NUM_ZONES-2] > ZONE_BOUND_WIDTH'(MAX_WINDOW)) begin
      zones_legal = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_wake) begin
      due_active_r <= 1'b0;
    end else if (setup_r) begin
      due_active_r <= 1'b1;
    end else if (o_off_valid && !i_off_stop && o_off_tag.last && (o_off_channel == LAST_CHANNEL)) begin
      due_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup_r) begin
      due_sample_r  <= wake_sample_r;
      due_channel_r <= '0;
    end else if (o_off_valid && !i_off_stop) begin
      due_channel_r <= due_channel_r + 1'b1;
      if (due_channel_r == LAST_CHANNEL) begin
        due_sample_r <= due_sample_r + 1'b1;
      end
    end
  end

  assign due_period = PERIOD_WIDTH'(due_sample_r) + PERIOD_WIDTH'(OFFSET_LAG);
  assign past_due = (i_period > due_period) ||
      ((i_period == due_period) && (i_slot >= SLOT_WIDTH'(due_channel_r)));

  // Sample n of channel c is due by slot c of period n + 268
  a_offset_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      due_active_r && past_due |-> o_off_valid);

  // The start roots come back before any knot root
  a_start_roots_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      root_accept && !root_tag.start |-> (start_count_r == 4'(START_ROOTS)));

  a_offset_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      due_active_r && o_off_valid |->
      (o_off_tag.sample == due_sample_r) && (o_off_channel == due_channel_r));

  a_stop_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      o_off_valid && i_off_stop && !i_wake |=> o_off_valid && (output_word == held_word_r));

  a_tick_in_slot_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      i_tick |-> (i_slot == '0));

  a_knot_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r) completed <= allocated);

  // Zone rules V5 to V7, which the knot schedule relies on
  a_record_zones :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r) i_wake |-> zones_legal);
`endif

endmodule
