// ============================================================================
// gmb_read_address.sv  Window action, read checks and bank addresses
// ============================================================================

module gmb_read_address
  import gmb_pkg::*;
#(
    localparam int CHANNEL_WIDTH      = $clog2(CHANNELS_PER_SLICE),
    localparam int BANK_WIDTH         = $clog2(NUM_BANKS),
    localparam int TAP_POSITION_WIDTH = DELAY_INT_WIDTH + 2,
    localparam int BASE_WIDTH         = TAP_POSITION_WIDTH - $clog2(SAMPLES_PER_WORD)
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic          [SLOT_WIDTH-1:0] i_slot,
    input logic                           i_wake,
    input sample_index_t                  i_resume_sample,

    // Window base of each request
    input logic                                 i_valid,
    input logic                                 i_weighted,
    input logic                                 i_late,
    input logic        [     CHANNEL_WIDTH-1:0] i_channel,
    input logic        [  SAMPLE_INDEX_WIDTH:0] i_sample_channel,
    input logic signed [TAP_POSITION_WIDTH-1:0] i_position      [NUM_LINES],
    input logic signed [        BASE_WIDTH-1:0] i_base,

    // Bank reads
    output logic                       o_read_en  [NUM_BANKS],
    output logic [BANK_ADDR_WIDTH-1:0] o_read_addr[NUM_BANKS],

    // Window load, in the cycle after the read
    output logic                     o_load_valid,
    output logic [CHANNEL_WIDTH-1:0] o_load_channel,
    output logic                     o_load_fill,
    output logic [   BANK_WIDTH-1:0] o_load_bank,
    output logic                     o_load_zero_base,

    // Tap offsets and fault of each channel sample, one cycle before the read
    output logic                        o_meta_valid,
    output logic [   CHANNEL_WIDTH-1:0] o_meta_channel,
    output logic                        o_meta_fault,
    output logic [TAP_OFFSET_WIDTH-1:0] o_meta_tap_offset[NUM_LINES]
);

  localparam int WORD_SHIFT = $clog2(SAMPLES_PER_WORD);
  localparam int CHECK_WIDTH = TAP_POSITION_WIDTH + 2;
  localparam int ROW_WIDTH = $clog2(ROWS_PER_CHANNEL);
  localparam int MAX_TAP_OFFSET = WINDOW_SAMPLES - NUM_TAPS;

  // Written and overwritten limits, in samples. A word ending at sample
  // n + LATEST_END is the newest one written before the read of sample n.
  localparam int LATEST_END = READ_LAG - 2;
  localparam int WINDOW_END = WINDOW_SAMPLES - 1;
  localparam int OVERWRITE_LIMIT = SAMPLES_PER_WORD * RING_WORDS - (LATEST_END - SAMPLES_PER_WORD + 1);

  typedef enum logic [1:0] {
    ACTION_NONE,
    ACTION_HOLD,
    ACTION_ADVANCE,
    ACTION_FILL
  } action_e;

  typedef logic signed [TAP_POSITION_WIDTH-1:0] position_t;
  typedef logic signed [BASE_WIDTH-1:0] base_t;
  typedef logic [TAP_OFFSET_WIDTH-1:0] tap_offset_t;

  // The split takes the base modulo 2^14, and its ring offset then carries
  // base -1 to word 65, the same bank and row.
  if (BASE_WIDTH - 1 > PLACE_WORD_WIDTH) begin : g_bad_split
    $error("gmb_read_address: the base word does not fit the bank and row split");
  end

  // ==========================================================================
  // Resume point of the window
  // ==========================================================================

  sample_index_t                        resume_r;
  logic                                 resume_on_r;
  logic          [SAMPLE_INDEX_WIDTH:0] resume_channel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resume_r    <= '0;
      resume_on_r <= 1'b0;
    end else if (i_wake) begin
      resume_r    <= i_resume_sample;
      resume_on_r <= (i_resume_sample != '0);
    end
  end

  assign resume_channel = (SAMPLE_INDEX_WIDTH + 1)'(resume_r) + (SAMPLE_INDEX_WIDTH + 1)'(i_channel);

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

  assign current_base  = window_base_r[i_channel];
  assign current_valid = window_valid_r[i_channel];

  always_comb begin
    range_fault = 1'b0;
    for (int l = 0; l < NUM_LINES; l++) begin
      tap_position[l] = i_position[l] - position_t'({i_base, {WORD_SHIFT{1'b0}}});
      if (tap_position[l] < 0 || tap_position[l] > position_t'(MAX_TAP_OFFSET)) begin
        range_fault = 1'b1;
      end
    end

    if (!i_weighted || i_late) begin
      action = ACTION_NONE;
    end else if (current_valid && i_base == current_base) begin
      action = ACTION_HOLD;
    end else if (current_valid && i_base == current_base + 1'b1) begin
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
      end else if (i_valid && i_channel == CHANNEL_WIDTH'(c)) begin
        if (i_late) begin
          window_valid_r[c] <= 1'b0;
        end else if (action == ACTION_ADVANCE || action == ACTION_FILL) begin
          window_valid_r[c] <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_valid && i_channel == CHANNEL_WIDTH'(c) &&
          (action == ACTION_ADVANCE || action == ACTION_FILL)) begin
        window_base_r[c] <= i_base;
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
  logic        [SAMPLE_INDEX_WIDTH:0] e_resume_channel_r;
  base_t                              e_base_r;
  tap_offset_t                        e_tap_offset_r     [NUM_LINES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_valid_r <= 1'b0;
    end else begin
      e_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      e_weighted_r <= i_weighted;
      e_late_r     <= i_late;
      e_action_r   <= action;
      e_channel_r  <= i_channel;
      if (i_weighted) begin
        e_sample_channel_r <= i_sample_channel;
        e_resume_channel_r <= resume_channel;
        e_range_fault_r    <= range_fault;
        e_base_r           <= i_base;
        for (int l = 0; l < NUM_LINES; l++) begin
          e_tap_offset_r[l] <= tap_offset_t'(tap_position[l]);
        end
      end
    end
  end

  // ==========================================================================
  // Stage F: written, resume and overwritten checks, first split step
  // ==========================================================================

  logic signed [CHECK_WIDTH-1:0] base_start;
  logic signed [CHECK_WIDTH-1:0] oldest_start;
  logic signed [CHECK_WIDTH-1:0] sample_channel;
  logic                          reads;
  logic                          not_written;
  logic                          before_resume;
  logic                          overwritten;
  logic                          fault;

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

    // Word k starts at sample 8 k - c, so it lies before R when 8 k < R + c
    before_resume = resume_on_r && oldest_start < CHECK_WIDTH'(e_resume_channel_r);

    fault = e_weighted_r && (e_late_r || e_range_fault_r ||
        (reads && (not_written || before_resume || overwritten)));
  end

  logic                             f_valid_r;
  logic                             f_fault_r;
  action_e                          f_action_r;
  logic         [CHANNEL_WIDTH-1:0] f_channel_r;
  logic                             f_zero_base_r;
  word_digits_t                     f_digits_r;
  tap_offset_t                      f_tap_offset_r[NUM_LINES];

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
        f_digits_r    <= word_digits(PLACE_WORD_WIDTH'(e_base_r));
      end
    end
  end

  // ==========================================================================
  // Stage G: base bank and row before the wrap
  // ==========================================================================

  logic                            g_valid_r;
  logic                            g_fault_r;
  action_e                         g_action_r;
  logic        [CHANNEL_WIDTH-1:0] g_channel_r;
  logic                            g_zero_base_r;
  word_place_t                     g_place_r;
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
        g_place_r     <= word_place(f_digits_r);
      end
    end
  end

  // ==========================================================================
  // Stage H: base row
  // ==========================================================================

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
        h_bank_r      <= g_place_r.bank;
        h_row_r       <= wrap_row(g_place_r.row);
      end
    end
  end

  // ==========================================================================
  // Stage I: bank addresses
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

  assign o_load_valid      = j_valid_r;
  assign o_load_channel    = j_channel_r;
  assign o_load_fill       = j_fill_r;
  assign o_load_bank       = j_bank_r;
  assign o_load_zero_base  = j_zero_base_r;

  assign o_meta_valid      = h_valid_r;
  assign o_meta_channel    = h_channel_r;
  assign o_meta_fault      = h_fault_r;
  assign o_meta_tap_offset = h_tap_offset_r;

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

  a_read_in_channel_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      any_read |-> i_load_r && i_slot == SLOT_WIDTH'(i_channel_r));

  // The split registers load only for reads
  a_read_address_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      h_valid_r && (h_action_r == ACTION_ADVANCE || h_action_r == ACTION_FILL) |->
      h_row_r < ROW_WIDTH'(ROWS_PER_CHANNEL) && h_bank_r < BANK_WIDTH'(NUM_BANKS));
`endif

endmodule
