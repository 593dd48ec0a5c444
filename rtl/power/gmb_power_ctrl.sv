// ============================================================================
// gmb_power_ctrl.sv  Slice wake schedule and clock-gate enables
// ============================================================================

module gmb_power_ctrl
  import gmb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 128,
    localparam int NUM_SLICES   = NUM_CHANNELS / CHANNELS_PER_SLICE
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Time base and window
    input  logic                                i_tick,
    input  logic          [     SLOT_WIDTH-1:0] i_slot,
    input  logic          [   PERIOD_WIDTH-1:0] i_period,
    input  logic                                i_window_start,
    input  window_id_t                          i_window_id,
    input  logic                                i_recording,
    input  logic                                i_beat_valid,
    // Record and bank at the deadline
    input  logic                                i_record_valid,
    input  logic          [  FNUMBER_WIDTH-1:0] i_fnumber,
    input  logic                                i_skip,
    input  sample_index_t                       i_length,
    input  logic          [    PITCH_WIDTH-1:0] i_pitch,
    input  logic          [   NUM_CHANNELS-1:0] i_dead,
    input  logic          [LINE_MODE_WIDTH-1:0] i_line_mode,
    // Slice accumulator handover
    input  logic          [     NUM_SLICES-1:0] i_acc_valid,
    input  logic          [     NUM_SLICES-1:0] i_acc_stop,
    input  logic          [     NUM_SLICES-1:0] i_acc_last,
    // Slice clocks and wake
    output logic          [     NUM_SLICES-1:0] o_record_en,
    output logic          [     NUM_SLICES-1:0] o_compute_en,
    output logic          [     MAX_GROUPS-1:1] o_group_en     [NUM_SLICES],
    output logic          [     NUM_SLICES-1:0] o_wake,
    output window_id_t                          o_wake_window,
    output sample_index_t                       o_wake_sample  [NUM_SLICES],
    output logic                                o_wake_valid,
    output sample_index_t                       o_resume_sample[NUM_SLICES],
    output logic          [     NUM_SLICES-1:0] o_resume,
    output logic          [     NUM_SLICES-1:0] o_abandon,
    output window_id_t                          o_abandon_id
);

  // Two slices per pass keep the publish inside the two periods after the
  // record, where one multiplier over sixteen slices would not.
  localparam int LANES = 2;
  localparam int PASSES = NUM_SLICES / LANES;
  localparam int PASS_WIDTH = (PASSES > 1) ? $clog2(PASSES) : 1;
  localparam int SLICE_WIDTH = $clog2(NUM_SLICES);
  localparam int ELEMENT_WIDTH = 7;
  localparam int LOW_WIDTH = 4;
  localparam int HIGH_WIDTH = ELEMENT_WIDTH - LOW_WIDTH;
  localparam int SCALE_WIDTH = FNUMBER_WIDTH + PITCH_WIDTH;
  localparam int PRODUCT_WIDTH = SCALE_WIDTH + ELEMENT_WIDTH;
  localparam int APERTURE_SHIFT = 8;
  localparam int FIRST_WIDTH = PRODUCT_WIDTH - APERTURE_SHIFT + 1;
  localparam int FLOOR_SHIFT = $clog2(FOUR_LINE_APERTURE_DEPTH);
  localparam int FLOOR_WAKE = FOUR_LINE_APERTURE_DEPTH - WAKE_LEAD;
  localparam int OPEN_WIDTH = 2;
  localparam int TAIL_LIMIT = 2 * CYCLES_PER_PERIOD;
  localparam int TAIL_WIDTH = $clog2(TAIL_LIMIT + 1);
  localparam int PUBLISH_LATENCY = PASSES + 5;
  localparam int PUBLISH_LIMIT = CYCLES_PER_PERIOD + 7;
  localparam int WAKE_CHECK_LATENCY = 2 * CYCLES_PER_PERIOD - 2;
  localparam logic [SLOT_WIDTH-1:0] LAST_SLOT = SLOT_WIDTH'(CYCLES_PER_PERIOD - 1);

  typedef logic [ELEMENT_WIDTH-1:0] element_t;
  typedef logic [SLICE_WIDTH-1:0] slice_index_t;
  typedef logic [MAX_GROUPS-1:1] group_mask_t;

  function automatic group_mask_t line_groups(logic [LINE_MODE_WIDTH-1:0] mode);
    case (mode)
      LINE_MODE_WIDTH'(LINE_MODE_8):  return group_mask_t'(1);
      LINE_MODE_WIDTH'(LINE_MODE_16): return '1;
      default:                        return '0;
    endcase
  endfunction

  if (NUM_SLICES % 2 != 0 || NUM_SLICES % LANES != 0) begin : g_bad_slices
    $error("gmb_power_ctrl: the slice count must be even");
  end

  if (NUM_CHANNELS > 2 ** ELEMENT_WIDTH) begin : g_bad_channels
    $error("gmb_power_ctrl: element indexes wider than ELEMENT_WIDTH");
  end

  // The floor test looks only at the quotient bits above FLOOR_SHIFT
  if (2 ** FLOOR_SHIFT != FOUR_LINE_APERTURE_DEPTH || FLOOR_WAKE <= 0) begin : g_bad_floor
    $error("gmb_power_ctrl: the four-line depth must be a power of two above WAKE_LEAD");
  end

  if (PUBLISH_LATENCY + 1 > WAKE_CHECK_LATENCY) begin : g_bad_latency
    $error("gmb_power_ctrl: the wake samples would be published after the first wake check");
  end

  // The record comes in slot 1 of period 240 and the stop decision needs
  // the samples by slot 7 of period 241.
  if (1 + PUBLISH_LATENCY > PUBLISH_LIMIT) begin : g_bad_publish
    $error("gmb_power_ctrl: the wake samples would be published after slot 7 of period 241");
  end

  // ==========================================================================
  // Product sequencing
  // ==========================================================================

  logic                            run_r;
  logic          [ PASS_WIDTH-1:0] pass_r;
  logic          [SCALE_WIDTH-1:0] scale_r;
  logic                            skip_r;
  sample_index_t                   length_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= 1'b0;
      pass_r <= '0;
    end else if (i_record_valid) begin
      run_r  <= 1'b1;
      pass_r <= '0;
    end else if (run_r) begin
      run_r  <= (pass_r != PASS_WIDTH'(PASSES - 1));
      pass_r <= pass_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_record_valid) begin
      scale_r  <= SCALE_WIDTH'(i_fnumber) * SCALE_WIDTH'(i_pitch);
      skip_r   <= i_skip;
      length_r <= i_length;
    end
  end

  // Line groups 1 to 3 that the window clocks, and its depth floor
  group_mask_t record_groups_r;
  logic        four_line;
  logic        four_line_r;
  logic        floor_past_end_r;
  logic        closed;

  assign four_line = (i_line_mode == LINE_MODE_WIDTH'(LINE_MODE_4));

  always_ff @(posedge i_clk) begin
    if (i_record_valid) begin
      record_groups_r  <= line_groups(i_line_mode);
      four_line_r      <= four_line;
      floor_past_end_r <= four_line && i_length <= sample_index_t'(FOUR_LINE_APERTURE_DEPTH);
    end
  end

  // No slice of the window wakes
  assign closed = skip_r || floor_past_end_r;

  // ==========================================================================
  // Nearest live channel
  // ==========================================================================

  // The live channel closest to the array centre has the smallest |X_g| and
  // so the first nonzero weight of its slice.
  logic         element_valid_r;
  element_t     element_r       [LANES];
  logic         all_dead_r      [LANES];
  slice_index_t element_slice_r [LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_nearest
    slice_index_t                           slice_index;
    logic         [ CHANNELS_PER_SLICE-1:0] slice_dead;
    logic         [CHANNEL_INDEX_WIDTH-1:0] nearest;
    logic                                   lower_half;
    logic         [        ELEMENT_WIDTH:0] doubled;
    element_t                               element;

    assign slice_index = slice_index_t'(pass_r) * slice_index_t'(LANES) + slice_index_t'(lane);
    assign slice_dead  = i_dead[CHANNELS_PER_SLICE*slice_index+:CHANNELS_PER_SLICE];
    assign lower_half  = (slice_index < slice_index_t'(NUM_SLICES / 2));

    // Highest live channel below the centre, lowest above it
    always_comb begin
      nearest = '0;
      if (lower_half) begin
        for (int c = 0; c < CHANNELS_PER_SLICE; c++) begin
          if (!slice_dead[c]) begin
            nearest = CHANNEL_INDEX_WIDTH'(c);
          end
        end
      end else begin
        for (int c = CHANNELS_PER_SLICE - 1; c >= 0; c--) begin
          if (!slice_dead[c]) begin
            nearest = CHANNEL_INDEX_WIDTH'(c);
          end
        end
      end
    end

    // |2 g - N + 1| with g = 8 k + c
    assign doubled = (ELEMENT_WIDTH + 1)'({slice_index, nearest}) << 1;

    always_comb begin
      if (lower_half) begin
        element = element_t'((ELEMENT_WIDTH + 1)'(NUM_CHANNELS - 1) - doubled);
      end else begin
        element = element_t'(doubled - (ELEMENT_WIDTH + 1)'(NUM_CHANNELS - 1));
      end
    end

    always_ff @(posedge i_clk) begin
      if (run_r) begin
        element_r[lane]       <= element;
        all_dead_r[lane]      <= &slice_dead;
        element_slice_r[lane] <= slice_index;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      element_valid_r <= 1'b0;
    end else begin
      element_valid_r <= run_r;
    end
  end

  // ==========================================================================
  // Aperture product
  // ==========================================================================

  // The element is split at bit LOW_WIDTH, and the two partial products are
  // registered and summed in the next cycle. A full multiplier in one cycle
  // leaves too little setup margin at 360 MHz.
  logic                                      partial_valid_r;
  logic         [ SCALE_WIDTH+LOW_WIDTH-1:0] low_partial_r   [LANES];
  logic         [SCALE_WIDTH+HIGH_WIDTH-1:0] high_partial_r  [LANES];
  logic                                      partial_dead_r  [LANES];
  slice_index_t                              partial_slice_r [LANES];
  logic                                      product_valid_r;
  logic         [         PRODUCT_WIDTH-1:0] product_r       [LANES];
  logic                                      product_dead_r  [LANES];
  slice_index_t                              product_slice_r [LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      partial_valid_r <= 1'b0;
      product_valid_r <= 1'b0;
    end else begin
      partial_valid_r <= element_valid_r;
      product_valid_r <= partial_valid_r;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_product
    logic [ LOW_WIDTH-1:0] element_low;
    logic [HIGH_WIDTH-1:0] element_high;

    assign element_low  = element_r[lane][LOW_WIDTH-1:0];
    assign element_high = element_r[lane][ELEMENT_WIDTH-1:LOW_WIDTH];

    // Partial products
    always_ff @(posedge i_clk) begin
      if (element_valid_r) begin
        low_partial_r[lane]   <= (SCALE_WIDTH + LOW_WIDTH)'(element_low) *
            (SCALE_WIDTH + LOW_WIDTH)'(scale_r);
        high_partial_r[lane]  <= (SCALE_WIDTH + HIGH_WIDTH)'(element_high) *
            (SCALE_WIDTH + HIGH_WIDTH)'(scale_r);
        partial_dead_r[lane] <= all_dead_r[lane];
        partial_slice_r[lane] <= element_slice_r[lane];
      end
    end

    // Sum
    always_ff @(posedge i_clk) begin
      if (partial_valid_r) begin
        product_r[lane] <= PRODUCT_WIDTH'(low_partial_r[lane]) +
            (PRODUCT_WIDTH'(high_partial_r[lane]) << LOW_WIDTH);
        product_dead_r[lane] <= partial_dead_r[lane];
        product_slice_r[lane] <= partial_slice_r[lane];
      end
    end
  end

  // ==========================================================================
  // Wake samples
  // ==========================================================================

  // f_k = floor(A / 256) + 1 and w_k = max(f_k - WAKE_LEAD, 0). The resume
  // point R_k = w_k - RECORD_LEAD of a slice with w_k >= RESUME_WAKE is taken
  // from the quotient, beside f_k and not after it.
  //
  // A four-line bank raises f_k to FOUR_LINE_APERTURE_DEPTH. The floor is found from
  // the quotient bits above FLOOR_SHIFT, and its end test from the length at
  // the deadline, so neither waits for the adder.
  sample_index_t staged_r       [NUM_SLICES];
  sample_index_t staged_resume_r[NUM_SLICES];
  logic          publish_r;
  sample_index_t lane_wake      [     LANES];
  sample_index_t lane_resume    [     LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_wake
    logic [FIRST_WIDTH-1:0] quotient;
    logic [FIRST_WIDTH-1:0] first;
    logic                   shallow;
    logic                   never;
    logic                   late_wake;

    assign quotient  = FIRST_WIDTH'(product_r[lane] >> APERTURE_SHIFT);
    assign first     = quotient + 1'b1;
    assign shallow   = four_line_r && quotient[FIRST_WIDTH-1:FLOOR_SHIFT] == '0;
    assign never     = product_dead_r[lane] || closed || first >= FIRST_WIDTH'(length_r);
    assign late_wake = quotient >= FIRST_WIDTH'(RESUME_WAKE + WAKE_LEAD - 1);

    always_comb begin
      if (never || !late_wake) begin
        lane_resume[lane] = '0;
      end else begin
        lane_resume[lane] = sample_index_t'(quotient - FIRST_WIDTH'(RECORD_LEAD + WAKE_LEAD - 1));
      end
    end

    always_comb begin
      if (never) begin
        lane_wake[lane] = NEVER_WAKE;
      end else if (shallow) begin
        lane_wake[lane] = sample_index_t'(FLOOR_WAKE);
      end else if (first > FIRST_WIDTH'(WAKE_LEAD)) begin
        lane_wake[lane] = sample_index_t'(first - FIRST_WIDTH'(WAKE_LEAD));
      end else begin
        lane_wake[lane] = '0;
      end
    end
  end

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_stage
    always_ff @(posedge i_clk) begin
      if (product_valid_r && product_slice_r[k%LANES] == slice_index_t'(k)) begin
        staged_r[k]        <= lane_wake[k%LANES];
        staged_resume_r[k] <= lane_resume[k%LANES];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      publish_r <= 1'b0;
    end else begin
      publish_r <= product_valid_r && product_slice_r[LANES-1] == slice_index_t'(NUM_SLICES - 1);
    end
  end

  // Published samples hold until the next window's publish
  sample_index_t wake_sample_r  [NUM_SLICES];
  sample_index_t resume_sample_r[NUM_SLICES];
  window_id_t    record_window_r;
  window_id_t    wake_window_r;
  group_mask_t   groups_r;

  always_ff @(posedge i_clk) begin
    if (i_record_valid) begin
      record_window_r <= i_window_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_SLICES; k++) begin
        wake_sample_r[k]   <= NEVER_WAKE;
        resume_sample_r[k] <= '0;
      end
      wake_window_r <= '0;
      groups_r      <= '0;
    end else if (publish_r) begin
      for (int k = 0; k < NUM_SLICES; k++) begin
        wake_sample_r[k]   <= staged_r[k];
        resume_sample_r[k] <= staged_resume_r[k];
      end
      wake_window_r <= record_window_r;
      groups_r      <= record_groups_r;
    end
  end

  logic wake_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_valid_r <= 1'b0;
    end else begin
      wake_valid_r <= publish_r;
    end
  end

  // ==========================================================================
  // Wake timing
  // ==========================================================================

  // wake_index_r is the current period minus WAKE_PERIOD - 1, the sample
  // whose wake falls on the next tick. Below period 241 it wraps past every
  // 15-bit sample index, so no compare matches there.
  logic [PERIOD_WIDTH-1:0] wake_index_r;
  logic                    wake_check;
  logic [  NUM_SLICES-1:0] pending_r;
  logic [  NUM_SLICES-1:0] wake_nxt;

  always_ff @(posedge i_clk) begin
    if (i_tick && i_recording) begin
      wake_index_r <= i_period - PERIOD_WIDTH'(WAKE_PERIOD - 1);
    end
  end

  assign wake_check = (i_slot == LAST_SLOT);

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_wake_check
    assign wake_nxt[k] = pending_r[k] && wake_check &&
        wake_index_r == PERIOD_WIDTH'(wake_sample_r[k]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (wake_valid_r) begin
          pending_r[k] <= (wake_sample_r[k] != NEVER_WAKE);
        end else if (wake_nxt[k]) begin
          pending_r[k] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Compute clock enables
  // ==========================================================================

  // A slice counts the windows it has woken for and not yet drained. A
  // window still open at the next publish is abandoned there, before the
  // next wake, so the count never passes one.
  logic [OPEN_WIDTH-1:0] open_r       [NUM_SLICES];
  logic [OPEN_WIDTH-1:0] open_nxt     [NUM_SLICES];
  logic [NUM_SLICES-1:0] handover;
  logic [NUM_SLICES-1:0] abandon;
  logic [NUM_SLICES-1:0] wake_r;
  logic [NUM_SLICES-1:0] compute_en_r;

  assign handover = i_acc_valid & ~i_acc_stop & i_acc_last;

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_abandon
    assign abandon[k] = publish_r && open_r[k] != '0;
  end

  always_comb begin
    for (int k = 0; k < NUM_SLICES; k++) begin
      open_nxt[k] = open_r[k];
      if (abandon[k]) begin
        open_nxt[k] = '0;
      end else if (wake_nxt[k] && !handover[k]) begin
        open_nxt[k] = open_r[k] + 1'b1;
      end else if (handover[k] && !wake_nxt[k]) begin
        open_nxt[k] = open_r[k] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_SLICES; k++) begin
        open_r[k] <= '0;
      end
      wake_r       <= '0;
      compute_en_r <= '0;
    end else begin
      for (int k = 0; k < NUM_SLICES; k++) begin
        open_r[k]       <= open_nxt[k];
        compute_en_r[k] <= (open_nxt[k] != '0);
      end
      wake_r <= wake_nxt;
    end
  end

  // ==========================================================================
  // Recording clock enables
  // ==========================================================================

  // The enable outlasts recording until the first beat after it falls, so
  // the ingress lane registers the end of recording and closes its window
  // before its clock stops. Two periods bound the tail when a realignment
  // drops that beat.
  logic [TAIL_WIDTH-1:0] tail_left_r;
  logic                  tail;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_left_r <= '0;
    end else if (i_recording) begin
      tail_left_r <= TAIL_WIDTH'(TAIL_LIMIT);
    end else if (tail_left_r != '0) begin
      tail_left_r <= i_beat_valid ? '0 : tail_left_r - 1'b1;
    end
  end

  assign tail = (tail_left_r != '0);

  // The samples held before the current window's publish are the previous
  // window's or the reset values, so a stop is decided only on samples
  // published in this window.
  logic published_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_window_start) begin
      published_r <= 1'b0;
    end else if (wake_valid_r) begin
      published_r <= 1'b1;
    end
  end

  // The period after the current one, for the resume compare in slot 8
  logic [PERIOD_WIDTH-1:0] next_period_r;

  always_ff @(posedge i_clk) begin
    if (i_tick && i_recording) begin
      next_period_r <= i_period + 1'b1;
    end
  end

  // Slices that never wake, and slices with a resume point, stop recording
  // from the tick of period WAKE_PERIOD. Their lanes are idle in that cycle,
  // because words are written in slot 8.
  logic                  stop_slot;
  logic                  stop_check;
  logic [NUM_SLICES-1:0] pause;
  logic [NUM_SLICES-1:0] late;
  logic [NUM_SLICES-1:0] resume_nxt;
  logic [NUM_SLICES-1:0] asleep_r;
  logic [NUM_SLICES-1:0] resume_pending_r;
  logic [NUM_SLICES-1:0] resume_r;
  logic [NUM_SLICES-1:0] record_en;

  assign stop_slot  = i_recording && wake_check && i_period == PERIOD_WIDTH'(WAKE_PERIOD - 1);
  assign stop_check = published_r && stop_slot;

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_resume_check
    assign late[k] = (resume_sample_r[k] != '0);
    assign pause[k] = late[k] || wake_sample_r[k] == NEVER_WAKE;
    assign resume_nxt[k] = resume_pending_r[k] && wake_check &&
        next_period_r == PERIOD_WIDTH'(resume_sample_r[k]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asleep_r         <= '0;
      resume_pending_r <= '0;
      resume_r         <= '0;
    end else begin
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (!i_recording || resume_nxt[k]) begin
          asleep_r[k] <= 1'b0;
        end else if (stop_check && pause[k]) begin
          asleep_r[k] <= 1'b1;
        end

        if (resume_nxt[k]) begin
          resume_pending_r[k] <= 1'b0;
        end else if (stop_check && late[k]) begin
          resume_pending_r[k] <= 1'b1;
        end
      end
      resume_r <= resume_nxt;
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_SLICES; k++) begin
      record_en[k] = i_recording ? !asleep_r[k] : tail;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_record_en  = record_en;
  assign o_compute_en = compute_en_r;

  // Every window open in a slice is closed by the publish that changes the
  // group mask, so the mask is always that of the window being clocked
  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_group_en
    assign o_group_en[k] = {(MAX_GROUPS - 1) {compute_en_r[k]}} & groups_r;
  end
  assign o_wake          = wake_r;
  assign o_wake_window   = wake_window_r;
  assign o_wake_sample   = wake_sample_r;
  assign o_wake_valid    = wake_valid_r;
  assign o_resume_sample = resume_sample_r;
  assign o_resume        = resume_r;

  // The open window is the one published last, whose identifier still
  // stands in the publish cycle
  assign o_abandon       = abandon;
  assign o_abandon_id    = wake_window_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_publish_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_valid |-> ##PUBLISH_LATENCY o_wake_valid);

  a_record_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_valid |-> !run_r && !element_valid_r && !partial_valid_r && !product_valid_r &&
      !publish_r);

  a_wake_valid_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wake_valid |=> !o_wake_valid);

  a_published_by_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_slot |-> published_r);

  a_woken_before_next_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_start |-> pending_r == '0);

  // Groups 2 and 3 run only with group 1
  a_group_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      groups_r == '0 || groups_r == group_mask_t'(1) || groups_r == '1);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_checks
    a_four_line_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        product_valid_r && four_line_r |-> lane_wake[lane] >= sample_index_t'(FLOOR_WAKE));
  end

  a_no_resume_at_window_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_start |-> resume_pending_r == '0);

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_slice_checks
    a_wake_at_tick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wake[k] |-> i_tick && o_compute_en[k]);

    a_wake_at_sample :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wake[k] |-> i_period == PERIOD_WIDTH'(o_wake_sample[k]) + PERIOD_WIDTH'(WAKE_PERIOD));

    a_one_window_at_most :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        open_r[k] <= OPEN_WIDTH'(1) && !(open_r[k] != '0 && wake_nxt[k]));

    a_abandon_before_wake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) abandon[k] |-> !wake_nxt[k] && !i_acc_valid[k]);

    a_handover_while_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) handover[k] |-> open_r[k] != '0);

    a_resume_before_wake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(asleep_r[k] && wake_nxt[k]));

    a_resume_at_tick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_resume[k] |-> i_tick && o_record_en[k] && i_recording &&
        i_period == PERIOD_WIDTH'(o_resume_sample[k]));

    a_resume_after_stop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_resume[k] |-> o_resume_sample[k] > sample_index_t'(WAKE_PERIOD));

    a_valid_while_clocked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid[k] |-> o_compute_en[k]);

    a_group_with_compute :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_group_en[k] != '0 |-> o_compute_en[k] && open_r[k] != '0);

    // The groups of a window hold while the slice computes for it
    a_groups_stable_while_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r[k] != '0 |=> $stable(
        groups_r
    ) || $past(
        abandon[k]
    ));
  end
`endif

endmodule
