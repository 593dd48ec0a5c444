// ============================================================================
// gmb_group_windows.sv  Group windows and read turns of 8 and 16 lines
// ============================================================================

module gmb_group_windows
  import gmb_pkg::*;
#(
    parameter  int MAX_LINES          = 2 * NUM_LINES,
    localparam int NUM_GROUPS         = MAX_LINES / LINES_PER_GROUP,
    localparam int CHANNEL_WIDTH      = $clog2(CHANNELS_PER_SLICE),
    localparam int TAP_POSITION_WIDTH = DELAY_INT_WIDTH + 2,
    localparam int BASE_WIDTH         = TAP_POSITION_WIDTH - $clog2(SAMPLES_PER_WORD)
) (
    input  logic                                i_compute_clk,
    input  logic          [     MAX_GROUPS-1:1] i_group_clk,
    input  logic                                i_rst_n,
    input  logic          [     SLOT_WIDTH-1:0] i_slot,
    input  logic                                i_wake,
    input  logic          [LINE_MODE_WIDTH-1:0] i_line_mode,
    input  sample_index_t                       i_resume_sample,
    output logic                                o_multi,

    // Weight of each accepted request
    input logic i_accept,
    input logic i_weighted,

    // Group bases of each request
    input logic                                 i_valid,
    input logic                                 i_active,
    input logic                                 i_late,
    input logic        [     CHANNEL_WIDTH-1:0] i_channel,
    input logic        [  SAMPLE_INDEX_WIDTH:0] i_sample_channel,
    input logic signed [TAP_POSITION_WIDTH-1:0] i_position      [ MAX_LINES],
    input logic signed [        BASE_WIDTH-1:0] i_base          [NUM_GROUPS],

    // Bank reads of the turn group
    output logic                        o_read_en   [NUM_BANKS],
    output logic  [BANK_ADDR_WIDTH-1:0] o_read_addr [NUM_BANKS],
    input  word_t                       i_bank_rdata[NUM_BANKS],

    // Tap offsets and fault of each channel sample, one cycle before the read
    output logic                        o_meta_valid,
    output logic [   CHANNEL_WIDTH-1:0] o_meta_channel,
    output logic                        o_meta_fault,
    output logic [TAP_OFFSET_WIDTH-1:0] o_meta_tap_offset[MAX_LINES],

    // Positions 0 to 2 of every group window of one channel
    input  logic    [CHANNEL_WIDTH-1:0] i_window_channel,
    output window_t                     o_window        [NUM_GROUPS]
);

  localparam int WORD_SHIFT = $clog2(SAMPLES_PER_WORD);
  localparam int BANK_WIDTH = $clog2(NUM_BANKS);
  localparam int ROW_WIDTH = $clog2(ROWS_PER_CHANNEL);
  localparam int CHECK_WIDTH = TAP_POSITION_WIDTH + 2;
  localparam int HELD_WIDTH = $clog2(GROUP_WINDOW_WORDS + 1);
  localparam int COUNT_WIDTH = $clog2(WINDOW_WORDS + 1);
  localparam int WORD_POSITION_WIDTH = $clog2(GROUP_WINDOW_WORDS);
  localparam int GROUP_INDEX_WIDTH = $clog2(MAX_GROUPS);
  localparam int MAX_TAP_OFFSET = WINDOW_SAMPLES - NUM_TAPS;
  localparam int TURN_OFFSET = (READ_LAG - 1) % MAX_GROUPS;
  localparam int LATEST_END = READ_LAG - 2;
  localparam int WINDOW_END = SAMPLES_PER_WORD - 1;
  localparam int OVERWRITE_LIMIT = SAMPLES_PER_WORD * RING_WORDS - (LATEST_END - SAMPLES_PER_WORD + 1);

  typedef logic signed [TAP_POSITION_WIDTH-1:0] position_t;
  typedef logic signed [BASE_WIDTH-1:0] base_t;
  typedef logic [TAP_OFFSET_WIDTH-1:0] tap_offset_t;
  typedef logic [HELD_WIDTH-1:0] held_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [BANK_WIDTH-1:0] bank_t;
  typedef word_t [GROUP_WINDOW_WORDS-1:0] group_words_t;

  // Groups 0 and 1 run on the clock of group 1, which only 8- and 16-line
  // windows enable, so a four-line bank leaves this path without an edge.
  logic group_clk[NUM_GROUPS];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group_clk
    assign group_clk[g] = i_group_clk[(g==0)?1 : g];
  end

  logic clk;

  assign clk = i_group_clk[1];

  if (NUM_GROUPS < MAX_GROUPS) begin : g_unused_clocks
    logic unused;

    assign unused = ^i_group_clk[MAX_GROUPS-1:NUM_GROUPS];
  end

  // ==========================================================================
  // Group count
  // ==========================================================================

  logic [GROUP_INDEX_WIDTH-1:0] turn_mask_r;
  logic                         multi_r;

  always_ff @(posedge i_compute_clk) begin
    if (!i_rst_n) begin
      multi_r     <= 1'b0;
      turn_mask_r <= '0;
    end else if (i_wake) begin
      multi_r <= (i_line_mode != LINE_MODE_WIDTH'(LINE_MODE_4));
      turn_mask_r <= (i_line_mode == LINE_MODE_WIDTH'(LINE_MODE_16)) ? GROUP_INDEX_WIDTH'(3) :
          GROUP_INDEX_WIDTH'(1);
    end
  end

  assign o_multi = multi_r;

  logic group_on[NUM_GROUPS];

  assign group_on[0] = multi_r;

  for (genvar g = 1; g < NUM_GROUPS; g++) begin : g_group_on
    assign group_on[g] = multi_r && GROUP_INDEX_WIDTH'(g) <= turn_mask_r;
  end

  // ==========================================================================
  // Resume point and request weight
  // ==========================================================================

  sample_index_t resume_r;
  logic          resume_on_r;
  logic          weighted_r  [4];

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      resume_r    <= '0;
      resume_on_r <= 1'b0;
    end else if (i_wake) begin
      resume_r    <= i_resume_sample;
      resume_on_r <= (i_resume_sample != '0);
    end
  end

  // The bases arrive four cycles after the accept
  always_ff @(posedge clk) begin
    weighted_r[0] <= i_accept && i_weighted;
    for (int k = 1; k < 4; k++) begin
      weighted_r[k] <= weighted_r[k-1];
    end
  end

  // ==========================================================================
  // Stage E: steps 1 to 3, turn and tap offsets
  // ==========================================================================

  // State of the channel's windows, one block per group clock
  logic                              tracking    [NUM_GROUPS];
  base_t                             base        [NUM_GROUPS];
  held_t                             held        [NUM_GROUPS];
  base_t                             low         [NUM_GROUPS];

  logic                              track       [NUM_GROUPS];
  logic                              refill      [NUM_GROUPS];
  logic                              advance     [NUM_GROUPS];
  logic                              zero_base   [NUM_GROUPS];
  held_t                             held_step   [NUM_GROUPS];
  base_t                             low_step    [NUM_GROUPS];
  logic                              range_fault [NUM_GROUPS];
  position_t                         tap_position[ MAX_LINES];
  logic      [GROUP_INDEX_WIDTH-1:0] turn;
  logic                              any_track;

  always_comb begin
    any_track = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      track[g]     = group_on[g] && !i_late && (tracking[g] || i_active);
      zero_base[g] = (i_base[g] == base_t'(-1));
      refill[g]    = !tracking[g] || !(i_base[g] == base[g] || i_base[g] == base[g] + 1'b1);
      advance[g]   = !refill[g] && i_base[g] == base[g] + 1'b1;
      any_track    = any_track || track[g];

      if (refill[g]) begin
        held_step[g] = zero_base[g] ? held_t'(1) : '0;
        low_step[g]  = zero_base[g] ? '0 : i_base[g];
      end else if (advance[g]) begin
        held_step[g] = (held[g] == '0) ? '0 : held[g] - 1'b1;
        low_step[g]  = (held[g] == '0) ? i_base[g] : low[g];
      end else begin
        held_step[g] = held[g];
        low_step[g]  = low[g];
      end
    end

    for (int l = 0; l < MAX_LINES; l++) begin
      tap_position[l] = i_position[l] - position_t'({i_base[l/LINES_PER_GROUP], {WORD_SHIFT{1'b0}}});
    end

    for (int g = 0; g < NUM_GROUPS; g++) begin
      range_fault[g] = 1'b0;
      for (int j = 0; j < LINES_PER_GROUP; j++) begin
        if (tap_position[LINES_PER_GROUP*g+j] < 0 ||
            tap_position[LINES_PER_GROUP*g+j] > position_t'(MAX_TAP_OFFSET)) begin
          range_fault[g] = 1'b1;
        end
      end
    end

    // Request of sample n reads in period n + 271
    turn = (GROUP_INDEX_WIDTH'(i_sample_channel) - GROUP_INDEX_WIDTH'(i_channel) +
            GROUP_INDEX_WIDTH'(TURN_OFFSET)) & turn_mask_r;
  end

  // Step 4 starts at the lowest missing word of the turn group
  base_t turn_low;
  held_t turn_held;

  always_comb begin
    turn_low  = low_step[0];
    turn_held = held_step[0];
    for (int g = 1; g < NUM_GROUPS; g++) begin
      if (turn == GROUP_INDEX_WIDTH'(g)) begin
        turn_low  = low_step[g];
        turn_held = held_step[g];
      end
    end
  end

  logic                               e_valid_r;
  logic                               e_weighted_r;
  logic                               e_late_r;
  logic                               e_track_any_r;
  logic        [   CHANNEL_WIDTH-1:0] e_channel_r;
  logic        [SAMPLE_INDEX_WIDTH:0] e_sample_channel_r;
  logic        [SAMPLE_INDEX_WIDTH:0] e_resume_channel_r;
  base_t                              e_first_r;
  count_t                             e_limit_r;
  logic                               e_track_r          [NUM_GROUPS];
  logic                               e_refill_r         [NUM_GROUPS];
  logic                               e_advance_r        [NUM_GROUPS];
  logic                               e_range_fault_r    [NUM_GROUPS];
  held_t                              e_held_r           [NUM_GROUPS];
  base_t                              e_low_r            [NUM_GROUPS];
  tap_offset_t                        e_tap_offset_r     [ MAX_LINES];

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      e_valid_r <= 1'b0;
    end else begin
      e_valid_r <= i_valid && multi_r;
    end
  end

  always_ff @(posedge clk) begin
    if (i_valid) begin
      e_weighted_r <= weighted_r[3];
      e_late_r <= i_late;
      e_track_any_r <= any_track;
      e_channel_r <= i_channel;
      e_sample_channel_r <= i_sample_channel;
      e_resume_channel_r <= (SAMPLE_INDEX_WIDTH + 1)'(resume_r) + (SAMPLE_INDEX_WIDTH + 1)'(i_channel);
      e_first_r <= turn_low;
      case (turn_held)
        held_t'(0), held_t'(1): e_limit_r <= count_t'(3);
        held_t'(2): e_limit_r <= count_t'(2);
        held_t'(3): e_limit_r <= count_t'(1);
        default: e_limit_r <= '0;
      endcase
      for (int g = 0; g < NUM_GROUPS; g++) begin
        e_track_r[g]       <= track[g];
        e_refill_r[g]      <= refill[g];
        e_advance_r[g]     <= advance[g];
        e_range_fault_r[g] <= range_fault[g];
        e_held_r[g]        <= held_step[g];
        e_low_r[g]         <= low_step[g];
      end
      for (int l = 0; l < MAX_LINES; l++) begin
        e_tap_offset_r[l] <= tap_offset_t'(tap_position[l]);
      end
    end
  end

  // ==========================================================================
  // Stage F: readable words and lowest missing words
  // ==========================================================================

  logic signed [CHECK_WIDTH-1:0] sample_channel;
  logic signed [CHECK_WIDTH-1:0] word_start     [WINDOW_WORDS];
  logic                          readable       [WINDOW_WORDS];
  base_t                         distance       [  NUM_GROUPS];

  assign sample_channel = CHECK_WIDTH'(e_sample_channel_r);

  always_comb begin
    for (int j = 0; j < WINDOW_WORDS; j++) begin
      word_start[j] = (CHECK_WIDTH'(e_first_r) <<< WORD_SHIFT) + CHECK_WIDTH'(SAMPLES_PER_WORD * j);
      readable[j] = !(word_start[j] + CHECK_WIDTH'(WINDOW_END) > sample_channel + CHECK_WIDTH'(LATEST_END)) &&
          !(word_start[j] + CHECK_WIDTH'(OVERWRITE_LIMIT) <= sample_channel) &&
          !(resume_on_r && word_start[j] < CHECK_WIDTH'(e_resume_channel_r));
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      distance[g] = e_low_r[g] - e_first_r;
    end
  end

  logic                                   f_valid_r;
  logic                                   f_weighted_r;
  logic                                   f_late_r;
  logic                                   f_track_any_r;
  logic         [      CHANNEL_WIDTH-1:0] f_channel_r;
  count_t                                 f_limit_r;
  word_digits_t                           f_digits_r;
  logic                                   f_readable_r   [WINDOW_WORDS];
  logic                                   f_near_r       [  NUM_GROUPS];
  logic         [WORD_POSITION_WIDTH-1:0] f_distance_r   [  NUM_GROUPS];
  logic                                   f_track_r      [  NUM_GROUPS];
  logic                                   f_refill_r     [  NUM_GROUPS];
  logic                                   f_advance_r    [  NUM_GROUPS];
  logic                                   f_range_fault_r[  NUM_GROUPS];
  held_t                                  f_held_r       [  NUM_GROUPS];
  base_t                                  f_low_r        [  NUM_GROUPS];
  tap_offset_t                            f_tap_offset_r [   MAX_LINES];

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      f_valid_r <= 1'b0;
    end else begin
      f_valid_r <= e_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (e_valid_r) begin
      f_weighted_r   <= e_weighted_r;
      f_late_r       <= e_late_r;
      f_track_any_r  <= e_track_any_r;
      f_channel_r    <= e_channel_r;
      f_limit_r      <= e_limit_r;
      f_digits_r     <= word_digits(PLACE_WORD_WIDTH'(e_first_r));
      f_readable_r   <= readable;
      f_tap_offset_r <= e_tap_offset_r;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        f_near_r[g]        <= distance[g] >= 0 && distance[g] < base_t'(WINDOW_WORDS);
        f_distance_r[g]    <= WORD_POSITION_WIDTH'(distance[g]);
        f_track_r[g]       <= e_track_r[g];
        f_refill_r[g]      <= e_refill_r[g];
        f_advance_r[g]     <= e_advance_r[g];
        f_range_fault_r[g] <= e_range_fault_r[g];
        f_held_r[g]        <= e_held_r[g];
        f_low_r[g]         <= e_low_r[g];
      end
    end
  end

  // ==========================================================================
  // Stage G: read count, step 5 and fault
  // ==========================================================================

  count_t                count;
  logic   [HELD_WIDTH:0] top      [NUM_GROUPS];
  logic                  take     [NUM_GROUPS];
  held_t                 held_take[NUM_GROUPS];
  logic                  fault;

  always_comb begin
    if (!f_track_any_r || f_late_r || f_limit_r == '0 || !f_readable_r[0]) begin
      count = '0;
    end else if (f_limit_r == count_t'(1) || !f_readable_r[1]) begin
      count = count_t'(1);
    end else if (f_limit_r == count_t'(2) || !f_readable_r[2]) begin
      count = count_t'(2);
    end else begin
      count = count_t'(3);
    end

    fault = f_weighted_r && f_late_r;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      take[g] = f_track_r[g] && f_near_r[g] && COUNT_WIDTH'(f_distance_r[g]) < count;
      top[g] = (HELD_WIDTH + 1)'(f_held_r[g]) + (HELD_WIDTH + 1)'(count) -
          (HELD_WIDTH + 1)'(f_distance_r[g]);
      if (!take[g]) begin
        held_take[g] = f_held_r[g];
      end else if (top[g] > (HELD_WIDTH + 1)'(GROUP_WINDOW_WORDS)) begin
        held_take[g] = held_t'(GROUP_WINDOW_WORDS);
      end else begin
        held_take[g] = held_t'(top[g]);
      end
      if (f_weighted_r && group_on[g] && (f_range_fault_r[g] || held_take[g] < held_t'(WINDOW_WORDS))) begin
        fault = 1'b1;
      end
    end
  end

  // Word of each position, counted from the first word read
  logic                            g_valid_r;
  logic                            g_fault_r;
  logic        [CHANNEL_WIDTH-1:0] g_channel_r;
  count_t                          g_count_r;
  word_place_t                     g_place_r;
  logic                            g_refill_r    [NUM_GROUPS];
  logic                            g_advance_r   [NUM_GROUPS];
  logic                            g_write_r     [NUM_GROUPS] [GROUP_WINDOW_WORDS];
  logic        [   BANK_WIDTH-1:0] g_word_r      [NUM_GROUPS] [GROUP_WINDOW_WORDS];
  tap_offset_t                     g_tap_offset_r[ MAX_LINES];

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      g_valid_r <= 1'b0;
    end else begin
      g_valid_r <= f_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (f_valid_r) begin
      g_fault_r      <= fault;
      g_channel_r    <= f_channel_r;
      g_count_r      <= count;
      g_place_r      <= word_place(f_digits_r);
      g_tap_offset_r <= f_tap_offset_r;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        g_refill_r[g]  <= f_refill_r[g] && f_track_r[g];
        g_advance_r[g] <= f_advance_r[g] && f_track_r[g];
        for (int p = 0; p < GROUP_WINDOW_WORDS; p++) begin
          g_write_r[g][p] <= take[g] && held_t'(p) >= f_held_r[g] && held_t'(p) < held_take[g];
          g_word_r[g][p]  <= BANK_WIDTH'(WORD_POSITION_WIDTH'(p) - WORD_POSITION_WIDTH'(f_held_r[g]) + f_distance_r[g]);
        end
      end
    end
  end

  // ==========================================================================
  // Stage H: row of the first word read
  // ==========================================================================

  logic                            h_valid_r;
  logic                            h_fault_r;
  logic        [CHANNEL_WIDTH-1:0] h_channel_r;
  count_t                          h_count_r;
  bank_t                           h_bank_r;
  logic        [    ROW_WIDTH-1:0] h_row_r;
  logic                            h_refill_r    [NUM_GROUPS];
  logic                            h_advance_r   [NUM_GROUPS];
  logic                            h_write_r     [NUM_GROUPS] [GROUP_WINDOW_WORDS];
  bank_t                           h_bank_sel_r  [NUM_GROUPS] [GROUP_WINDOW_WORDS];
  tap_offset_t                     h_tap_offset_r[ MAX_LINES];

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      h_valid_r <= 1'b0;
    end else begin
      h_valid_r <= g_valid_r;
    end
  end

  logic [BANK_WIDTH:0] bank_sum[NUM_GROUPS][GROUP_WINDOW_WORDS];

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int p = 0; p < GROUP_WINDOW_WORDS; p++) begin
        bank_sum[g][p] = (BANK_WIDTH + 1)'(g_place_r.bank) + (BANK_WIDTH + 1)'(g_word_r[g][p]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (g_valid_r) begin
      h_fault_r      <= g_fault_r;
      h_channel_r    <= g_channel_r;
      h_count_r      <= g_count_r;
      h_bank_r       <= g_place_r.bank;
      h_row_r        <= wrap_row(g_place_r.row);
      h_tap_offset_r <= g_tap_offset_r;
      h_refill_r     <= g_refill_r;
      h_advance_r    <= g_advance_r;
      h_write_r      <= g_write_r;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int p = 0; p < GROUP_WINDOW_WORDS; p++) begin
          h_bank_sel_r[g][p] <= bank_sum[g][p] >= (BANK_WIDTH + 1)'(NUM_BANKS) ?
              BANK_WIDTH'(bank_sum[g][p] - (BANK_WIDTH + 1)'(NUM_BANKS)) : BANK_WIDTH'(bank_sum[g][p]);
        end
      end
    end
  end

  // ==========================================================================
  // Stage I: bank reads
  // ==========================================================================

  logic                       read_en_r    [NUM_BANKS];
  logic [BANK_ADDR_WIDTH-1:0] read_addr_r  [NUM_BANKS];
  logic [BANK_ADDR_WIDTH-1:0] channel_rows;
  logic [      ROW_WIDTH-1:0] next_row;

  assign channel_rows = BANK_ADDR_WIDTH'(h_channel_r) * BANK_ADDR_WIDTH'(ROWS_PER_CHANNEL);
  assign next_row = (h_row_r == ROW_WIDTH'(ROWS_PER_CHANNEL - 1)) ? '0 : h_row_r + 1'b1;

  // Word s + k sits in bank (s + k) mod 3, a row up when it wraps
  for (genvar j = 0; j < NUM_BANKS; j++) begin : g_read
    count_t step;

    assign step = (bank_t'(j) >= h_bank_r) ? count_t'(bank_t'(j) - h_bank_r) :
        count_t'(bank_t'(j) + bank_t'(NUM_BANKS) - h_bank_r);

    always_ff @(posedge clk) begin
      if (!i_rst_n) begin
        read_en_r[j] <= 1'b0;
      end else begin
        read_en_r[j] <= h_valid_r && step < h_count_r;
      end
    end

    always_ff @(posedge clk) begin
      if (h_valid_r && step < h_count_r) begin
        read_addr_r[j] <= channel_rows +
            BANK_ADDR_WIDTH'((bank_t'(j) >= h_bank_r) ? h_row_r : next_row);
      end
    end

    assign o_read_en[j]   = read_en_r[j] && multi_r;
    assign o_read_addr[j] = read_addr_r[j];
  end

  logic                      i_valid_r;
  logic  [CHANNEL_WIDTH-1:0] i_channel_r;
  logic                      i_refill_r  [NUM_GROUPS];
  logic                      i_advance_r [NUM_GROUPS];
  logic                      i_write_r   [NUM_GROUPS] [GROUP_WINDOW_WORDS];
  bank_t                     i_bank_sel_r[NUM_GROUPS] [GROUP_WINDOW_WORDS];

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      i_valid_r <= 1'b0;
    end else begin
      i_valid_r <= h_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (h_valid_r) begin
      i_channel_r  <= h_channel_r;
      i_refill_r   <= h_refill_r;
      i_advance_r  <= h_advance_r;
      i_write_r    <= h_write_r;
      i_bank_sel_r <= h_bank_sel_r;
    end
  end

  // Read data arrive in the cycle after the read
  logic                      j_valid_r;
  logic  [CHANNEL_WIDTH-1:0] j_channel_r;
  logic                      j_refill_r  [NUM_GROUPS];
  logic                      j_advance_r [NUM_GROUPS];
  logic                      j_write_r   [NUM_GROUPS] [GROUP_WINDOW_WORDS];
  bank_t                     j_bank_sel_r[NUM_GROUPS] [GROUP_WINDOW_WORDS];

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      j_valid_r <= 1'b0;
    end else begin
      j_valid_r <= i_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (i_valid_r) begin
      j_channel_r  <= i_channel_r;
      j_refill_r   <= i_refill_r;
      j_advance_r  <= i_advance_r;
      j_write_r    <= i_write_r;
      j_bank_sel_r <= i_bank_sel_r;
    end
  end

  // ==========================================================================
  // Window state
  // ==========================================================================

  // Tracking and base change at stage E, and a late request ends the
  // tracking of every window of its channel.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_state
    logic         tracking_r[CHANNELS_PER_SLICE];
    base_t        base_r    [CHANNELS_PER_SLICE];
    base_t        low_r     [CHANNELS_PER_SLICE];
    held_t        held_r    [CHANNELS_PER_SLICE];
    group_words_t words_r   [CHANNELS_PER_SLICE];

    always_ff @(posedge group_clk[g]) begin
      if (!i_rst_n || i_wake) begin
        for (int c = 0; c < CHANNELS_PER_SLICE; c++) begin
          tracking_r[c] <= 1'b0;
        end
      end else if (i_valid && group_on[g]) begin
        tracking_r[i_channel] <= track[g];
      end
    end

    always_ff @(posedge group_clk[g]) begin
      if (i_valid && track[g]) begin
        base_r[i_channel] <= i_base[g];
      end
    end

    // Held count and lowest missing word after step 5
    always_ff @(posedge group_clk[g]) begin
      if (!i_rst_n || i_wake) begin
        for (int c = 0; c < CHANNELS_PER_SLICE; c++) begin
          held_r[c] <= '0;
        end
      end else if (f_valid_r && f_track_r[g]) begin
        held_r[f_channel_r] <= held_take[g];
      end
    end

    always_ff @(posedge group_clk[g]) begin
      if (f_valid_r && f_track_r[g]) begin
        low_r[f_channel_r] <= f_low_r[g] + base_t'(held_take[g]) - base_t'(f_held_r[g]);
      end
    end

    // Words enter after the read, behind the advance or refill
    always_ff @(posedge group_clk[g]) begin
      if (j_valid_r) begin
        for (int p = 0; p < GROUP_WINDOW_WORDS; p++) begin
          if (j_write_r[g][p]) begin
            words_r[j_channel_r][p] <= i_bank_rdata[j_bank_sel_r[g][p]];
          end else if (j_refill_r[g]) begin
            words_r[j_channel_r][p] <= '0;
          end else if (j_advance_r[g] && p < GROUP_WINDOW_WORDS - 1) begin
            words_r[j_channel_r][p] <= words_r[j_channel_r][p+1];
          end
        end
      end
    end

    assign tracking[g] = tracking_r[i_channel];
    assign base[g]     = base_r[i_channel];
    assign held[g]     = held_r[i_channel];
    assign low[g]      = low_r[i_channel];
    assign o_window[g] = words_r[i_window_channel][WINDOW_WORDS-1:0];

`ifndef SYNTHESIS
    for (genvar c = 0; c < CHANNELS_PER_SLICE; c++) begin : g_held_checks
      a_held_count :
      assert property (@(posedge group_clk[g]) disable iff (!i_rst_n)
          held_r[c] <= held_t'(GROUP_WINDOW_WORDS));
    end
`endif
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_meta_valid      = h_valid_r;
  assign o_meta_channel    = h_channel_r;
  assign o_meta_fault      = h_fault_r;
  assign o_meta_tap_offset = h_tap_offset_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Turn of the previous request of each channel
  logic [GROUP_INDEX_WIDTH-1:0] last_turn_r  [CHANNELS_PER_SLICE];
  logic [ SAMPLE_INDEX_WIDTH:0] last_sample_r[CHANNELS_PER_SLICE];
  logic                         last_valid_r [CHANNELS_PER_SLICE];

  always_ff @(posedge clk) begin
    if (!i_rst_n || i_wake) begin
      for (int c = 0; c < CHANNELS_PER_SLICE; c++) begin
        last_valid_r[c] <= 1'b0;
      end
    end else if (i_valid && i_active) begin
      last_valid_r[i_channel]  <= 1'b1;
      last_turn_r[i_channel]   <= turn;
      last_sample_r[i_channel] <= i_sample_channel;
    end
  end

  // Successive samples of a channel take successive groups
  a_turn_group :
  assert property (@(posedge clk) disable iff (!i_rst_n)
      i_valid && i_active && multi_r && last_valid_r[i_channel] &&
      i_sample_channel == last_sample_r[i_channel] + 1'b1 |->
      turn == ((last_turn_r[i_channel] + 1'b1) & turn_mask_r));

  a_turn_in_line_mode :
  assert property (@(posedge clk) disable iff (!i_rst_n)
      i_valid && multi_r |-> (turn & ~turn_mask_r) == '0);

  for (genvar j = 0; j < NUM_BANKS; j++) begin : g_read_checks
    a_one_read_per_bank_per_slot :
    assert property (@(posedge clk) disable iff (!i_rst_n)
        read_en_r[j] |-> i_valid_r && i_slot == SLOT_WIDTH'(i_channel_r));
  end

  a_read_count :
  assert property (@(posedge clk) disable iff (!i_rst_n)
      f_valid_r |-> count <= f_limit_r && (count == '0 || f_readable_r[0]));

`endif

endmodule
