// ============================================================================
// gmb_knot_schedule.sv  Root jobs, knot depths and issue order
// ============================================================================

module gmb_knot_schedule
  import gmb_pkg::*;
#(
    parameter  int NUM_CHANNELS       = 64,
    parameter  int SLICE_INDEX        = 0,
    parameter  int KNOT_SLOTS         = 3,
    localparam int CHANNEL_WIDTH      = $clog2(CHANNELS_PER_SLICE),
    localparam int NUM_DIRECTIONS     = NUM_LINES + 1,
    localparam int DIRECTION_WIDTH    = $clog2(NUM_DIRECTIONS),
    localparam int KNOT_SLOT_WIDTH    = $clog2(KNOT_SLOTS),
    localparam int ODD_WIDTH          = $clog2(NUM_CHANNELS) + 1,
    localparam int ODD_SQUARE_WIDTH   = 2 * $clog2(NUM_CHANNELS),
    localparam int DEPTH_SQUARE_WIDTH = 2 * SAMPLE_INDEX_WIDTH,
    localparam int DEPTH_PITCH_WIDTH  = SAMPLE_INDEX_WIDTH + PITCH_WIDTH,
    localparam int DEPTH_X_WIDTH      = DEPTH_PITCH_WIDTH + ODD_WIDTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Window, stable from i_start on
    input logic                                                  i_flush,
    input logic                                                  i_start,
    input sample_index_t                                         i_wake_sample,
    input logic          [  NUM_ZONES-2:0][ZONE_BOUND_WIDTH-1:0] i_zone_start,
    input logic          [  NUM_ZONES-1:0][   SPACING_WIDTH-1:0] i_spacing,
    input sample_index_t                                         i_length,
    input logic          [PITCH_WIDTH-1:0]                       i_pitch,

    // Knot slots
    input  logic                        i_free,
    output logic                        o_active,
    output logic [ KNOT_SLOT_WIDTH-1:0] o_allocated,
    output logic [   SPACING_WIDTH-1:0] o_knot_spacing  [KNOT_SLOTS],
    output logic [MAX_SPACING_LOG2-1:0] o_first_fraction,

    // Root issue, one radicand per cycle
    output logic                                 o_issue_valid,
    output logic                                 o_issue_start,
    output logic        [   KNOT_SLOT_WIDTH-1:0] o_issue_slot,
    output logic        [     CHANNEL_WIDTH-1:0] o_issue_channel,
    output logic        [   DIRECTION_WIDTH-1:0] o_issue_direction,
    output logic signed [     DEPTH_X_WIDTH-1:0] o_issue_depth_x,
    output logic        [  ODD_SQUARE_WIDTH-1:0] o_issue_odd_square,
    output logic        [DEPTH_SQUARE_WIDTH-1:0] o_issue_depth_square
);

  localparam int PREPARE_CYCLES = 2;
  localparam int PREPARE_WIDTH = $clog2(PREPARE_CYCLES + 1);
  localparam int FRACTION_WIDTH = MAX_SPACING_LOG2;
  localparam int FIRST_ODD = 2 * SLICE_INDEX * CHANNELS_PER_SLICE - NUM_CHANNELS + 1;

  typedef logic [CHANNEL_WIDTH-1:0] channel_t;
  typedef logic [DIRECTION_WIDTH-1:0] direction_t;
  typedef logic [KNOT_SLOT_WIDTH-1:0] knot_slot_t;
  typedef logic [SPACING_WIDTH-1:0] spacing_t;
  typedef logic signed [ODD_WIDTH-1:0] odd_t;
  typedef logic [ODD_SQUARE_WIDTH-1:0] odd_square_t;
  typedef logic [DEPTH_PITCH_WIDTH-1:0] depth_pitch_t;
  typedef logic signed [DEPTH_X_WIDTH-1:0] depth_x_t;

  localparam channel_t LAST_CHANNEL = channel_t'(CHANNELS_PER_SLICE - 1);
  localparam direction_t LAST_DIRECTION = direction_t'(NUM_DIRECTIONS - 1);
  localparam knot_slot_t LAST_KNOT_SLOT = knot_slot_t'(KNOT_SLOTS - 1);

  function automatic knot_slot_t next_slot(knot_slot_t slot);
    return (slot == LAST_KNOT_SLOT) ? '0 : slot + 1'b1;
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
  logic                                   active_r;
  logic                                   job_start_r;
  sample_index_t                          job_depth_r;
  spacing_t                               first_spacing_r;
  sample_index_t                          first_knot_r;
  logic          [    FRACTION_WIDTH-1:0] first_fraction_r;
  logic          [     PREPARE_WIDTH-1:0] prepare_r;
  logic                                   first_pending_r;
  logic                                   prepared;
  logic                                   slot_free;
  logic                                   allocate;
  logic                                   allocate_knot;
  logic                                   last_job;
  logic                                   next_job;
  knot_slot_t                             tail_slot_r;
  knot_slot_t                             allocated_r;
  spacing_t                               knot_spacing_r       [KNOT_SLOTS];
  sample_index_t                          spacing_mask;

  logic                                   issue_valid_r;
  logic                                   issue_start_r;
  knot_slot_t                             issue_slot_r;
  channel_t                               issue_channel_r;
  direction_t                             issue_direction_r;
  depth_x_t                               issue_depth_x_r;
  logic          [   DEPTH_PITCH_WIDTH:0] issue_step_r;
  odd_square_t                            issue_odd_square_r;
  logic          [DEPTH_SQUARE_WIDTH-1:0] issue_depth_square_r;
  logic                                   issue_last;
  channel_t                               following_channel;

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

  assign prepared = prepare_r == '0;
  assign slot_free = job_start_r || (allocated_r != knot_slot_t'(KNOT_SLOTS));
  assign issue_last = (issue_channel_r == LAST_CHANNEL) &&
      (issue_start_r || (issue_direction_r == LAST_DIRECTION));
  assign allocate = active_r && prepared && slot_free && (!issue_valid_r || issue_last);
  assign allocate_knot = allocate && !job_start_r;
  assign last_job = allocate_knot && (job_depth_r >= i_length);
  assign next_job = allocate && !last_job;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r      <= 1'b0;
      job_start_r   <= 1'b0;
      prepare_r     <= '0;
      issue_valid_r <= 1'b0;
      tail_slot_r   <= '0;
      allocated_r   <= '0;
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

      if (allocate) begin
        issue_valid_r <= 1'b1;
      end else if (issue_last) begin
        issue_valid_r <= 1'b0;
      end

      if (allocate_knot) begin
        tail_slot_r <= next_slot(tail_slot_r);
      end
      if (allocate_knot || i_free) begin
        allocated_r <= allocated_r + knot_slot_t'(allocate_knot) - knot_slot_t'(i_free);
      end
    end
  end

  // ==========================================================================
  // Depth products
  // ==========================================================================

  // n^2, n PITCH and n X_0 of the next job, two cycles after its depth is
  // set. A job issues for at least eight cycles, so they are ready by the
  // next allocation. X_0 is a constant multiple of the pitch, so n X_0 is a
  // constant multiply of n PITCH.
  logic         [DEPTH_SQUARE_WIDTH-1:0] depth_square_r;
  depth_pitch_t                          depth_pitch_r;
  depth_x_t                              depth_x_r;
  spacing_t                              job_spacing_r;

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
    if (prepare_r == PREPARE_WIDTH'(1)) begin
      depth_x_r <= $signed({1'b0, depth_pitch_r}) * odd_t'(FIRST_ODD);
    end
  end

  // ==========================================================================
  // Issue order
  // ==========================================================================

  // Channels 0 to 7, each with the transmit axis then lines 0 to 3. The
  // start job issues the transmit axis only. n X steps by 2 n PITCH from
  // one channel to the next, and the squared channel constant is selected
  // as the channel moves, so the radicand starts from flops.
  assign following_channel = issue_channel_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (allocate_knot) begin
      knot_spacing_r[tail_slot_r] <= job_spacing_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (allocate) begin
      issue_start_r        <= job_start_r;
      issue_slot_r         <= tail_slot_r;
      issue_channel_r      <= '0;
      issue_direction_r    <= '0;
      issue_depth_x_r      <= depth_x_r;
      issue_step_r         <= {depth_pitch_r, 1'b0};
      issue_odd_square_r   <= odd_square_table[0];
      issue_depth_square_r <= depth_square_r;
    end else if (issue_valid_r && !issue_last) begin
      if (issue_start_r || (issue_direction_r == LAST_DIRECTION)) begin
        issue_direction_r  <= '0;
        issue_channel_r    <= following_channel;
        issue_depth_x_r    <= issue_depth_x_r + depth_x_t'(issue_step_r);
        issue_odd_square_r <= odd_square_table[following_channel];
      end else begin
        issue_direction_r <= issue_direction_r + 1'b1;
      end
    end
  end

  assign o_active             = active_r;
  assign o_allocated          = allocated_r;
  assign o_knot_spacing       = knot_spacing_r;
  assign o_first_fraction     = first_fraction_r;
  assign o_issue_valid        = issue_valid_r;
  assign o_issue_start        = issue_start_r;
  assign o_issue_slot         = issue_slot_r;
  assign o_issue_channel      = issue_channel_r;
  assign o_issue_direction    = issue_direction_r;
  assign o_issue_depth_x      = issue_depth_x_r;
  assign o_issue_odd_square   = issue_odd_square_r;
  assign o_issue_depth_square = issue_depth_square_r;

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

  a_position_terms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      issue_valid_r |->
      (issue_depth_x_r == $signed(
      {1'b0, issue_step_r[DEPTH_PITCH_WIDTH:1]}
  ) * odd_table[issue_channel_r]) && (issue_odd_square_r == odd_square_table[issue_channel_r]));

  a_first_knot_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      allocate |-> !first_pending_r);
`endif

endmodule
