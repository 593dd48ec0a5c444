// ============================================================================
// gmb_offset_gen.sv  Per-line delay offsets from knot roots
// ============================================================================

module gmb_offset_gen
  import gmb_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int SLICE_INDEX  = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Time base
    input logic                  i_tick,
    input logic [SLOT_WIDTH-1:0] i_slot,

    // Window
    input logic                             i_window_start,
    input window_id_t                       i_window_id,
    input logic          [PERIOD_WIDTH-1:0] i_period,
    // The record also carries fields for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input record_t                          i_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             i_record_valid,
    input logic                             i_skip,
    input sample_index_t                    i_length,
    input logic          [ PITCH_WIDTH-1:0] i_pitch,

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
  localparam int FRACTION_HALF = FRACTION_WIDTH / 2;

  // Radicand widths
  localparam int ODD_WIDTH = $clog2(NUM_CHANNELS) + 1;
  localparam int ODD_SQUARE_WIDTH = 2 * $clog2(NUM_CHANNELS);
  localparam int PITCH_SQUARE_WIDTH = 2 * PITCH_WIDTH;
  localparam int DEPTH_SQUARE_WIDTH = 2 * SAMPLE_INDEX_WIDTH;
  localparam int DEPTH_PITCH_WIDTH = SAMPLE_INDEX_WIDTH + PITCH_WIDTH;
  localparam int DEPTH_X_WIDTH = DEPTH_PITCH_WIDTH + ODD_WIDTH;
  localparam int X_SQUARE_WIDTH = ODD_SQUARE_WIDTH + PITCH_SQUARE_WIDTH;
  localparam int PIECE = 12;
  localparam int HALF_PITCH_SQUARE = PITCH_SQUARE_WIDTH / 2;
  localparam int X_PART_WIDTH = ODD_SQUARE_WIDTH + HALF_PITCH_SQUARE;
  localparam int PRODUCT_PIECE_WIDTH = PIECE + 1 + SINE_WIDTH;
  localparam int PRODUCT_TOP_PIECE_WIDTH = DEPTH_X_WIDTH - 2 * PIECE + SINE_WIDTH;
  localparam int DEPTH_SHIFT = 19;
  localparam int POSITION_SHIFT = 9;
  localparam int FINE_SHIFT = 3;
  localparam int Y_WIDTH = 50;
  localparam int Y_HALF = 25;
  localparam int PRODUCT_WIDTH = Y_WIDTH + 2;
  localparam int A_HIGH_WIDTH = Y_WIDTH - DEPTH_SHIFT;
  localparam int PRODUCT_UPPER_WIDTH = PRODUCT_WIDTH - PIECE;
  localparam int PRODUCT_TOP_WIDTH = PRODUCT_WIDTH - Y_HALF;
  localparam int RADICAND_WIDTH = Y_WIDTH - FINE_SHIFT;
  localparam int ENGINE_ROOT_WIDTH = (RADICAND_WIDTH + 1) / 2;

  // Interpolation widths
  localparam int DIFFERENCE_WIDTH = OFFSET_WIDTH + 1;
  localparam int SLOPE_WIDTH = DIFFERENCE_WIDTH + FRACTION_WIDTH + 1;
  localparam int SLOPE_PART_WIDTH = DIFFERENCE_WIDTH + FRACTION_HALF + 1;
  localparam int ROUNDED_WIDTH = DIFFERENCE_WIDTH + 1;

  typedef logic [CHANNEL_WIDTH-1:0] channel_t;
  typedef logic [DIRECTION_WIDTH-1:0] direction_t;
  typedef logic [KNOT_SLOT_WIDTH-1:0] knot_slot_t;
  typedef logic [SPACING_WIDTH-1:0] spacing_t;
  typedef logic [FRACTION_WIDTH-1:0] fraction_t;
  typedef logic signed [ODD_WIDTH-1:0] odd_t;
  typedef logic [ODD_SQUARE_WIDTH-1:0] odd_square_t;
  typedef logic signed [OFFSET_WIDTH-1:0] offset_t;
  typedef logic signed [DIFFERENCE_WIDTH-1:0] difference_t;
  typedef logic signed [SLOPE_WIDTH-1:0] slope_t;
  typedef logic signed [SLOPE_PART_WIDTH-1:0] slope_part_t;

  typedef struct packed {
    logic       epoch;
    knot_slot_t slot;
    channel_t   channel;
    direction_t direction;
  } root_tag_t;

  localparam channel_t LAST_CHANNEL = channel_t'(CHANNELS_PER_SLICE - 1);
  localparam direction_t LAST_DIRECTION = direction_t'(NUM_DIRECTIONS - 1);
  localparam knot_slot_t LAST_KNOT_SLOT = knot_slot_t'(KNOT_SLOTS - 1);

  function automatic knot_slot_t next_slot(knot_slot_t slot);
    return (slot == LAST_KNOT_SLOT) ? '0 : slot + 1'b1;
  endfunction

  // ==========================================================================
  // Element positions
  // ==========================================================================

  // X = (2 g - N + 1) * PITCH, split into a per-channel constant and the pitch
  odd_t        odd_table       [CHANNELS_PER_SLICE];
  odd_square_t odd_square_table[CHANNELS_PER_SLICE];

  for (genvar channel = 0; channel < CHANNELS_PER_SLICE; channel++) begin : g_position
    localparam int ODD = 2 * (SLICE_INDEX * CHANNELS_PER_SLICE + channel) - NUM_CHANNELS + 1;
    assign odd_table[channel]        = odd_t'(ODD);
    assign odd_square_table[channel] = odd_square_t'(ODD * ODD);
  end

  // ==========================================================================
  // Record and job control
  // ==========================================================================

  sine_t                                                        sine_r           [NUM_DIRECTIONS];
  logic          [         NUM_ZONES-2:0][ZONE_BOUND_WIDTH-1:0] zone_start_r;
  spacing_t      [         NUM_ZONES-1:0]                       spacing_r;
  sample_index_t                                                length_r;
  logic          [       PITCH_WIDTH-1:0]                       pitch_r;
  logic          [PITCH_SQUARE_WIDTH-1:0]                       pitch_square_r;
  position_t                                                    first_position_r;
  window_id_t                                                   window_r;

  logic                                                         start;
  logic                                                         flush;
  logic                                                         setup_r;
  logic                                                         compute_active_r;
  logic                                                         out_active_r;
  logic                                                         epoch_r;

  assign start = i_record_valid && !i_skip;
  assign flush = i_window_start || i_record_valid;

  // Record fields
  always_ff @(posedge i_clk) begin
    if (start) begin
      sine_r[0]    <= i_record.sine_tx;
      zone_start_r <= i_record.zone_bound;
      spacing_r    <= i_record.spacing_log2;
      length_r     <= i_length;
      pitch_r      <= i_pitch;
      window_r     <= i_window_id;
      for (int line = 0; line < NUM_LINES; line++) begin
        sine_r[line+1] <= i_record.sine[line];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup_r) begin
      pitch_square_r   <= pitch_r * pitch_r;
      first_position_r <= $signed({1'b0, pitch_r}) * odd_table[0];
    end
  end

  // ==========================================================================
  // Knot schedule
  // ==========================================================================

  sample_index_t                          next_knot_r;
  spacing_t                               next_spacing;
  spacing_t                               next_spacing_r;
  logic                                   allocate;
  logic                                   free;
  knot_slot_t                             tail_slot_r;
  knot_slot_t                             head_slot_r;
  knot_slot_t                             high_slot_r;
  logic          [   KNOT_SLOT_WIDTH-1:0] allocated_r;
  logic          [   KNOT_SLOT_WIDTH-1:0] completed_r;
  logic          [       CHANNEL_WIDTH:0] filled_r;
  spacing_t                               knot_spacing_r     [KNOT_SLOTS];

  logic                                   issue_valid_r;
  channel_t                               issue_channel_r;
  channel_t                               following_channel;
  odd_square_t                            issue_odd_square_r;
  direction_t                             issue_direction_r;
  knot_slot_t                             issue_slot_r;
  logic                                   issue_last;
  logic          [DEPTH_SQUARE_WIDTH-1:0] knot_square_r;
  logic          [ DEPTH_PITCH_WIDTH-1:0] knot_pitch_r;
  logic signed   [     DEPTH_X_WIDTH-1:0] next_depth_x_r;
  logic signed   [     DEPTH_X_WIDTH-1:0] issue_depth_x_r;

  // Zone of the next knot
  always_comb begin
    next_spacing = spacing_r[0];
    for (int zone = 1; zone < NUM_ZONES; zone++) begin
      if (next_knot_r >= zone_start_r[zone-1]) begin
        next_spacing = spacing_r[zone];
      end
    end
  end

  // The spacing of the next knot is also kept a cycle behind it for the
  // n X accumulator. Knots are allocated at least 40 cycles apart, and the
  // first one two cycles after the record, so the copy is current at every
  // allocation.
  always_ff @(posedge i_clk) begin
    next_spacing_r <= next_spacing;
  end

  assign issue_last = (issue_channel_r == LAST_CHANNEL) && (issue_direction_r == LAST_DIRECTION);
  assign allocate = compute_active_r && (allocated_r != KNOT_SLOT_WIDTH'(KNOT_SLOTS)) &&
      (!issue_valid_r || issue_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= 1'b0;
    end else begin
      setup_r <= start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      compute_active_r <= 1'b0;
      issue_valid_r    <= 1'b0;
      tail_slot_r      <= '0;
    end else begin
      if (setup_r) begin
        compute_active_r <= 1'b1;
      end else if (allocate && (next_knot_r >= length_r)) begin
        compute_active_r <= 1'b0;
      end

      if (allocate) begin
        issue_valid_r <= 1'b1;
        tail_slot_r   <= next_slot(tail_slot_r);
      end else if (issue_last) begin
        issue_valid_r <= 1'b0;
      end
    end
  end

  assign following_channel = issue_channel_r + 1'b1;

  // Root order: channels 0 to 7, each with the transmit axis then lines 0 to 3.
  // n X is accumulated instead of multiplied: it steps by h X_0 from knot to
  // knot and by 2 n PITCH from channel to channel. The X^2 constant is
  // selected when the channel count moves. Both keep the channel select and
  // the depth multiply out of Y1.
  always_ff @(posedge i_clk) begin
    if (start) begin
      next_knot_r    <= '0;
      next_depth_x_r <= '0;
    end else if (allocate) begin
      next_knot_r <= next_knot_r + (SAMPLE_INDEX_WIDTH'(1) << next_spacing);
      next_depth_x_r <= next_depth_x_r + (DEPTH_X_WIDTH'(first_position_r) <<< next_spacing_r);
      knot_spacing_r[tail_slot_r] <= next_spacing;
      knot_square_r <= next_knot_r * next_knot_r;
      knot_pitch_r <= next_knot_r * pitch_r;
      issue_slot_r <= tail_slot_r;
      issue_channel_r <= '0;
      issue_direction_r <= '0;
      issue_depth_x_r <= next_depth_x_r;
      issue_odd_square_r <= odd_square_table[0];
    end else if (issue_valid_r) begin
      if (issue_direction_r == LAST_DIRECTION) begin
        issue_direction_r  <= '0;
        issue_channel_r    <= following_channel;
        issue_depth_x_r    <= issue_depth_x_r + DEPTH_X_WIDTH'({knot_pitch_r, 1'b0});
        issue_odd_square_r <= odd_square_table[following_channel];
      end else begin
        issue_direction_r <= issue_direction_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Radicand pipeline
  // ==========================================================================

  // Y = 2^19 n^2 + 2^9 X^2 - n X sigma. The depth-position product is cut
  // into 12-bit pieces before the sine multiply and the final 50-bit
  // subtract is taken in two 25-bit steps, so that no stage holds more than
  // a 13x16 multiply or a 40-bit add.
  logic                                      y1_valid_r;
  root_tag_t                                 y1_tag_r;
  logic signed [          DEPTH_X_WIDTH-1:0] y1_depth_x_r;
  logic        [           X_PART_WIDTH-1:0] y1_x_square_high_r;
  logic        [           X_PART_WIDTH-1:0] y1_x_square_low_r;
  logic        [     DEPTH_SQUARE_WIDTH-1:0] y1_depth_square_r;
  sine_t                                     y1_sine_r;

  logic                                      y2_valid_r;
  root_tag_t                                 y2_tag_r;
  logic signed [    PRODUCT_PIECE_WIDTH-1:0] y2_product_low_r;
  logic signed [    PRODUCT_PIECE_WIDTH-1:0] y2_product_middle_r;
  logic signed [PRODUCT_TOP_PIECE_WIDTH-1:0] y2_product_high_r;
  logic        [         X_SQUARE_WIDTH-1:0] y2_x_square_r;
  logic        [     DEPTH_SQUARE_WIDTH-1:0] y2_depth_square_r;

  logic                                      y3_valid_r;
  root_tag_t                                 y3_tag_r;
  logic        [                Y_WIDTH-1:0] y3_square_sum_r;
  logic signed [          PRODUCT_WIDTH-1:0] y3_product_r;

  logic                                      y4_valid_r;
  root_tag_t                                 y4_tag_r;
  logic        [        Y_HALF-1:FINE_SHIFT] y4_low_r;
  logic                                      y4_borrow_r;
  logic        [                 Y_HALF-1:0] y4_square_high_r;
  logic signed [      PRODUCT_TOP_WIDTH-1:0] y4_product_high_r;

  logic                                      y5_valid_r;
  root_tag_t                                 y5_tag_r;
  logic        [         RADICAND_WIDTH-1:0] y5_radicand_r;

  logic        [           A_HIGH_WIDTH-1:0] square_high;
  logic signed [    PRODUCT_UPPER_WIDTH-1:0] product_upper;
  logic        [                   Y_HALF:0] low_difference;
  logic        [                 Y_HALF-1:0] high_difference;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      y1_valid_r <= 1'b0;
      y2_valid_r <= 1'b0;
      y3_valid_r <= 1'b0;
      y4_valid_r <= 1'b0;
      y5_valid_r <= 1'b0;
    end else begin
      y1_valid_r <= issue_valid_r && !flush;
      y2_valid_r <= y1_valid_r;
      y3_valid_r <= y2_valid_r;
      y4_valid_r <= y3_valid_r;
      y5_valid_r <= y4_valid_r;
    end
  end

  sine_t issue_sine;

  always_comb begin
    issue_sine = '0;
    for (int direction = 0; direction < NUM_DIRECTIONS; direction++) begin
      if (issue_direction_r == direction_t'(direction)) begin
        issue_sine = sine_r[direction];
      end
    end
  end

  // Products of depth, position and sine
  always_ff @(posedge i_clk) begin
    if (issue_valid_r) begin
      y1_tag_r <= '{epoch_r, issue_slot_r, issue_channel_r, issue_direction_r};
      y1_depth_x_r <= issue_depth_x_r;
      y1_x_square_high_r <= issue_odd_square_r * pitch_square_r[PITCH_SQUARE_WIDTH-1:HALF_PITCH_SQUARE];
      y1_x_square_low_r <= issue_odd_square_r * pitch_square_r[HALF_PITCH_SQUARE-1:0];
      y1_depth_square_r <= knot_square_r;
      y1_sine_r <= issue_sine;
    end
  end

  always_ff @(posedge i_clk) begin
    if (y1_valid_r) begin
      y2_tag_r <= y1_tag_r;
      y2_product_low_r <= $signed({1'b0, y1_depth_x_r[PIECE-1:0]}) * y1_sine_r;
      y2_product_middle_r <= $signed({1'b0, y1_depth_x_r[2*PIECE-1:PIECE]}) * y1_sine_r;
      y2_product_high_r <= $signed(y1_depth_x_r[DEPTH_X_WIDTH-1:2*PIECE]) * y1_sine_r;
      y2_x_square_r     <= (X_SQUARE_WIDTH'(y1_x_square_high_r) << HALF_PITCH_SQUARE) +
          X_SQUARE_WIDTH'(y1_x_square_low_r);
      y2_depth_square_r <= y1_depth_square_r;
    end
  end

  // Square terms and the whole product
  assign square_high = A_HIGH_WIDTH'(y2_depth_square_r) +
      A_HIGH_WIDTH'(y2_x_square_r >> (DEPTH_SHIFT - POSITION_SHIFT));
  assign product_upper = (PRODUCT_UPPER_WIDTH'(y2_product_high_r) <<< PIECE) +
      PRODUCT_UPPER_WIDTH'(y2_product_middle_r) +
      PRODUCT_UPPER_WIDTH'($signed(
      y2_product_low_r[PRODUCT_PIECE_WIDTH-1:PIECE]
  ));

  always_ff @(posedge i_clk) begin
    if (y2_valid_r) begin
      y3_tag_r <= y2_tag_r;
      y3_square_sum_r <= {
        square_high, y2_x_square_r[DEPTH_SHIFT-POSITION_SHIFT-1:0], POSITION_SHIFT'(0)
      };
      y3_product_r <= {product_upper, y2_product_low_r[PIECE-1:0]};
    end
  end

  // Split subtract
  assign low_difference = {1'b0, y3_square_sum_r[Y_HALF-1:0]} - {1'b0, y3_product_r[Y_HALF-1:0]};

  always_ff @(posedge i_clk) begin
    if (y3_valid_r) begin
      y4_tag_r          <= y3_tag_r;
      y4_low_r          <= low_difference[Y_HALF-1:FINE_SHIFT];
      y4_borrow_r       <= low_difference[Y_HALF];
      y4_square_high_r  <= y3_square_sum_r[Y_WIDTH-1:Y_HALF];
      y4_product_high_r <= y3_product_r[PRODUCT_WIDTH-1:Y_HALF];
    end
  end

  assign high_difference = Y_HALF'(PRODUCT_TOP_WIDTH'(y4_square_high_r) - y4_product_high_r -
      PRODUCT_TOP_WIDTH'(y4_borrow_r));

  always_ff @(posedge i_clk) begin
    if (y4_valid_r) begin
      y5_tag_r      <= y4_tag_r;
      y5_radicand_r <= {high_difference, y4_low_r};
    end
  end

  // ==========================================================================
  // Square root and knot offsets
  // ==========================================================================

  logic                              root_valid;
  logic      [ENGINE_ROOT_WIDTH-1:0] root;
  root_tag_t                         root_tag;
  logic                              root_write;
  offset_t                           root_half;
  offset_t                           minus_tx_r;
  offset_t                           knot_offset_r[KNOT_SLOTS][CHANNELS_PER_SLICE][NUM_LINES];

  gmb_sqrt_engine #(
      .RADICAND_WIDTH(RADICAND_WIDTH),
      .TAG_WIDTH     ($bits(root_tag_t))
  ) u_sqrt_engine (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (y5_valid_r),
      .i_radicand(y5_radicand_r),
      .i_tag     (y5_tag_r),
      .o_valid   (root_valid),
      .o_root    (root),
      .o_tag     (root_tag)
  );

  // r = (m + 1) >> 1 is taken as (m >> 1) plus the carry m[0]
  assign root_write = root_valid && (root_tag.epoch == epoch_r) && (compute_active_r || out_active_r);
  assign root_half = offset_t'(root >> 1);

  always_ff @(posedge i_clk) begin
    if (root_write && (root_tag.direction == '0)) begin
      minus_tx_r <= ~root_half + offset_t'(!root[0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (root_write && (root_tag.direction != '0)) begin
      knot_offset_r[root_tag.slot][root_tag.channel][LINE_WIDTH'(root_tag.direction-1'b1)] <=
          root_half + minus_tx_r + offset_t'(root[0]);
    end
  end

  // ==========================================================================
  // Knot bookkeeping
  // ==========================================================================

  logic channel_done;
  logic knot_done;

  assign channel_done = root_write && (root_tag.direction == LAST_DIRECTION);
  assign knot_done    = channel_done && (root_tag.channel == LAST_CHANNEL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      allocated_r <= '0;
      completed_r <= '0;
      filled_r    <= '0;
    end else begin
      allocated_r <= allocated_r + KNOT_SLOT_WIDTH'(allocate) - KNOT_SLOT_WIDTH'(free);
      completed_r <= completed_r + KNOT_SLOT_WIDTH'(knot_done) - KNOT_SLOT_WIDTH'(free);

      if (knot_done) begin
        filled_r <= '0;
      end else if (channel_done) begin
        filled_r <= filled_r + 1'b1;
      end
    end
  end

  // A new window or record retires every root still in the engine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= 1'b0;
    end else if (flush) begin
      epoch_r <= !epoch_r;
    end
  end

  // ==========================================================================
  // Sample order
  // ==========================================================================

  sample_index_t out_sample_r;
  channel_t      out_channel_r;
  fraction_t     out_fraction_r;
  logic          ready;
  logic          advance_k1;
  logic          fire;
  logic          interval_end;
  logic          sample_last;
  fraction_t     fraction_last;
  spacing_t      head_spacing;
  offset_t       low_offset     [NUM_LINES];
  offset_t       high_offset    [NUM_LINES];

  // Knot reads, as muxes that are defined for every select value
  always_comb begin
    head_spacing = '0;
    low_offset   = '{default: '0};
    high_offset  = '{default: '0};
    for (int slot = 0; slot < KNOT_SLOTS; slot++) begin
      if (head_slot_r == knot_slot_t'(slot)) begin
        head_spacing = knot_spacing_r[slot];
        low_offset   = knot_offset_r[slot][out_channel_r];
      end
      if (high_slot_r == knot_slot_t'(slot)) begin
        high_offset = knot_offset_r[slot][out_channel_r];
      end
    end
  end

  assign fraction_last = fraction_t'((1 << head_spacing) - 1);
  assign sample_last = (out_sample_r == length_r - 1'b1);
  assign interval_end = (out_channel_r == LAST_CHANNEL) && (out_fraction_r == fraction_last);

  // The first sample of an interval needs only its low knot. Later samples
  // read channel c of the high knot once its four lines are written, so the
  // knot after next can still be landing while an interval is read.
  assign ready = (completed_r >= 2'd2) ||
      ((completed_r == 2'd1) && (out_fraction_r == '0)) ||
      ((completed_r == 2'd1) && (filled_r > {1'b0, out_channel_r}));
  assign fire = out_active_r && ready && advance_k1;
  assign free = fire && interval_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      out_active_r <= 1'b0;
    end else if (setup_r) begin
      out_active_r <= 1'b1;
    end else if (fire && (out_channel_r == LAST_CHANNEL) && sample_last) begin
      out_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || setup_r) begin
      out_sample_r   <= '0;
      out_channel_r  <= '0;
      out_fraction_r <= '0;
      head_slot_r    <= '0;
      high_slot_r    <= knot_slot_t'(1);
    end else if (fire) begin
      out_channel_r <= out_channel_r + 1'b1;
      if (out_channel_r == LAST_CHANNEL) begin
        out_sample_r   <= out_sample_r + 1'b1;
        out_fraction_r <= interval_end ? '0 : out_fraction_r + 1'b1;
      end
      if (interval_end) begin
        head_slot_r <= high_slot_r;
        high_slot_r <= next_slot(high_slot_r);
      end
    end
  end

  // ==========================================================================
  // Interpolation pipeline
  // ==========================================================================

  // O(n) = O_k + ((O_k+1 - O_k) (n - n_k) + h/2) >>> log2 h, then
  // (O(n) + 2) >>> 2. The +2 is added to the base ahead of the sum.
  logic                            k1_valid_r;
  offset_t                         k1_low_r       [NUM_LINES];
  offset_t                         k1_high_r      [NUM_LINES];
  fraction_t                       k1_fraction_r;
  spacing_t                        k1_spacing_r;
  tag_t                            k1_tag_r;
  channel_t                        k1_channel_r;

  logic                            i1_valid_r;
  difference_t                     i1_difference_r[NUM_LINES];
  difference_t                     i1_base_r      [NUM_LINES];
  fraction_t                       i1_fraction_r;
  spacing_t                        i1_spacing_r;
  tag_t                            i1_tag_r;
  channel_t                        i1_channel_r;

  logic                            i2_valid_r;
  slope_part_t                     i2_low_r       [NUM_LINES];
  slope_part_t                     i2_high_r      [NUM_LINES];
  slope_t                          i2_round_r;
  difference_t                     i2_base_r      [NUM_LINES];
  spacing_t                        i2_spacing_r;
  tag_t                            i2_tag_r;
  channel_t                        i2_channel_r;

  logic                            i3_valid_r;
  difference_t                     i3_step_r      [NUM_LINES];
  difference_t                     i3_base_r      [NUM_LINES];
  tag_t                            i3_tag_r;
  channel_t                        i3_channel_r;

  logic                            out_valid_r;
  logic                            advance_i1;
  logic                            advance_i2;
  logic                            advance_i3;
  logic                            advance_out;
  slope_t                          round_half;
  slope_t                          slope          [NUM_LINES];
  difference_t                     step           [NUM_LINES];
  logic signed [ROUNDED_WIDTH-1:0] sum            [NUM_LINES];

  // Each stage moves when the next one can take its word, so bubbles close
  // up behind a stopped output.
  assign advance_out = !out_valid_r || !i_off_stop;
  assign advance_i3  = !i3_valid_r || advance_out;
  assign advance_i2  = !i2_valid_r || advance_i3;
  assign advance_i1  = !i1_valid_r || advance_i2;
  assign advance_k1  = !k1_valid_r || advance_i1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      k1_valid_r  <= 1'b0;
      i1_valid_r  <= 1'b0;
      i2_valid_r  <= 1'b0;
      i3_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (advance_k1) begin
        k1_valid_r <= fire;
      end
      if (advance_i1) begin
        i1_valid_r <= k1_valid_r;
      end
      if (advance_i2) begin
        i2_valid_r <= i1_valid_r;
      end
      if (advance_i3) begin
        i3_valid_r <= i2_valid_r;
      end
      if (advance_out) begin
        out_valid_r <= i3_valid_r;
      end
    end
  end

  // Knot read
  always_ff @(posedge i_clk) begin
    if (fire) begin
      k1_low_r      <= low_offset;
      k1_high_r     <= high_offset;
      k1_fraction_r <= out_fraction_r;
      k1_spacing_r  <= head_spacing;
      k1_tag_r      <= '{window_r, out_sample_r, sample_last};
      k1_channel_r  <= out_channel_r;
    end
  end

  // The high knot may not be written yet at the interval's first sample, so
  // its difference is forced to zero there
  always_ff @(posedge i_clk) begin
    if (advance_i1 && k1_valid_r) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        i1_difference_r[line] <= (k1_fraction_r == '0) ? '0 :
            difference_t'(k1_high_r[line]) - difference_t'(k1_low_r[line]);
        i1_base_r[line] <= difference_t'(k1_low_r[line]) + difference_t'(2);
      end
      i1_fraction_r <= k1_fraction_r;
      i1_spacing_r  <= k1_spacing_r;
      i1_tag_r      <= k1_tag_r;
      i1_channel_r  <= k1_channel_r;
    end
  end

  // Slope as two partial products on the fraction halves
  always_comb begin
    round_half = '0;
    for (int shift = MIN_SPACING_LOG2; shift <= MAX_SPACING_LOG2; shift++) begin
      if (i1_spacing_r == spacing_t'(shift)) begin
        round_half = slope_t'(1) << (shift - 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance_i2 && i1_valid_r) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        i2_low_r[line] <= i1_difference_r[line] * $signed({1'b0, i1_fraction_r[FRACTION_HALF-1:0]});
        i2_high_r[line] <= i1_difference_r[line] * $signed(
            {1'b0, i1_fraction_r[FRACTION_WIDTH-1:FRACTION_HALF]}
        );
      end
      i2_round_r   <= round_half;
      i2_base_r    <= i1_base_r;
      i2_spacing_r <= i1_spacing_r;
      i2_tag_r     <= i1_tag_r;
      i2_channel_r <= i1_channel_r;
    end
  end

  // Rounded shift by the knot spacing
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      slope[line] = (slope_t'(i2_high_r[line]) <<< FRACTION_HALF) + slope_t'(i2_low_r[line]) +
          i2_round_r;
      step[line] = '0;
      for (int shift = MIN_SPACING_LOG2; shift <= MAX_SPACING_LOG2; shift++) begin
        if (i2_spacing_r == spacing_t'(shift)) begin
          step[line] = difference_t'(slope[line] >>> shift);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance_i3 && i2_valid_r) begin
      i3_step_r    <= step;
      i3_base_r    <= i2_base_r;
      i3_tag_r     <= i2_tag_r;
      i3_channel_r <= i2_channel_r;
    end
  end

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      sum[line] = ROUNDED_WIDTH'(i3_base_r[line]) + ROUNDED_WIDTH'(i3_step_r[line]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance_out && i3_valid_r) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        o_off_delta[line] <= sum[line][DELAY_WIDTH+1:2];
      end
      o_off_tag     <= i3_tag_r;
      o_off_channel <= i3_channel_r;
    end
  end

  assign o_off_valid = out_valid_r;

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
    if (!i_rst_n || flush) begin
      due_active_r <= 1'b0;
    end else if (setup_r) begin
      due_active_r <= 1'b1;
    end else if (o_off_valid && !i_off_stop && o_off_tag.last && (o_off_channel == LAST_CHANNEL)) begin
      due_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup_r) begin
      due_sample_r  <= '0;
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

  a_offset_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      due_active_r && o_off_valid |->
      (o_off_tag.sample == due_sample_r) && (o_off_channel == due_channel_r));

  a_stop_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      o_off_valid && i_off_stop && !flush |=> o_off_valid && (output_word == held_word_r));

  a_tick_in_slot_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      i_tick |-> (i_slot == '0));

  a_position_terms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      issue_valid_r |->
      (issue_depth_x_r == $signed(
      {1'b0, knot_pitch_r}
  ) * odd_table[issue_channel_r]) && (issue_odd_square_r == odd_square_table[issue_channel_r]));

  a_spacing_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      allocate |-> (next_spacing_r == next_spacing));

  a_knot_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      (completed_r <= allocated_r) && (filled_r < 4'(CHANNELS_PER_SLICE)));

  a_head_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      root_write && out_active_r && (completed_r != '0) |-> (root_tag.slot != head_slot_r));

  // Zone rules V5 to V7, which the knot schedule relies on
  a_record_zones :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r) start |-> zones_legal);
`endif

endmodule
