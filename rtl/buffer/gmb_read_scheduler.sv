// ============================================================================
// gmb_read_scheduler.sv  Window bases, bank reads and issue schedule
// ============================================================================

module gmb_read_scheduler
  import gmb_pkg::*;
#(
    localparam int CHANNEL_WIDTH = $clog2(CHANNELS_PER_SLICE),
    localparam int BANK_WIDTH    = $clog2(NUM_BANKS)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Time base
    input  logic          [      SLOT_WIDTH-1:0] i_slot,
    // Wake of the compute clock
    input  logic                                 i_wake,
    input  sample_index_t                        i_wake_sample,
    // Delay requests
    input  logic                                 i_dly_valid,
    output logic                                 o_dly_stop,
    input  tag_t                                 i_dly_tag,
    input  logic          [   CHANNEL_WIDTH-1:0] i_dly_channel,
    input  delay_int_t                           i_dly_int         [NUM_LINES],
    input  phase_t                               i_dly_phase       [NUM_LINES],
    input  weight_t                              i_dly_weight,
    // Bank reads
    output logic                                 o_read_en         [NUM_BANKS],
    output logic          [ BANK_ADDR_WIDTH-1:0] o_read_addr       [NUM_BANKS],
    // Window load, in the cycle after the read
    output logic                                 o_load_valid,
    output logic          [   CHANNEL_WIDTH-1:0] o_load_channel,
    output logic                                 o_load_fill,
    output logic          [      BANK_WIDTH-1:0] o_load_bank,
    output logic                                 o_load_zero_base,
    // Issue into the engine stage, one cycle before the channel slot
    output logic                                 o_issue_valid,
    input  logic                                 i_issue_stop,
    output logic          [   CHANNEL_WIDTH-1:0] o_issue_channel,
    output tag_t                                 o_issue_tag,
    output logic          [TAP_OFFSET_WIDTH-1:0] o_issue_tap_offset[NUM_LINES],
    output phase_t                               o_issue_phase     [NUM_LINES],
    output weight_t                              o_issue_weight,
    output logic                                 o_issue_fault,
    // Error event
    output logic                                 o_fault_event
);

  localparam int ACCEPT_LAG = READ_LAG - 2;
  localparam int BACKLOG_DEPTH = 8;
  localparam int SCHEDULE_WIDTH = SAMPLE_INDEX_WIDTH + 2;
  localparam int TAP_POSITION_WIDTH = DELAY_INT_WIDTH + 2;
  localparam int WORD_SHIFT = $clog2(SAMPLES_PER_WORD);
  localparam int BASE_WIDTH = TAP_POSITION_WIDTH - WORD_SHIFT;
  localparam int CHECK_WIDTH = TAP_POSITION_WIDTH + 2;
  localparam int ROW_WIDTH = $clog2(ROWS_PER_CHANNEL);
  localparam int MAX_TAP_OFFSET = WINDOW_SAMPLES - NUM_TAPS;
  localparam logic [SLOT_WIDTH-1:0] LAST_SLOT = SLOT_WIDTH'(CYCLES_PER_PERIOD - 1);
  localparam logic [SLOT_WIDTH-1:0] LAST_READ_SLOT = SLOT_WIDTH'(CHANNELS_PER_SLICE - 1);
  localparam logic signed [SCHEDULE_WIDTH-1:0] SCHEDULE_MAX = {1'b0, {(SCHEDULE_WIDTH - 1) {1'b1}}};

  // Written and overwritten limits, in samples. A word ending at sample
  // n + LATEST_END is the newest one written before the read of sample n.
  localparam int LATEST_END = READ_LAG - 2;
  localparam int WINDOW_END = WINDOW_SAMPLES - 1;
  localparam int OVERWRITE_LIMIT = SAMPLES_PER_WORD * RING_WORDS - (LATEST_END - SAMPLES_PER_WORD + 1);

  // Bank and row of a base word. With x = b + 66 = 64 h + l, x / 3 is
  // 21 h + (h + l) / 3 and 21 h is -h modulo 22, so only 8-bit steps remain.
  // The ring offset keeps x positive for base -1 and changes neither split.
  localparam int SPLIT_WIDTH = BASE_WIDTH - 1;
  localparam int DIGIT_SHIFT = 6;
  localparam int DIGIT_WIDTH = SPLIT_WIDTH - DIGIT_SHIFT;
  localparam int DIGIT_SUM_WIDTH = DIGIT_WIDTH;
  localparam int THIRD_WIDTH = DIGIT_SUM_WIDTH - 1;
  localparam int THIRD_MULTIPLIER = 171;
  localparam int THIRD_SHIFT = 9;
  localparam int THIRD_PRODUCT_WIDTH = DIGIT_SUM_WIDTH + 8;
  localparam int ROW_BIAS = ROWS_PER_CHANNEL * 6;
  localparam int ROW_STEPS = 4;

  typedef enum logic [1:0] {
    ACTION_NONE,
    ACTION_HOLD,
    ACTION_ADVANCE,
    ACTION_FILL
  } action_e;

  typedef logic signed [TAP_POSITION_WIDTH-1:0] position_t;
  typedef logic signed [BASE_WIDTH-1:0] base_t;
  typedef logic [TAP_OFFSET_WIDTH-1:0] tap_offset_t;

  // ==========================================================================
  // Window period
  // ==========================================================================

  // The wake comes with the tick of period w + WAKE_PERIOD, which is the
  // accept period of sample w + WAKE_PERIOD - ACCEPT_LAG.

  logic                             running_r;
  logic signed [SCHEDULE_WIDTH-1:0] accept_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r       <= 1'b0;
      accept_sample_r <= '0;
    end else if (i_wake) begin
      running_r <= 1'b1;
      accept_sample_r <= SCHEDULE_WIDTH'(i_wake_sample) + SCHEDULE_WIDTH'(WAKE_PERIOD - ACCEPT_LAG);
    end else if (i_slot == LAST_SLOT && accept_sample_r != SCHEDULE_MAX) begin
      accept_sample_r <= accept_sample_r + 1'b1;
    end
  end

  // ==========================================================================
  // Request accept
  // ==========================================================================

  logic signed [SCHEDULE_WIDTH-1:0] request_sample;
  logic                             due;
  logic                             late;
  logic                             accept;
  logic                             weighted;

  assign request_sample = SCHEDULE_WIDTH'(i_dly_tag.sample);
  assign weighted = (i_dly_weight != '0);

  always_comb begin
    due = running_r && i_slot <= LAST_READ_SLOT && request_sample == accept_sample_r &&
        i_dly_channel == CHANNEL_WIDTH'(i_slot);
    late = running_r && (request_sample < accept_sample_r ||
        (request_sample == accept_sample_r && SLOT_WIDTH'(i_dly_channel) < i_slot));
  end

  assign o_dly_stop = !(i_rst_n && (due || late));
  assign accept = i_dly_valid && !o_dly_stop;

  // Request fields kept per channel until the issue metadata is formed
  tag_t    request_tag_r   [CHANNELS_PER_SLICE];
  phase_t  request_phase_r [CHANNELS_PER_SLICE] [NUM_LINES];
  weight_t request_weight_r[CHANNELS_PER_SLICE];

  always_ff @(posedge i_clk) begin
    if (accept) begin
      request_tag_r[i_dly_channel]    <= i_dly_tag;
      request_weight_r[i_dly_channel] <= i_dly_weight;
      if (weighted) begin
        request_phase_r[i_dly_channel] <= i_dly_phase;
      end
    end
  end

  // ==========================================================================
  // Stage A: accepted delays
  // ==========================================================================

  logic                              a_valid_r;
  logic                              a_weighted_r;
  logic                              a_late_r;
  logic          [CHANNEL_WIDTH-1:0] a_channel_r;
  sample_index_t                     a_sample_r;
  delay_int_t                        a_int_r      [NUM_LINES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      a_weighted_r <= weighted;
      a_late_r     <= late;
      a_channel_r  <= i_dly_channel;
      if (weighted) begin
        a_sample_r <= i_dly_tag.sample;
        a_int_r    <= i_dly_int;
      end
    end
  end

  // ==========================================================================
  // Stage B: first tap positions
  // ==========================================================================

  // Position of the first tap of line l, counted from sample -c, which is
  // where the channel's word 0 begins.
  logic                             b_valid_r;
  logic                             b_weighted_r;
  logic                             b_late_r;
  logic      [   CHANNEL_WIDTH-1:0] b_channel_r;
  logic      [SAMPLE_INDEX_WIDTH:0] b_sample_channel_r;
  position_t                        b_position_r       [NUM_LINES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      b_weighted_r <= a_weighted_r;
      b_late_r <= a_late_r;
      b_channel_r <= a_channel_r;
      if (a_weighted_r) begin
        b_sample_channel_r <= (SAMPLE_INDEX_WIDTH + 1)'(a_sample_r) + (SAMPLE_INDEX_WIDTH + 1)'(a_channel_r);
        for (int l = 0; l < NUM_LINES; l++) begin
          b_position_r[l] <= position_t'(a_int_r[l]) + position_t'(a_channel_r) - position_t'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Stage C: pairwise minimum
  // ==========================================================================

  logic                             c_valid_r;
  logic                             c_weighted_r;
  logic                             c_late_r;
  logic      [   CHANNEL_WIDTH-1:0] c_channel_r;
  logic      [SAMPLE_INDEX_WIDTH:0] c_sample_channel_r;
  position_t                        c_position_r       [NUM_LINES];
  position_t                        c_low_r            [        2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_weighted_r <= b_weighted_r;
      c_late_r     <= b_late_r;
      c_channel_r  <= b_channel_r;
      if (b_weighted_r) begin
        c_sample_channel_r <= b_sample_channel_r;
        c_position_r <= b_position_r;
        c_low_r[0] <= (b_position_r[1] < b_position_r[0]) ? b_position_r[1] : b_position_r[0];
        c_low_r[1] <= (b_position_r[3] < b_position_r[2]) ? b_position_r[3] : b_position_r[2];
      end
    end
  end

  // ==========================================================================
  // Stage D: window base
  // ==========================================================================

  logic                             d_valid_r;
  logic                             d_weighted_r;
  logic                             d_late_r;
  logic      [   CHANNEL_WIDTH-1:0] d_channel_r;
  logic      [SAMPLE_INDEX_WIDTH:0] d_sample_channel_r;
  position_t                        d_position_r       [NUM_LINES];
  base_t                            d_base_r;
  position_t                        lowest;

  assign lowest = (c_low_r[1] < c_low_r[0]) ? c_low_r[1] : c_low_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      d_weighted_r <= c_weighted_r;
      d_late_r     <= c_late_r;
      d_channel_r  <= c_channel_r;
      if (c_weighted_r) begin
        d_sample_channel_r <= c_sample_channel_r;
        d_position_r       <= c_position_r;
        d_base_r           <= base_t'(lowest >>> WORD_SHIFT);
      end
    end
  end

  // ==========================================================================
  // Stage E: tap offsets and window action
  // ==========================================================================

  base_t     window_base_r [CHANNELS_PER_SLICE];
  logic      window_valid_r[CHANNELS_PER_SLICE];
  position_t tap_position  [         NUM_LINES];
  logic      range_fault;
  action_e   action;
  base_t     current_base;
  logic      current_valid;

  assign current_base  = window_base_r[d_channel_r];
  assign current_valid = window_valid_r[d_channel_r];

  always_comb begin
    range_fault = 1'b0;
    for (int l = 0; l < NUM_LINES; l++) begin
      tap_position[l] = d_position_r[l] - position_t'({d_base_r, {WORD_SHIFT{1'b0}}});
      if (tap_position[l] < 0 || tap_position[l] > position_t'(MAX_TAP_OFFSET)) begin
        range_fault = 1'b1;
      end
    end

    if (!d_weighted_r || d_late_r) begin
      action = ACTION_NONE;
    end else if (current_valid && d_base_r == current_base) begin
      action = ACTION_HOLD;
    end else if (current_valid && d_base_r == current_base + 1'b1) begin
      action = ACTION_ADVANCE;
    end else begin
      action = ACTION_FILL;
    end
  end

  // A late request reads nothing, so the next one refills the window
  for (genvar c = 0; c < CHANNELS_PER_SLICE; c++) begin : g_window_state
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_wake) begin
        window_valid_r[c] <= 1'b0;
      end else if (d_valid_r && d_channel_r == CHANNEL_WIDTH'(c)) begin
        if (d_late_r) begin
          window_valid_r[c] <= 1'b0;
        end else if (action == ACTION_ADVANCE || action == ACTION_FILL) begin
          window_valid_r[c] <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (d_valid_r && d_channel_r == CHANNEL_WIDTH'(c) &&
          (action == ACTION_ADVANCE || action == ACTION_FILL)) begin
        window_base_r[c] <= d_base_r;
      end
    end
  end

  logic                               e_valid_r;
  logic                               e_weighted_r;
  logic                               e_range_fault_r;
  logic                               e_late_r;
  action_e                            e_action_r;
  logic        [   CHANNEL_WIDTH-1:0] e_channel_r;
  logic        [SAMPLE_INDEX_WIDTH:0] e_sample_channel_r;
  base_t                              e_base_r;
  tap_offset_t                        e_tap_offset_r     [NUM_LINES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_valid_r <= 1'b0;
    end else begin
      e_valid_r <= d_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_valid_r) begin
      e_weighted_r <= d_weighted_r;
      e_late_r     <= d_late_r;
      e_action_r   <= action;
      e_channel_r  <= d_channel_r;
      if (d_weighted_r) begin
        e_sample_channel_r <= d_sample_channel_r;
        e_range_fault_r    <= range_fault;
        e_base_r           <= d_base_r;
        for (int l = 0; l < NUM_LINES; l++) begin
          e_tap_offset_r[l] <= tap_offset_t'(tap_position[l]);
        end
      end
    end
  end

  // ==========================================================================
  // Stage F: written and overwritten checks, first split step
  // ==========================================================================

  logic signed [    CHECK_WIDTH-1:0] base_start;
  logic signed [    CHECK_WIDTH-1:0] oldest_start;
  logic signed [    CHECK_WIDTH-1:0] sample_channel;
  logic                              reads;
  logic                              not_written;
  logic                              overwritten;
  logic                              fault;
  logic        [    SPLIT_WIDTH-1:0] split_index;
  logic        [DIGIT_SUM_WIDTH-1:0] digit_sum;

  always_comb begin
    base_start = CHECK_WIDTH'(e_base_r) <<< WORD_SHIFT;
    sample_channel = CHECK_WIDTH'(e_sample_channel_r);
    reads = (e_action_r == ACTION_ADVANCE || e_action_r == ACTION_FILL);

    // The oldest word read is the base at a fill (word 0 when the base is
    // word -1) and the new top word at an advance.
    if (e_action_r == ACTION_FILL) begin
      oldest_start = (e_base_r < 0) ? '0 : base_start;
    end else begin
      oldest_start = base_start + CHECK_WIDTH'((WINDOW_WORDS - 1) * SAMPLES_PER_WORD);
    end

    not_written = base_start + CHECK_WIDTH'(WINDOW_END) > sample_channel + CHECK_WIDTH'(LATEST_END);
    overwritten = oldest_start + CHECK_WIDTH'(OVERWRITE_LIMIT) <= sample_channel;

    fault = e_weighted_r && (e_late_r || e_range_fault_r || (reads && (not_written || overwritten)));

    split_index = SPLIT_WIDTH'(e_base_r) + SPLIT_WIDTH'(RING_WORDS);
    digit_sum = DIGIT_SUM_WIDTH'(split_index >> DIGIT_SHIFT) +
        DIGIT_SUM_WIDTH'(split_index[DIGIT_SHIFT-1:0]);
  end

  logic                              f_valid_r;
  logic                              f_fault_r;
  action_e                           f_action_r;
  logic        [  CHANNEL_WIDTH-1:0] f_channel_r;
  logic                              f_zero_base_r;
  logic        [    DIGIT_WIDTH-1:0] f_high_r;
  logic        [DIGIT_SUM_WIDTH-1:0] f_digit_sum_r;
  tap_offset_t                       f_tap_offset_r[NUM_LINES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_valid_r <= 1'b0;
    end else begin
      f_valid_r <= e_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e_valid_r) begin
      f_fault_r   <= fault;
      f_action_r  <= e_action_r;
      f_channel_r <= e_channel_r;
      if (e_weighted_r) begin
        f_tap_offset_r <= e_tap_offset_r;
      end
      if (reads) begin
        f_zero_base_r <= (e_base_r < 0);
        f_high_r      <= DIGIT_WIDTH'(split_index >> DIGIT_SHIFT);
        f_digit_sum_r <= digit_sum;
      end
    end
  end

  // ==========================================================================
  // Stage G: base bank and row before the wrap
  // ==========================================================================

  logic [THIRD_PRODUCT_WIDTH-1:0] third_product;
  logic [        THIRD_WIDTH-1:0] third;
  logic [         BANK_WIDTH-1:0] bank_remainder;
  logic [        DIGIT_WIDTH-1:0] row_unwrapped;

  always_comb begin
    third_product = THIRD_PRODUCT_WIDTH'(f_digit_sum_r) * THIRD_PRODUCT_WIDTH'(THIRD_MULTIPLIER);
    third = THIRD_WIDTH'(third_product >> THIRD_SHIFT);
    bank_remainder = BANK_WIDTH'(f_digit_sum_r - DIGIT_SUM_WIDTH'(third) * DIGIT_SUM_WIDTH'(NUM_BANKS));
    row_unwrapped = DIGIT_WIDTH'(third) - f_high_r + DIGIT_WIDTH'(ROW_BIAS);
  end

  logic                            g_valid_r;
  logic                            g_fault_r;
  action_e                         g_action_r;
  logic        [CHANNEL_WIDTH-1:0] g_channel_r;
  logic                            g_zero_base_r;
  logic        [   BANK_WIDTH-1:0] g_bank_r;
  logic        [  DIGIT_WIDTH-1:0] g_row_r;
  tap_offset_t                     g_tap_offset_r[NUM_LINES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g_valid_r <= 1'b0;
    end else begin
      g_valid_r <= f_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f_valid_r) begin
      g_fault_r      <= f_fault_r;
      g_action_r     <= f_action_r;
      g_channel_r    <= f_channel_r;
      g_tap_offset_r <= f_tap_offset_r;
      if (f_action_r == ACTION_ADVANCE || f_action_r == ACTION_FILL) begin
        g_zero_base_r <= f_zero_base_r;
        g_bank_r <= bank_remainder;
        g_row_r <= row_unwrapped;
      end
    end
  end

  // ==========================================================================
  // Stage H: base row
  // ==========================================================================

  logic [DIGIT_WIDTH-1:0] row_remainder;

  always_comb begin
    row_remainder = g_row_r;
    for (int step = ROW_STEPS - 1; step >= 0; step--) begin
      if (row_remainder >= DIGIT_WIDTH'(ROWS_PER_CHANNEL << step)) begin
        row_remainder = row_remainder - DIGIT_WIDTH'(ROWS_PER_CHANNEL << step);
      end
    end
  end

  logic                            h_valid_r;
  logic                            h_fault_r;
  action_e                         h_action_r;
  logic        [CHANNEL_WIDTH-1:0] h_channel_r;
  logic                            h_zero_base_r;
  logic        [   BANK_WIDTH-1:0] h_bank_r;
  logic        [    ROW_WIDTH-1:0] h_row_r;
  tap_offset_t                     h_tap_offset_r[NUM_LINES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_valid_r <= 1'b0;
    end else begin
      h_valid_r <= g_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (g_valid_r) begin
      h_fault_r      <= g_fault_r;
      h_action_r     <= g_action_r;
      h_channel_r    <= g_channel_r;
      h_tap_offset_r <= g_tap_offset_r;
      if (g_action_r == ACTION_ADVANCE || g_action_r == ACTION_FILL) begin
        h_zero_base_r <= g_zero_base_r;
        h_bank_r <= g_bank_r;
        h_row_r <= ROW_WIDTH'(row_remainder);
      end
    end
  end

  // ==========================================================================
  // Stage I: bank addresses and issue metadata
  // ==========================================================================

  logic                       read_en_r    [NUM_BANKS];
  logic [BANK_ADDR_WIDTH-1:0] read_addr_r  [NUM_BANKS];
  logic [BANK_ADDR_WIDTH-1:0] channel_rows;
  logic [     BANK_WIDTH-1:0] top_bank;
  logic [      ROW_WIDTH-1:0] next_row;

  assign channel_rows = BANK_ADDR_WIDTH'(h_channel_r) * BANK_ADDR_WIDTH'(ROWS_PER_CHANNEL);
  assign top_bank = (h_bank_r == BANK_WIDTH'(0)) ? BANK_WIDTH'(NUM_BANKS - 1) : h_bank_r - 1'b1;
  assign next_row = (h_row_r == ROW_WIDTH'(ROWS_PER_CHANNEL - 1)) ? '0 : h_row_r + 1'b1;

  // Banks below the base bank hold the words of the next row
  for (genvar j = 0; j < NUM_BANKS; j++) begin : g_read
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_en_r[j] <= 1'b0;
      end else begin
        read_en_r[j] <= h_valid_r &&
            ((h_action_r == ACTION_FILL && !(h_zero_base_r && h_bank_r == BANK_WIDTH'(j))) ||
             (h_action_r == ACTION_ADVANCE && top_bank == BANK_WIDTH'(j)));
      end
    end

    always_ff @(posedge i_clk) begin
      if (h_valid_r && (h_action_r == ACTION_FILL || h_action_r == ACTION_ADVANCE)) begin
        read_addr_r[j] <= channel_rows +
            BANK_ADDR_WIDTH'((BANK_WIDTH'(j) >= h_bank_r) ? h_row_r : next_row);
      end
    end

    assign o_read_en[j]   = read_en_r[j];
    assign o_read_addr[j] = read_addr_r[j];
  end

  // Issue metadata per channel, armed until the channel's issue slot
  tag_t                            meta_tag_r       [CHANNELS_PER_SLICE];
  weight_t                         meta_weight_r    [CHANNELS_PER_SLICE];
  logic                            meta_fault_r     [CHANNELS_PER_SLICE];
  phase_t                          meta_phase_r     [CHANNELS_PER_SLICE] [NUM_LINES];
  tap_offset_t                     meta_tap_offset_r[CHANNELS_PER_SLICE] [NUM_LINES];
  logic                            armed_r          [CHANNELS_PER_SLICE];
  logic        [CHANNEL_WIDTH-1:0] issue_channel;
  logic                            issue_slot;

  always_comb begin
    issue_slot = (i_slot != LAST_READ_SLOT);
    issue_channel = (i_slot == LAST_SLOT) ? '0 : CHANNEL_WIDTH'(i_slot + 1'b1);
  end

  for (genvar c = 0; c < CHANNELS_PER_SLICE; c++) begin : g_meta
    logic write;

    assign write = h_valid_r && h_channel_r == CHANNEL_WIDTH'(c);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        armed_r[c] <= 1'b0;
      end else if (write) begin
        armed_r[c] <= 1'b1;
      end else if (issue_slot && issue_channel == CHANNEL_WIDTH'(c)) begin
        armed_r[c] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (write) begin
        meta_tag_r[c]    <= request_tag_r[c];
        meta_weight_r[c] <= request_weight_r[c];
        meta_fault_r[c]  <= h_fault_r;
        if (request_weight_r[c] != '0) begin
          meta_phase_r[c]      <= request_phase_r[c];
          meta_tap_offset_r[c] <= h_tap_offset_r;
        end
      end
    end
  end

  // ==========================================================================
  // Issue backlog
  // ==========================================================================

  // A due issue that meets a held engine stage waits in the backlog and
  // leaves late, so it is a fault when weighted. A due issue that finds the
  // backlog full is lost and reported as a fault of its own.
  typedef struct packed {
    logic [CHANNEL_WIDTH-1:0]    channel;
    tag_t                        tag;
    tap_offset_t [NUM_LINES-1:0] tap_offset;
    phase_t [NUM_LINES-1:0]      phase;
    weight_t                     weight;
    logic                        fault;
  } issue_t;

  localparam int ISSUE_WIDTH = $bits(issue_t);
  localparam int BACKLOG_COUNT_WIDTH = $clog2(BACKLOG_DEPTH + 1);

  issue_t                           due_issue;
  issue_t                           backlog_head;
  issue_t                           next_issue;
  logic                             issue_due;
  logic                             direct;
  logic                             backlog_request;
  logic                             backlog_push;
  logic                             backlog_pop;
  logic                             backlog_full;
  logic                             backlog_empty;
  logic                             overflow;
  logic                             next_fault;
  logic   [BACKLOG_COUNT_WIDTH-1:0] backlog_count;

  always_comb begin
    due_issue.channel = issue_channel;
    due_issue.tag     = meta_tag_r[issue_channel];
    due_issue.weight  = meta_weight_r[issue_channel];
    due_issue.fault   = meta_fault_r[issue_channel];
    for (int l = 0; l < NUM_LINES; l++) begin
      due_issue.tap_offset[l] = meta_tap_offset_r[issue_channel][l];
      due_issue.phase[l]      = meta_phase_r[issue_channel][l];
    end
  end

  assign issue_due = issue_slot && armed_r[issue_channel];
  assign direct = issue_due && backlog_empty && !i_issue_stop;
  assign backlog_request = issue_due && !direct;
  assign backlog_push = backlog_request && !backlog_full;
  assign overflow = backlog_request && backlog_full;
  assign backlog_pop = !backlog_empty && !i_issue_stop;

  gmb_sync_fifo #(
      .DEPTH(BACKLOG_DEPTH),
      .WIDTH(ISSUE_WIDTH)
  ) u_backlog (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (backlog_push),
      .i_wdata(due_issue),
      .i_pop  (backlog_pop),
      .o_rdata(backlog_head),
      .o_full (backlog_full),
      .o_empty(backlog_empty),
      .o_count(backlog_count)
  );

  assign next_issue = backlog_pop ? backlog_head : due_issue;
  assign next_fault = next_issue.fault || (backlog_pop && next_issue.weight != '0);

  // A full backlog can lose a due issue in the cycle in which a faulted
  // issue leaves it, so a second event of a cycle is sent one cycle later.
  logic       fault_event_r;
  logic       deferred_r;
  logic [1:0] event_total;

  assign event_total = 2'(deferred_r) + 2'((direct || backlog_pop) && next_fault) + 2'(overflow);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_event_r <= 1'b0;
      deferred_r    <= 1'b0;
    end else begin
      fault_event_r <= (event_total != '0);
      deferred_r    <= (event_total > 2'd1);
    end
  end

  assign o_issue_valid = direct || backlog_pop;
  assign o_issue_channel = next_issue.channel;
  assign o_issue_tag = next_issue.tag;
  assign o_issue_weight = next_issue.weight;
  assign o_issue_fault = next_fault;
  assign o_fault_event = fault_event_r;

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_issue_line
    assign o_issue_tap_offset[l] = next_issue.tap_offset[l];
    assign o_issue_phase[l]      = next_issue.phase[l];
  end

  // ==========================================================================
  // Stage J: window load after the read
  // ==========================================================================

  // The read fields travel beside the bank enables for one cycle and are
  // presented with the read data in the cycle after the read.
  logic                     i_load_r;
  logic                     i_fill_r;
  logic [CHANNEL_WIDTH-1:0] i_channel_r;
  logic [   BANK_WIDTH-1:0] i_bank_r;
  logic                     i_zero_base_r;
  logic                     j_valid_r;
  logic                     j_fill_r;
  logic [CHANNEL_WIDTH-1:0] j_channel_r;
  logic [   BANK_WIDTH-1:0] j_bank_r;
  logic                     j_zero_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i_load_r  <= 1'b0;
      j_valid_r <= 1'b0;
    end else begin
      i_load_r  <= h_valid_r && (h_action_r == ACTION_FILL || h_action_r == ACTION_ADVANCE);
      j_valid_r <= i_load_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (h_valid_r && (h_action_r == ACTION_FILL || h_action_r == ACTION_ADVANCE)) begin
      i_fill_r      <= (h_action_r == ACTION_FILL);
      i_channel_r   <= h_channel_r;
      i_bank_r      <= h_bank_r;
      i_zero_base_r <= h_zero_base_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_r) begin
      j_fill_r      <= i_fill_r;
      j_channel_r   <= i_channel_r;
      j_bank_r      <= i_bank_r;
      j_zero_base_r <= i_zero_base_r;
    end
  end

  assign o_load_valid = j_valid_r;
  assign o_load_channel = j_channel_r;
  assign o_load_fill = j_fill_r;
  assign o_load_bank = j_bank_r;
  assign o_load_zero_base = j_zero_base_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic any_read;

  always_comb begin
    any_read = 1'b0;
    for (int j = 0; j < NUM_BANKS; j++) begin
      any_read = any_read || read_en_r[j];
    end
  end

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dly_valid && o_dly_stop |=> i_dly_valid && $stable(
      i_dly_tag
  ) && $stable(
      i_dly_channel
  ));

  c_late_request :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept && late);

  a_read_in_channel_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      any_read |-> i_load_r && i_slot == SLOT_WIDTH'(i_channel_r));

  // The split registers load only for reads
  a_read_address_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      h_valid_r && (h_action_r == ACTION_ADVANCE || h_action_r == ACTION_FILL) |->
      h_row_r < ROW_WIDTH'(ROWS_PER_CHANNEL) && h_bank_r < BANK_WIDTH'(NUM_BANKS));

  a_issue_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_stop |-> !o_issue_valid);

  c_backlog_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) backlog_push);

  c_backlog_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) overflow);

  a_no_third_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_total < 2'd3);

  a_backlog_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      backlog_count <= BACKLOG_COUNT_WIDTH'(BACKLOG_DEPTH));

  a_metadata_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      h_valid_r |-> !armed_r[h_channel_r] ||
      (issue_slot && issue_channel == h_channel_r));
`endif

endmodule
