// ============================================================================
// gmb_offset_gen.sv  Per-line delay offsets from knot roots
// ============================================================================

module gmb_offset_gen
  import gmb_pkg::*;
#(
    parameter  int NUM_CHANNELS      = 64,
    parameter  int SLICE_INDEX       = 0,
    parameter  int MAX_LINES         = NUM_LINES,
    localparam int GROUPS            = MAX_LINES / LINES_PER_GROUP,
    localparam int RADICAND_WIDTH    = ENGINE_RADICAND_WIDTH,
    localparam int ENGINE_ROOT_WIDTH = (RADICAND_WIDTH + 1) / 2,
    localparam int FINE_SHIFT        = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Clocks of line groups 1 to 3, on the root of i_clk. Groups beyond
    // MAX_LINES have no logic.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MAX_GROUPS-1:1] i_group_clk,
    /* verilator lint_on UNUSEDSIGNAL */

    // Time base, for the deadline checks
    input logic                    i_tick,
    input logic [  SLOT_WIDTH-1:0] i_slot,
    input logic [PERIOD_WIDTH-1:0] i_period,

    // Window, taken at the wake
    input logic                                i_wake,
    input sample_index_t                       i_wake_sample,
    input window_id_t                          i_window_id,
    // The record also carries fields for other units. Lines beyond
    // MAX_LINES and source bits above the validated range have no logic.
    /* verilator lint_off UNUSEDSIGNAL */
    input record_t                             i_record,
    input logic          [LINE_MODE_WIDTH-1:0] i_line_mode,
    input logic                                i_diverging,
    input logic signed   [   SOURCE_WIDTH-1:0] i_source_x,
    input logic signed   [   SOURCE_WIDTH-1:0] i_source_z,
    input sine_t                               i_line_sine  [LINES_PER_GROUP*MAX_GROUPS],
    /* verilator lint_on UNUSEDSIGNAL */
    input sample_index_t                       i_length,
    input logic          [    PITCH_WIDTH-1:0] i_pitch,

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
    output logic signed [               DELAY_WIDTH-1:0] o_off_delta  [MAX_LINES]
);

  localparam int CHANNEL_WIDTH = $clog2(CHANNELS_PER_SLICE);
  localparam int NUM_DIRECTIONS = MAX_LINES + 1;
  localparam int DIRECTION_WIDTH = $clog2(NUM_DIRECTIONS);
  localparam int LINE_INDEX_WIDTH = $clog2(MAX_LINES);
  localparam int LINE_COUNT_WIDTH = LINE_INDEX_WIDTH + 1;
  localparam int ENGINES = (MAX_LINES > 2 * LINES_PER_GROUP) ? NUM_ROOT_ENGINES :
      (MAX_LINES > LINES_PER_GROUP) ? 2 : 1;
  localparam int ENGINE_COUNT_WIDTH = $clog2(ENGINES + 1);
  localparam int KNOT_SLOTS = (MAX_LINES > LINES_PER_GROUP) ? WIDE_KNOT_SLOTS : FOUR_LINE_KNOT_SLOTS;
  localparam int KNOT_SLOT_WIDTH = $clog2(KNOT_SLOTS);
  localparam int KNOT_COUNT_WIDTH = $clog2(KNOT_SLOTS + 1);
  localparam int FRACTION_WIDTH = MAX_SPACING_LOG2;
  localparam int ODD_WIDTH = $clog2(NUM_CHANNELS) + 1;
  localparam int ODD_SQUARE_WIDTH = 2 * $clog2(NUM_CHANNELS);
  localparam int PITCH_SQUARE_WIDTH = 2 * PITCH_WIDTH;
  localparam int DEPTH_SQUARE_WIDTH = 2 * SAMPLE_INDEX_WIDTH;
  localparam int DEPTH_X_WIDTH = SAMPLE_INDEX_WIDTH + PITCH_WIDTH + ODD_WIDTH;
  localparam int DEPTH_SOURCE_WIDTH = SAMPLE_INDEX_WIDTH + SOURCE_USED_WIDTH;
  localparam int START_ROOTS = CHANNELS_PER_SLICE;
  localparam int FLIGHT_WIDTH = $clog2(ROOT_LATENCY + 2);
  localparam int DEPTH_ROOT_SHIFT = 7;

  typedef logic [CHANNEL_WIDTH-1:0] channel_t;
  typedef logic [DIRECTION_WIDTH-1:0] direction_t;
  typedef logic [KNOT_SLOT_WIDTH-1:0] knot_slot_t;
  typedef logic [SPACING_WIDTH-1:0] spacing_t;
  typedef logic signed [OFFSET_WIDTH-1:0] offset_t;
  typedef logic [ENGINE_COUNT_WIDTH-1:0] engine_count_t;
  typedef logic [LINE_COUNT_WIDTH-1:0] line_count_t;

  typedef struct packed {
    logic       epoch;
    logic       start;
    logic       source;
    logic       zero;
    logic       cosine;
    knot_slot_t slot;
    channel_t   channel;
    direction_t direction;
  } root_tag_t;

  localparam channel_t LAST_CHANNEL = channel_t'(CHANNELS_PER_SLICE - 1);

  // ==========================================================================
  // Window
  // ==========================================================================

  // Units on the compute clock see the record only from the wake, so every
  // field is taken there. The record and bank hold from the deadline on. A
  // line mode that the build does not hold never wakes a slice, because its
  // records are rejected.
  sine_t                                                         sine_r            [NUM_DIRECTIONS];
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [       COSINE_WIDTH-1:0]                       cosine_r          [     MAX_LINES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [          NUM_ZONES-2:0][ZONE_BOUND_WIDTH-1:0] zone_start_r;
  spacing_t      [          NUM_ZONES-1:0]                       spacing_r;
  sample_index_t                                                 length_r;
  sample_index_t                                                 wake_sample_r;
  logic          [        PITCH_WIDTH-1:0]                       pitch_r;
  logic          [ PITCH_SQUARE_WIDTH-1:0]                       pitch_square_r;
  window_id_t                                                    window_r;
  line_count_t                                                   lines_r;
  engine_count_t                                                 engines_r;
  logic                                                          wide_r;
  logic                                                          diverging_r;
  logic signed   [  SOURCE_USED_WIDTH-1:0]                       source_x_r;
  logic signed   [  SOURCE_USED_WIDTH-1:0]                       source_z_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [SOURCE_SQUARE_WIDTH-1:0]                       source_square_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [SOURCE_SQUARE_WIDTH-1:0]                       source_x_square_r;
  logic          [SOURCE_SQUARE_WIDTH-1:0]                       source_z_square_r;
  logic                                                          setup_r;
  logic                                                          source_setup_r;
  logic                                                          interp_start_r;
  logic          [                    1:0]                       interp_delay_r;
  logic                                                          epoch_r;
  logic                                                          wide;
  logic                                                          sixteen;
  logic                                                          diverging;

  assign wide = (MAX_LINES > LINES_PER_GROUP) &&
      (i_line_mode == LINE_MODE_WIDTH'(LINE_MODE_8) ||
       (MAX_LINES > 2 * LINES_PER_GROUP && i_line_mode == LINE_MODE_WIDTH'(LINE_MODE_16)));
  assign sixteen = (MAX_LINES > 2 * LINES_PER_GROUP) &&
      (i_line_mode == LINE_MODE_WIDTH'(LINE_MODE_16));
  assign diverging = wide && i_diverging;

  always_ff @(posedge i_clk) begin
    if (i_wake) begin
      sine_r[0]     <= i_record.sine_tx;
      zone_start_r  <= i_record.zone_bound;
      spacing_r     <= i_record.spacing_log2;
      length_r      <= i_length;
      wake_sample_r <= i_wake_sample;
      pitch_r       <= i_pitch;
      window_r      <= i_window_id;
      for (int line = 0; line < MAX_LINES; line++) begin
        if (line < NUM_LINES && !wide) begin
          sine_r[line+1] <= i_record.sine[line];
        end else begin
          sine_r[line+1] <= i_line_sine[line];
        end
      end
      source_x_r <= SOURCE_USED_WIDTH'(i_source_x);
      source_z_r <= SOURCE_USED_WIDTH'(i_source_z);
    end
  end

  // Line count, engines and slots of the window, none before the first wake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_r     <= line_count_t'(NUM_LINES);
      engines_r   <= engine_count_t'(1);
      wide_r      <= 1'b0;
      diverging_r <= 1'b0;
    end else if (i_wake) begin
      lines_r     <= sixteen ? line_count_t'(4 * LINES_PER_GROUP) :
          wide ? line_count_t'(2 * LINES_PER_GROUP) : line_count_t'(NUM_LINES);
      engines_r   <= (sixteen && diverging) ? engine_count_t'(3) :
          wide ? engine_count_t'(2) : engine_count_t'(1);
      wide_r <= wide;
      diverging_r <= diverging;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup_r) begin
      pitch_square_r <= pitch_r * pitch_r;
    end
  end

  // Q = Xv^2 + Zv^2 in two cycles, long before the first transmit root
  always_ff @(posedge i_clk) begin
    if (setup_r && diverging_r) begin
      source_x_square_r <= SOURCE_SQUARE_WIDTH'(source_x_r * source_x_r);
      source_z_square_r <= SOURCE_SQUARE_WIDTH'(source_z_r * source_z_r);
    end
    if (source_setup_r) begin
      source_square_r <= source_x_square_r + source_z_square_r;
    end
  end

  // The interpolation starts once the first knot's fraction is known, three
  // cycles after the scheduler
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r        <= 1'b0;
      source_setup_r <= 1'b0;
      interp_delay_r <= '0;
      interp_start_r <= 1'b0;
    end else begin
      setup_r        <= i_wake;
      source_setup_r <= setup_r && diverging_r;
      interp_delay_r <= {interp_delay_r[0], setup_r};
      interp_start_r <= interp_delay_r[1];
    end
  end

  // A wake retires every root still in an engine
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

  logic                                   schedule_active;
  logic          [  KNOT_COUNT_WIDTH-1:0] allocated;
  logic          [  KNOT_COUNT_WIDTH-1:0] completed;
  logic                                   free;
  spacing_t                               knot_spacing        [KNOT_SLOTS];
  logic          [    FRACTION_WIDTH-1:0] first_fraction;
  logic                                   issue_valid         [   ENGINES];
  logic                                   issue_start         [   ENGINES];
  logic                                   issue_source        [   ENGINES];
  logic                                   issue_zero          [   ENGINES];
  logic                                   issue_cosine        [   ENGINES];
  knot_slot_t                             issue_slot          [   ENGINES];
  channel_t                               issue_channel       [   ENGINES];
  direction_t                             issue_direction     [   ENGINES];
  logic signed   [     DEPTH_X_WIDTH-1:0] issue_depth_x       [   ENGINES];
  logic          [  ODD_SQUARE_WIDTH-1:0] issue_odd_square    [   ENGINES];
  logic          [DEPTH_SQUARE_WIDTH-1:0] issue_depth_square  [   ENGINES];
  // The source terms serve only windows of more than four lines
  /* verilator lint_off UNUSEDSIGNAL */
  sample_index_t                          source_depth;
  logic          [DEPTH_SQUARE_WIDTH-1:0] source_depth_square;
  logic signed   [DEPTH_SOURCE_WIDTH-1:0] source_depth_x;
  logic signed   [DEPTH_SOURCE_WIDTH-1:0] source_depth_z;
  /* verilator lint_on UNUSEDSIGNAL */

  gmb_knot_schedule #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SLICE_INDEX (SLICE_INDEX),
      .KNOT_SLOTS  (KNOT_SLOTS),
      .MAX_LINES   (MAX_LINES),
      .ENGINES     (ENGINES)
  ) u_schedule (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_flush              (i_wake),
      .i_start              (setup_r),
      .i_wake_sample        (wake_sample_r),
      .i_zone_start         (zone_start_r),
      .i_spacing            (spacing_r),
      .i_length             (length_r),
      .i_pitch              (pitch_r),
      .i_lines              (lines_r),
      .i_engines            (engines_r),
      .i_wide               (wide_r),
      .i_diverging          (diverging_r),
      .i_source_x           (source_x_r),
      .i_source_z           (source_z_r),
      .i_free               (free),
      .o_active             (schedule_active),
      .o_allocated          (allocated),
      .o_knot_spacing       (knot_spacing),
      .o_first_fraction     (first_fraction),
      .o_issue_valid        (issue_valid),
      .o_issue_start        (issue_start),
      .o_issue_source       (issue_source),
      .o_issue_zero         (issue_zero),
      .o_issue_cosine       (issue_cosine),
      .o_issue_slot         (issue_slot),
      .o_issue_channel      (issue_channel),
      .o_issue_direction    (issue_direction),
      .o_issue_depth_x      (issue_depth_x),
      .o_issue_odd_square   (issue_odd_square),
      .o_issue_depth_square (issue_depth_square),
      .o_source_depth       (source_depth),
      .o_source_depth_square(source_depth_square),
      .o_source_depth_x     (source_depth_x),
      .o_source_depth_z     (source_depth_z)
  );

  // ==========================================================================
  // Transmit radicands
  // ==========================================================================

  // Only the last engine of a diverging window issues transmit roots, and
  // its radicands join that engine behind the receive radicand. The
  // pipeline has its own gate.
  localparam int SOURCE_ENGINE_LOW = (ENGINES > 1) ? 1 : 0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                            source_issue;
  logic                            source_zero;
  logic                            source_cosine;
  knot_slot_t                      source_slot;
  direction_t                      source_line;
  logic                            source_valid;
  root_tag_t                       source_tag;
  logic       [RADICAND_WIDTH-1:0] source_radicand;
  logic       [  FLIGHT_WIDTH-1:0] source_flight_r;
  logic                            source_clk;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    source_issue  = 1'b0;
    source_zero   = 1'b0;
    source_cosine = 1'b0;
    source_slot   = '0;
    source_line   = '0;
    for (int engine = SOURCE_ENGINE_LOW; engine < ENGINES; engine++) begin
      if (issue_valid[engine] && (issue_source[engine] || issue_zero[engine] || issue_cosine[engine]))
      begin
        source_issue  = 1'b1;
        source_zero   = issue_zero[engine];
        source_cosine = issue_cosine[engine];
        source_slot   = issue_slot[engine];
        source_line   = issue_direction[engine];
      end
    end
  end

  if (MAX_LINES > LINES_PER_GROUP) begin : g_source
    sine_t line_sine[MAX_LINES];

    for (genvar line = 0; line < MAX_LINES; line++) begin : g_line
      assign line_sine[line] = sine_r[line+1];
    end

    gmb_clock_gate u_source_gate (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   ((diverging_r && !i_wake) || source_flight_r != '0),
        .o_gclk (source_clk)
    );

    gmb_source_radicand #(
        .MAX_LINES(MAX_LINES),
        .TAG_WIDTH($bits(root_tag_t))
    ) u_source_radicand (
        .i_clk(source_clk),
        .i_rst_n(i_rst_n),
        .i_sine(line_sine),
        .i_cosine(cosine_r),
        .i_source_square(source_square_r),
        .i_valid(source_issue && !i_wake),
        .i_zero(source_zero),
        .i_cosine_root(source_cosine),
        .i_tag({
          epoch_r,
          1'b0,
          !source_zero && !source_cosine,
          source_zero,
          source_cosine,
          source_slot,
          channel_t'(0),
          source_line
        }),
        .i_line(LINE_INDEX_WIDTH'(source_line)),
        .i_depth_square(source_depth_square),
        .i_depth_x(source_depth_x),
        .i_depth_z(source_depth_z),
        .o_valid(source_valid),
        .o_tag(source_tag),
        .o_radicand(source_radicand)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        source_flight_r <= '0;
      end else begin
        source_flight_r <= source_flight_r + FLIGHT_WIDTH'(source_issue && !i_wake) -
            FLIGHT_WIDTH'(source_valid);
      end
    end
  end else begin : g_no_source
    assign source_clk      = 1'b0;
    assign source_valid    = 1'b0;
    assign source_tag      = '0;
    assign source_radicand = '0;
    assign source_flight_r = '0;
  end

  // ==========================================================================
  // Radicands and square roots
  // ==========================================================================

  logic                              root_valid    [ENGINES];
  logic      [ENGINE_ROOT_WIDTH-1:0] root_value    [ENGINES];
  logic      [  ENGINE_ROOT_WIDTH:0] root_remainder[ENGINES];
  root_tag_t                         engine_tag    [ENGINES];
  logic      [       FINE_SHIFT-1:0] root_fine     [ENGINES];
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              engine_used   [ENGINES];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    logic                           engine_clk;
    logic                           receive_issue;
    logic                           radicand_valid;
    root_tag_t                      radicand_tag;
    logic      [RADICAND_WIDTH-1:0] radicand;
    logic      [    FINE_SHIFT-1:0] radicand_fine;
    logic                           receive_valid;
    root_tag_t                      receive_tag;
    logic      [RADICAND_WIDTH-1:0] receive_radicand;
    logic      [    FINE_SHIFT-1:0] receive_fine;
    logic                           takes_source;
    logic      [  FLIGHT_WIDTH-1:0] flight_r;

    assign engine_used[engine] = (engine == 0) || (engine_count_t'(engine) < engines_r);
    assign takes_source = (engine >= SOURCE_ENGINE_LOW) && diverging_r &&
        (engine_count_t'(engine + 1) == engines_r);

    // Engine 1 runs on the compute clock. The others run only in the
    // windows that use them, never in the wake cycle, and until they hold
    // no root, so a root left by an abandoned window cannot come out in a
    // later window of the same epoch.
    if (engine == 0) begin : g_base_clock
      assign engine_clk = i_clk;
    end else begin : g_own_clock
      gmb_clock_gate u_engine_gate (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   ((engine_used[engine] && !i_wake) || flight_r != '0),
          .o_gclk (engine_clk)
      );
    end

    assign receive_issue = issue_valid[engine] && !issue_source[engine] && !issue_zero[engine] &&
        !issue_cosine[engine] && !i_wake;

    gmb_radicand #(
        .NUM_CHANNELS  (NUM_CHANNELS),
        .TAG_WIDTH     ($bits(root_tag_t)),
        .NUM_DIRECTIONS(NUM_DIRECTIONS)
    ) u_radicand (
        .i_clk(engine_clk),
        .i_rst_n(i_rst_n),
        .i_valid(receive_issue),
        .i_tag({
          epoch_r,
          issue_start[engine],
          1'b0,
          1'b0,
          1'b0,
          issue_slot[engine],
          issue_channel[engine],
          issue_direction[engine]
        }),
        .i_direction(issue_direction[engine]),
        .i_sine(sine_r),
        .i_depth_x(issue_depth_x[engine]),
        .i_odd_square(issue_odd_square[engine]),
        .i_pitch_square(pitch_square_r),
        .i_depth_square(issue_depth_square[engine]),
        .o_valid(receive_valid),
        .o_tag(receive_tag),
        .o_radicand(receive_radicand),
        .o_fine(receive_fine)
    );

    // A transmit radicand never meets a receive radicand of its engine,
    // because the engine issues one root per cycle
    always_comb begin
      if (takes_source && source_valid) begin
        radicand_valid = 1'b1;
        radicand_tag   = source_tag;
        radicand       = source_radicand;
        radicand_fine  = '0;
      end else begin
        radicand_valid = receive_valid;
        radicand_tag   = receive_tag;
        radicand       = receive_radicand;
        radicand_fine  = receive_fine;
      end
    end

    // Y mod 8 rides with the tag, for the start roots
    gmb_sqrt_engine #(
        .RADICAND_WIDTH(RADICAND_WIDTH),
        .TAG_WIDTH     ($bits(root_tag_t) + FINE_SHIFT)
    ) u_sqrt_engine (
        .i_clk      (engine_clk),
        .i_rst_n    (i_rst_n),
        .i_valid    (radicand_valid),
        .i_radicand (radicand),
        .i_tag      ({radicand_tag, radicand_fine}),
        .o_valid    (root_valid[engine]),
        .o_root     (root_value[engine]),
        .o_remainder(root_remainder[engine]),
        .o_tag      ({engine_tag[engine], root_fine[engine]})
    );

    // Roots issued and not yet out of the engine
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flight_r <= '0;
      end else begin
        flight_r <= flight_r + FLIGHT_WIDTH'(receive_issue || (takes_source && source_issue && !i_wake)) -
            FLIGHT_WIDTH'(root_valid[engine]);
      end
    end
  end

  // ==========================================================================
  // Start roots and knot offsets
  // ==========================================================================

  // Engine 1 keeps its names, which the bench's write probes read
  /* verilator lint_off UNUSEDSIGNAL */
  root_tag_t root_tag;
  logic      channel_done;
  logic      knot_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      interp_active;

  assign root_tag = engine_tag[0];

  logic                              root_accept  [ENGINES];
  logic                              knot_write   [ENGINES];
  logic                              line_write   [ENGINES];
  logic                              line_done    [ENGINES];
  offset_t                           root_half    [ENGINES];
  offset_t                           line_offset  [ENGINES];
  offset_t                           minus_tx_r   [ENGINES];
  offset_t                           transmit_term[ENGINES];
  knot_slot_t                        write_slot   [ENGINES];
  channel_t                          write_channel[ENGINES];
  logic       [LINE_INDEX_WIDTH-1:0] write_line   [ENGINES];

  // r = (m + 1) >> 1 is taken as (m >> 1) plus the carry m[0]
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_knot
    assign root_accept[engine] = root_valid[engine] && (engine_tag[engine].epoch == epoch_r) &&
        (schedule_active || interp_active);
    assign knot_write[engine] = root_accept[engine] && !engine_tag[engine].start &&
        !engine_tag[engine].source && !engine_tag[engine].zero && !engine_tag[engine].cosine;
    assign line_write[engine] = knot_write[engine] && (engine_tag[engine].direction != '0);
    assign line_done[engine] = line_write[engine] &&
        (line_count_t'(engine_tag[engine].direction) == lines_r);
    assign root_half[engine] = offset_t'(root_value[engine] >> 1);
    assign line_offset[engine] = root_half[engine] + minus_tx_r[engine] +
        offset_t'(root_value[engine][0]) + transmit_term[engine];
    assign write_slot[engine] = engine_tag[engine].slot;
    assign write_channel[engine] = engine_tag[engine].channel;
    assign write_line[engine] = LINE_INDEX_WIDTH'(engine_tag[engine].direction - 1'b1);

    always_ff @(posedge i_clk) begin
      if (knot_write[engine] && (engine_tag[engine].direction == '0)) begin
        minus_tx_r[engine] <= ~root_half[engine] + offset_t'(!root_value[engine][0]);
      end
    end
  end

  assign o_start_valid     = root_accept[0] && root_tag.start;
  assign o_start_channel   = root_tag.channel;
  assign o_start_root      = root_value[0];
  assign o_start_remainder = root_remainder[0];
  assign o_start_fine      = root_fine[0];

  // Transmit terms T_l = rv_l - rv_0 - 128 n per knot slot and line, added
  // to every line root of the knot. They return during the job before the
  // knot's own, so a line root never waits for one.
  if (MAX_LINES > LINES_PER_GROUP) begin : g_transmit
    sample_index_t                        knot_depth_r [KNOT_SLOTS];
    offset_t                              rv_zero_r;
    offset_t                              term_r       [KNOT_SLOTS] [MAX_LINES];
    logic                                 term_write;
    logic                                 zero_write;
    logic                                 cosine_write;
    knot_slot_t                           term_slot;
    logic          [LINE_INDEX_WIDTH-1:0] term_line;
    offset_t                              term_root;

    always_comb begin
      term_write = 1'b0;
      zero_write = 1'b0;
      cosine_write = 1'b0;
      term_slot = '0;
      term_line = '0;
      term_root = '0;
      for (int engine = SOURCE_ENGINE_LOW; engine < ENGINES; engine++) begin
        if (root_accept[engine] && engine_tag[engine].source) begin
          term_write = 1'b1;
          term_slot  = engine_tag[engine].slot;
          term_line  = LINE_INDEX_WIDTH'(engine_tag[engine].direction);
          term_root  = root_half[engine] + offset_t'(root_value[engine][0]);
        end
        if (root_accept[engine] && engine_tag[engine].zero) begin
          zero_write = 1'b1;
          term_root  = root_half[engine] + offset_t'(root_value[engine][0]);
        end
        if (root_accept[engine] && engine_tag[engine].cosine) begin
          cosine_write = 1'b1;
          term_line    = LINE_INDEX_WIDTH'(engine_tag[engine].direction);
          term_root    = root_half[engine] + offset_t'(root_value[engine][0]);
        end
      end
    end

    // The transmit term subtracts 128 n of its knot, kept per slot
    always_ff @(posedge i_clk) begin
      if (source_issue && !source_zero && !source_cosine) begin
        knot_depth_r[source_slot] <= source_depth;
      end
    end

    // Cosines of the lines, c = round(2^22 sqrt(1 - s^2)) from the root of
    // (2^30 - sigma^2) 2^16
    always_ff @(posedge i_clk) begin
      if (cosine_write) begin
        cosine_r[term_line] <= COSINE_WIDTH'(term_root);
      end
    end

    always_ff @(posedge i_clk) begin
      if (zero_write) begin
        rv_zero_r <= term_root;
      end
      if (term_write) begin
        term_r[term_slot][term_line] <= term_root - rv_zero_r -
            (offset_t'(knot_depth_r[term_slot]) <<< DEPTH_ROOT_SHIFT);
      end
    end

    for (genvar engine = 0; engine < ENGINES; engine++) begin : g_term
      assign transmit_term[engine] = diverging_r ?
          term_r[write_slot[engine]][write_line[engine]] : '0;
    end
  end else begin : g_no_transmit
    for (genvar engine = 0; engine < ENGINES; engine++) begin : g_term
      assign transmit_term[engine] = '0;
    end
  end

  assign channel_done = line_done[0];

  // ==========================================================================
  // Interpolation
  // ==========================================================================

  logic group_clk[GROUPS];

  for (genvar group = 0; group < GROUPS; group++) begin : g_group_clock
    if (group == 0) begin : g_compute
      assign group_clk[group] = i_clk;
    end else begin : g_gated
      assign group_clk[group] = i_group_clk[group];
    end
  end

  gmb_offset_interp #(
      .MAX_LINES  (MAX_LINES),
      .KNOT_SLOTS (KNOT_SLOTS),
      .WRITE_PORTS(ENGINES)
  ) u_interp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_group_clk     (group_clk),
      .i_flush         (i_wake),
      .i_start         (interp_start_r),
      .i_wide          (wide_r),
      .i_lines         (lines_r),
      .i_window        (window_r),
      .i_length        (length_r),
      .i_first_sample  (wake_sample_r),
      .i_first_fraction(first_fraction),
      .i_knot_spacing  (knot_spacing),
      .i_write_valid   (line_write),
      .i_write_slot    (write_slot),
      .i_write_channel (write_channel),
      .i_write_line    (write_line),
      .i_write_offset  (line_offset),
      .i_channel_done  (line_done),
      .o_free          (free),
      .o_completed     (completed),
      .o_active        (interp_active),
      .o_knot_done     (knot_done),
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
  logic          [                           MAX_LINES*DELAY_WIDTH-1:0] delta_flat;
  logic          [$bits(tag_t)+CHANNEL_WIDTH+MAX_LINES*DELAY_WIDTH-1:0] output_word;
  logic          [$bits(tag_t)+CHANNEL_WIDTH+MAX_LINES*DELAY_WIDTH-1:0] held_word_r;
  logic                                                                 zones_legal;
  int                                                                   zone_unit;

  always_comb begin
    for (int line = 0; line < MAX_LINES; line++) begin
      delta_flat[line*DELAY_WIDTH+:DELAY_WIDTH] = o_off_delta[line];
    end
  end

  // Lines beyond the window's hold, so only its own lines are compared
  always_comb begin
    output_word = {o_off_tag, o_off_channel, delta_flat};
    for (int line = 0; line < MAX_LINES; line++) begin
      if (line_count_t'(line) >= lines_r) begin
        output_word[line*DELAY_WIDTH+:DELAY_WIDTH] = '0;
      end
    end
  end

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
      root_accept[0] && !root_tag.start |-> (start_count_r == 4'(START_ROOTS)));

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

  // Every engine the window does not use is empty, and a transmit root
  // comes only from the last engine of a diverging window
  for (genvar engine = 1; engine < ENGINES; engine++) begin : g_engine_checks
    a_unused_engine_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
        !engine_used[engine] |-> !issue_valid[engine] && !root_accept[engine]);
  end

  // A knot completes with the last channel that an engine finishes
  logic any_line_done;

  always_comb begin
    any_line_done = 1'b0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      any_line_done |= line_done[engine];
    end
  end

  a_knot_done_with_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r) knot_done |-> any_line_done);

  a_source_root_from_last_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      root_accept[0] |-> !root_tag.source && !root_tag.zero);
`endif

endmodule
