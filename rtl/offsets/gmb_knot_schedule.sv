// ============================================================================
// gmb_knot_schedule.sv  Root jobs, knot depths and issue order
// ============================================================================

module gmb_knot_schedule
  import gmb_pkg::*;
#(
    parameter  int NUM_CHANNELS       = 64,
    parameter  int SLICE_INDEX        = 0,
    parameter  int KNOT_SLOTS         = 3,
    parameter  int MAX_LINES          = NUM_LINES,
    parameter  int ENGINES            = 1,
    localparam int CHANNEL_WIDTH      = $clog2(CHANNELS_PER_SLICE),
    localparam int NUM_DIRECTIONS     = MAX_LINES + 1,
    localparam int DIRECTION_WIDTH    = $clog2(NUM_DIRECTIONS),
    localparam int LINE_COUNT_WIDTH   = $clog2(MAX_LINES) + 1,
    localparam int ENGINE_COUNT_WIDTH = $clog2(ENGINES + 1),
    localparam int KNOT_SLOT_WIDTH    = $clog2(KNOT_SLOTS),
    localparam int KNOT_COUNT_WIDTH   = $clog2(KNOT_SLOTS + 1),
    localparam int ODD_WIDTH          = $clog2(NUM_CHANNELS) + 1,
    localparam int ODD_SQUARE_WIDTH   = 2 * $clog2(NUM_CHANNELS),
    localparam int DEPTH_SQUARE_WIDTH = 2 * SAMPLE_INDEX_WIDTH,
    localparam int DEPTH_PITCH_WIDTH  = SAMPLE_INDEX_WIDTH + PITCH_WIDTH,
    localparam int DEPTH_X_WIDTH      = DEPTH_PITCH_WIDTH + ODD_WIDTH,
    localparam int DEPTH_SOURCE_WIDTH = SAMPLE_INDEX_WIDTH + SOURCE_USED_WIDTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Window, stable from i_start on
    input logic                                                         i_flush,
    input logic                                                         i_start,
    input sample_index_t                                                i_wake_sample,
    input logic          [         NUM_ZONES-2:0][ZONE_BOUND_WIDTH-1:0] i_zone_start,
    input logic          [         NUM_ZONES-1:0][   SPACING_WIDTH-1:0] i_spacing,
    input sample_index_t                                                i_length,
    input logic          [       PITCH_WIDTH-1:0]                       i_pitch,
    input logic          [  LINE_COUNT_WIDTH-1:0]                       i_lines,
    input logic          [ENGINE_COUNT_WIDTH-1:0]                       i_engines,
    input logic                                                         i_wide,
    input logic                                                         i_diverging,
    input logic signed   [ SOURCE_USED_WIDTH-1:0]                       i_source_x,
    input logic signed   [ SOURCE_USED_WIDTH-1:0]                       i_source_z,

    // Knot slots
    input  logic                        i_free,
    output logic                        o_active,
    output logic [KNOT_COUNT_WIDTH-1:0] o_allocated,
    output logic [   SPACING_WIDTH-1:0] o_knot_spacing  [KNOT_SLOTS],
    output logic [MAX_SPACING_LOG2-1:0] o_first_fraction,

    // Root issue, one radicand per engine and cycle
    output logic                                 o_issue_valid       [ENGINES],
    output logic                                 o_issue_start       [ENGINES],
    output logic                                 o_issue_source      [ENGINES],
    output logic                                 o_issue_zero        [ENGINES],
    output logic                                 o_issue_cosine      [ENGINES],
    output logic        [   KNOT_SLOT_WIDTH-1:0] o_issue_slot        [ENGINES],
    output logic        [     CHANNEL_WIDTH-1:0] o_issue_channel     [ENGINES],
    output logic        [   DIRECTION_WIDTH-1:0] o_issue_direction   [ENGINES],
    output logic signed [     DEPTH_X_WIDTH-1:0] o_issue_depth_x     [ENGINES],
    output logic        [  ODD_SQUARE_WIDTH-1:0] o_issue_odd_square  [ENGINES],
    output logic        [DEPTH_SQUARE_WIDTH-1:0] o_issue_depth_square[ENGINES],

    // Depth terms of the knot after the current job, for the transmit roots
    output sample_index_t                          o_source_depth,
    output logic          [DEPTH_SQUARE_WIDTH-1:0] o_source_depth_square,
    output logic signed   [DEPTH_SOURCE_WIDTH-1:0] o_source_depth_x,
    output logic signed   [DEPTH_SOURCE_WIDTH-1:0] o_source_depth_z
);

  localparam int PREPARE_CYCLES = 2;
  localparam int WAIT_WIDTH = $clog2(ROOT_LATENCY + 2);
  localparam int PREPARE_WIDTH = $clog2(PREPARE_CYCLES + 1);
  localparam int FRACTION_WIDTH = MAX_SPACING_LOG2;
  localparam int FIRST_ODD = 2 * SLICE_INDEX * CHANNELS_PER_SLICE - NUM_CHANNELS + 1;

  typedef logic [CHANNEL_WIDTH-1:0] channel_t;
  typedef logic [DIRECTION_WIDTH-1:0] direction_t;
  typedef logic [KNOT_SLOT_WIDTH-1:0] knot_slot_t;
  typedef logic [KNOT_COUNT_WIDTH-1:0] knot_count_t;
  typedef logic [SPACING_WIDTH-1:0] spacing_t;
  typedef logic signed [ODD_WIDTH-1:0] odd_t;
  typedef logic [ODD_SQUARE_WIDTH-1:0] odd_square_t;
  typedef logic [DEPTH_PITCH_WIDTH-1:0] depth_pitch_t;
  typedef logic signed [DEPTH_X_WIDTH-1:0] depth_x_t;

  localparam channel_t LAST_CHANNEL = channel_t'(CHANNELS_PER_SLICE - 1);

  if (ENGINES < 1 || ENGINES > NUM_ROOT_ENGINES) begin : g_bad_engines
    $error("gmb_knot_schedule: ENGINES must be 1 to NUM_ROOT_ENGINES");
  end

  // A four-line window keeps the three slots of its ring
  knot_slot_t  last_slot;
  knot_count_t slot_count;

  assign last_slot = (i_wide && KNOT_SLOTS > FOUR_LINE_KNOT_SLOTS) ?
      knot_slot_t'(KNOT_SLOTS - 1) : knot_slot_t'(FOUR_LINE_KNOT_SLOTS - 1);
  assign slot_count = knot_count_t'(last_slot) + 1'b1;

  function automatic knot_slot_t next_slot(knot_slot_t slot);
    return (slot == last_slot) ? '0 : slot + 1'b1;
  endfunction

  // Spacing of the zone that holds a depth
  function automatic spacing_t zone_spacing(sample_index_t depth);
    spacing_t spacing;
    spacing = i_spacing[0];
    for (int zone = 1; zone < NUM_ZONES; zone++) begin
      if (depth >= sample_index_t'(i_zone_start[zone-1])) begin
        spacing = i_spacing[zone];
      end
    end
    return spacing;
  endfunction

  // Channel range of each engine in a knot job: all eight on one engine,
  // halves on two, and 3, 3 and 2 channels on three
  function automatic channel_t first_channel(int engine, logic [ENGINE_COUNT_WIDTH-1:0] engines);
    if (engine == 0) begin
      return '0;
    end else if (engines == ENGINE_COUNT_WIDTH'(2)) begin
      return channel_t'(4);
    end else begin
      return channel_t'(3 * engine);
    end
  endfunction

  function automatic channel_t last_channel(int engine, logic [ENGINE_COUNT_WIDTH-1:0] engines);
    if (engines == ENGINE_COUNT_WIDTH'(1)) begin
      return LAST_CHANNEL;
    end else if (engines == ENGINE_COUNT_WIDTH'(2)) begin
      return (engine == 0) ? channel_t'(3) : LAST_CHANNEL;
    end else begin
      return (engine == 2) ? LAST_CHANNEL : channel_t'(3 * engine + 2);
    end
  endfunction

  // ==========================================================================
  // Element positions
  // ==========================================================================

  // X = (2 g - N + 1) PITCH, as a per-channel constant times the pitch
  odd_square_t odd_square_table[CHANNELS_PER_SLICE];

  for (genvar channel = 0; channel < CHANNELS_PER_SLICE; channel++) begin : g_position
    localparam int ODD = FIRST_ODD + 2 * channel;
    assign odd_square_table[channel] = odd_square_t'(ODD * ODD);
  end

  // ==========================================================================
  // Jobs
  // ==========================================================================

  // The first job is the transmit root of every channel at the wake sample,
  // which seeds the delay recursion. The knots follow from the last knot at
  // or below the wake sample. Zone starts are multiples of their spacing,
  // so that knot is the wake sample with its low bits cleared.
  logic                               active_r;
  logic                               job_start_r;
  sample_index_t                      job_depth_r;
  spacing_t                           first_spacing_r;
  sample_index_t                      first_knot_r;
  logic          [FRACTION_WIDTH-1:0] first_fraction_r;
  logic          [ PREPARE_WIDTH-1:0] prepare_r;
  logic                               first_pending_r;
  logic                               prepared;
  logic                               slot_free;
  logic                               allocate;
  logic                               allocate_knot;
  logic                               last_job;
  logic                               next_job;
  logic                               engines_done;
  knot_slot_t                         tail_slot_r;
  knot_count_t                        allocated_r;
  spacing_t                           knot_spacing_r   [KNOT_SLOTS];
  sample_index_t                      spacing_mask;
  logic                               issue_last       [   ENGINES];
  logic                               busy_r           [   ENGINES];

  assign spacing_mask = sample_index_t'((1 << first_spacing_r) - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      first_pending_r <= 1'b0;
    end else begin
      first_pending_r <= i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      first_spacing_r <= zone_spacing(i_wake_sample);
    end
    if (first_pending_r) begin
      first_knot_r     <= i_wake_sample & ~spacing_mask;
      first_fraction_r <= FRACTION_WIDTH'(i_wake_sample & spacing_mask);
    end
  end

  always_comb begin
    engines_done = 1'b1;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (busy_r[engine] && !issue_last[engine]) begin
        engines_done = 1'b0;
      end
    end
  end

  assign prepared = prepare_r == '0;
  assign slot_free = job_start_r || (allocated_r != slot_count);
  assign allocate = active_r && prepared && slot_free && engines_done;
  assign allocate_knot = allocate && !job_start_r;
  assign last_job = allocate_knot && (job_depth_r >= i_length);
  assign next_job = allocate && !last_job;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r    <= 1'b0;
      job_start_r <= 1'b0;
      prepare_r   <= '0;
      tail_slot_r <= '0;
      allocated_r <= '0;
    end else begin
      if (i_start) begin
        active_r <= 1'b1;
      end else if (last_job) begin
        active_r <= 1'b0;
      end

      if (i_start) begin
        job_start_r <= 1'b1;
      end else if (allocate) begin
        job_start_r <= 1'b0;
      end

      if (i_start || next_job) begin
        prepare_r <= PREPARE_WIDTH'(PREPARE_CYCLES);
      end else if (!prepared) begin
        prepare_r <= prepare_r - 1'b1;
      end

      if (allocate_knot) begin
        tail_slot_r <= next_slot(tail_slot_r);
      end
      if (allocate_knot || i_free) begin
        allocated_r <= allocated_r + knot_count_t'(allocate_knot) - knot_count_t'(i_free);
      end
    end
  end

  // ==========================================================================
  // Depth products
  // ==========================================================================

  // n^2, n PITCH and n X of each engine's first channel for the next job,
  // two cycles after its depth is set. A job issues for at least eight
  // cycles, so they are ready by the next allocation. X_0 is a constant
  // multiple of the pitch, so n X is a constant multiply of n PITCH. The
  // source products serve the transmit roots, which are taken one knot
  // ahead.
  logic         [DEPTH_SQUARE_WIDTH-1:0] depth_square_r;
  depth_pitch_t                          depth_pitch_r;
  depth_x_t                              start_x_r        [ENGINES];
  spacing_t                              job_spacing_r;
  logic signed  [DEPTH_SOURCE_WIDTH-1:0] source_depth_x_r;
  logic signed  [DEPTH_SOURCE_WIDTH-1:0] source_depth_z_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      job_depth_r <= i_wake_sample;
    end else if (next_job) begin
      job_depth_r <= job_start_r ? first_knot_r :
          job_depth_r + (sample_index_t'(1) << job_spacing_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (prepare_r == PREPARE_WIDTH'(PREPARE_CYCLES)) begin
      depth_square_r <= job_depth_r * job_depth_r;
      depth_pitch_r  <= job_depth_r * i_pitch;
      job_spacing_r  <= zone_spacing(job_depth_r);
    end
  end

  // The second and third engines start at channel 3, 4 or 6, so their
  // positions are constant multiples of n PITCH, the second chosen by the
  // engine count
  always_ff @(posedge i_clk) begin
    if (prepare_r == PREPARE_WIDTH'(1)) begin
      start_x_r[0] <= $signed({1'b0, depth_pitch_r}) * odd_t'(FIRST_ODD);
    end
  end

  if (ENGINES > 1) begin : g_second_start
    always_ff @(posedge i_clk) begin
      if (prepare_r == PREPARE_WIDTH'(1)) begin
        start_x_r[1] <= (i_engines == ENGINE_COUNT_WIDTH'(2)) ? $signed({1'b0, depth_pitch_r}) *
            odd_t'(FIRST_ODD + 8) : $signed({1'b0, depth_pitch_r}) * odd_t'(FIRST_ODD + 6);
      end
    end
  end

  if (ENGINES > 2) begin : g_third_start
    always_ff @(posedge i_clk) begin
      if (prepare_r == PREPARE_WIDTH'(1)) begin
        start_x_r[2] <= $signed({1'b0, depth_pitch_r}) * odd_t'(FIRST_ODD + 12);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_diverging && prepare_r == PREPARE_WIDTH'(PREPARE_CYCLES)) begin
      source_depth_x_r <= $signed({1'b0, job_depth_r}) * i_source_x;
      source_depth_z_r <= $signed({1'b0, job_depth_r}) * i_source_z;
    end
  end

  assign o_source_depth        = job_depth_r;
  assign o_source_depth_square = depth_square_r;
  assign o_source_depth_x      = source_depth_x_r;
  assign o_source_depth_z      = source_depth_z_r;

  // ==========================================================================
  // Issue order
  // ==========================================================================

  // Each engine walks its channels, each with the transmit axis then lines
  // 0 to L - 1, and the start job issues the transmit axis of all eight
  // channels on the first engine. n X steps by 2 n PITCH from one channel to
  // the next, and the squared channel constant is selected as the channel
  // moves, so the radicand starts from flops. In a diverging window the last
  // engine then issues the transmit roots of the next knot. In the start job
  // it issues the root at depth 0 and, after one spare cycle for the depth
  // products, the transmit roots of the first knot.
  logic [DIRECTION_WIDTH-1:0] last_direction;
  logic [DIRECTION_WIDTH-1:0] last_line;

  assign last_direction = i_lines;
  assign last_line      = i_lines - 1'b1;

  // Idle cycles from the last cosine root to the first transmit root, so
  // that the root of line 0 issued in cycle 1 has come back by cycle 31
  logic [WAIT_WIDTH-1:0] cosine_wait;

  assign cosine_wait = WAIT_WIDTH'(ROOT_LATENCY + 1) - WAIT_WIDTH'(i_lines);

  always_ff @(posedge i_clk) begin
    if (allocate_knot) begin
      knot_spacing_r[tail_slot_r] <= job_spacing_r;
    end
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    logic                                 valid_r;
    logic                                 start_r;
    logic                                 source_r;
    logic                                 zero_r;
    logic                                 cosine_r;
    logic        [        WAIT_WIDTH-1:0] wait_r;
    logic                                 source_next_r;
    knot_slot_t                           slot_r;
    channel_t                             channel_r;
    direction_t                           direction_r;
    depth_x_t                             issue_x_r;
    logic        [   DEPTH_PITCH_WIDTH:0] step_r;
    odd_square_t                          odd_square_r;
    logic        [DEPTH_SQUARE_WIDTH-1:0] issue_square_r;
    logic                                 in_use;
    logic                                 sources;
    channel_t                             walk_end;
    logic                                 walk_last;
    logic                                 source_last;
    channel_t                             following_channel;

    assign in_use = (engine == 0) || (ENGINE_COUNT_WIDTH'(engine) < i_engines);
    // Only the last engine of a diverging window takes transmit roots
    assign sources = i_diverging && (ENGINE_COUNT_WIDTH'(engine + 1) == i_engines);
    assign walk_end = start_r ? LAST_CHANNEL : last_channel(engine, i_engines);
    assign walk_last = valid_r && !source_r && !zero_r && !cosine_r && (channel_r == walk_end) &&
        (start_r || (direction_r == last_direction));
    assign source_last = valid_r && source_r && (direction_r == last_line);
    assign issue_last[engine] = (walk_last && !source_next_r) || source_last;
    assign following_channel = channel_r + 1'b1;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        valid_r        <= 1'b0;
        start_r        <= 1'b0;
        source_r       <= 1'b0;
        zero_r         <= 1'b0;
        cosine_r       <= 1'b0;
        wait_r         <= '0;
        source_next_r  <= 1'b0;
        busy_r[engine] <= 1'b0;
      end else if (allocate && job_start_r) begin
        valid_r        <= (engine == 0) || (in_use && sources);
        start_r        <= (engine == 0);
        zero_r         <= (engine != 0) && in_use && sources;
        cosine_r       <= 1'b0;
        source_r       <= 1'b0;
        wait_r         <= '0;
        source_next_r  <= 1'b0;
        busy_r[engine] <= (engine == 0) || (in_use && sources);
      end else if (allocate) begin
        valid_r        <= in_use;
        start_r        <= 1'b0;
        zero_r         <= 1'b0;
        cosine_r       <= 1'b0;
        source_r       <= 1'b0;
        wait_r         <= '0;
        source_next_r  <= in_use && sources && !last_job;
        busy_r[engine] <= in_use;
      end else if (zero_r) begin
        zero_r   <= 1'b0;
        cosine_r <= 1'b1;
      end else if (cosine_r && direction_r == last_line) begin
        // The transmit roots of the first knot wait for the cosines
        cosine_r <= 1'b0;
        valid_r  <= 1'b0;
        wait_r   <= cosine_wait;
      end else if (wait_r != '0) begin
        wait_r <= wait_r - 1'b1;
        if (wait_r == WAIT_WIDTH'(1)) begin
          valid_r  <= 1'b1;
          source_r <= 1'b1;
        end
      end else if (walk_last && source_next_r) begin
        source_r      <= 1'b1;
        source_next_r <= 1'b0;
      end else if (issue_last[engine]) begin
        valid_r        <= 1'b0;
        source_r       <= 1'b0;
        busy_r[engine] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (allocate) begin
        slot_r         <= tail_slot_r;
        channel_r      <= first_channel(engine, i_engines);
        direction_r    <= '0;
        issue_x_r      <= start_x_r[engine];
        step_r         <= {depth_pitch_r, 1'b0};
        odd_square_r   <= odd_square_table[first_channel(engine, i_engines)];
        issue_square_r <= depth_square_r;
      end else if (zero_r || walk_last || (cosine_r && direction_r == last_line)) begin
        direction_r <= '0;
      end else if (valid_r && !issue_last[engine]) begin
        if (source_r || cosine_r || !(start_r || (direction_r == last_direction))) begin
          direction_r <= direction_r + 1'b1;
        end else begin
          direction_r  <= '0;
          channel_r    <= following_channel;
          issue_x_r    <= issue_x_r + depth_x_t'(step_r);
          odd_square_r <= odd_square_table[following_channel];
        end
      end
    end

    // Transmit roots go to the slot of the knot after the job
    assign o_issue_valid[engine]        = valid_r;
    assign o_issue_start[engine]        = start_r;
    assign o_issue_source[engine]       = source_r;
    assign o_issue_zero[engine]         = zero_r;
    assign o_issue_cosine[engine]       = cosine_r;
    assign o_issue_slot[engine]         = (source_r || zero_r) ? tail_slot_r : slot_r;
    assign o_issue_channel[engine]      = channel_r;
    assign o_issue_direction[engine]    = direction_r;
    assign o_issue_depth_x[engine]      = issue_x_r;
    assign o_issue_odd_square[engine]   = odd_square_r;
    assign o_issue_depth_square[engine] = issue_square_r;
  end

  assign o_active         = active_r;
  assign o_allocated      = allocated_r;
  assign o_knot_spacing   = knot_spacing_r;
  assign o_first_fraction = first_fraction_r;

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

  odd_t odd_table[CHANNELS_PER_SLICE];

  for (genvar channel = 0; channel < CHANNELS_PER_SLICE; channel++) begin : g_odd
    assign odd_table[channel] = odd_t'(FIRST_ODD + 2 * channel);
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine_checks
    a_position_terms :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
        o_issue_valid[engine] && !o_issue_source[engine] && !o_issue_zero[engine] &&
        !o_issue_cosine[engine] |->
        (o_issue_depth_x[engine] == $signed(
        {1'b0, g_engine[engine].step_r[DEPTH_PITCH_WIDTH:1]}
    ) * odd_table[o_issue_channel[engine]]) &&
        (o_issue_odd_square[engine] == odd_square_table[o_issue_channel[engine]]));

    // A transmit root names a line of the window
    a_source_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
        o_issue_valid[engine] && o_issue_source[engine] |->
        (o_issue_direction[engine] < i_lines) && i_diverging);
  end

  a_first_knot_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      allocate |-> !first_pending_r);
`endif

endmodule
