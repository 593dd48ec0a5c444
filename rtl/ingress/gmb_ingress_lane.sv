// ============================================================================
// gmb_ingress_lane.sv  Remap, offset removal and skewed word packing
// ============================================================================

module gmb_ingress_lane
  import gmb_pkg::*;
#(
    parameter  int SLICE_INDEX      = 0,
    localparam int CHANNEL_WIDTH    = $clog2(CHANNELS_PER_SLICE),
    localparam int WORD_INDEX_WIDTH = 12
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Captured beat of the stream
    input  logic                                 i_beat_valid,
    input  logic          [  AFE_DATA_WIDTH-1:0] i_beat,
    input  logic                                 i_missing,
    // Window
    input  logic                                 i_window_start,
    input  logic                                 i_recording,
    input  logic                                 i_resume,
    input  sample_index_t                        i_resume_sample,
    // Channel configuration of the bound bank
    input  logic          [     REMAP_WIDTH-1:0] i_remap        [CHANNELS_PER_SLICE],
    input  logic signed   [    SAMPLE_WIDTH-1:0] i_offset       [CHANNELS_PER_SLICE],
    input  logic                                 i_dead         [CHANNELS_PER_SLICE],
    // Completed word, in slot 8
    output logic                                 o_word_valid,
    output logic          [   CHANNEL_WIDTH-1:0] o_word_channel,
    output logic          [WORD_INDEX_WIDTH-1:0] o_word_index,
    output word_t                                o_word
);

  localparam int WORD_POSITION_WIDTH = $clog2(SAMPLES_PER_WORD);
  localparam int STORED_SAMPLES = SAMPLES_PER_WORD - 1;
  localparam logic [WORD_POSITION_WIDTH-1:0] LAST_POSITION = WORD_POSITION_WIDTH'(SAMPLES_PER_WORD - 1);
  localparam int RAW_WIDTH = SAMPLE_WIDTH + 1;
  localparam logic signed [RAW_WIDTH-1:0] SAMPLE_MAX = RAW_WIDTH'(2 ** (SAMPLE_WIDTH - 1) - 1);
  localparam logic signed [RAW_WIDTH-1:0] SAMPLE_MIN = RAW_WIDTH'(-(2 ** (SAMPLE_WIDTH - 1)));

  // The beat arrives in slot 1, so the word is ready this many cycles after
  // the correction stage to meet the write in slot 8.
  localparam int WRITE_DELAY = WRITE_SLOT - 3;
  localparam int WRITE_DELAY_WIDTH = $clog2(WRITE_DELAY + 1);

  // Words completed in the first seven periods after a resume still hold
  // samples from before the pause and are not written.
  localparam int RESUME_SKIP = SAMPLES_PER_WORD - 1;
  localparam int RESUME_SKIP_WIDTH = $clog2(RESUME_SKIP + 1);

  if (SLICE_INDEX < 0) begin : g_bad_index
    $error("gmb_ingress_lane: SLICE_INDEX must not be negative");
  end

  // ==========================================================================
  // Window and sample count
  // ==========================================================================

  logic          recording_r;
  logic          open_r;
  logic          take;
  sample_index_t sample_r;

  assign take = i_beat_valid && open_r && recording_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recording_r <= 1'b0;
      open_r      <= 1'b0;
      sample_r    <= '0;
    end else begin
      recording_r <= i_recording;
      if (i_window_start) begin
        open_r   <= 1'b1;
        sample_r <= '0;
      end else if (i_resume) begin
        sample_r <= i_resume_sample;
      end else if (i_beat_valid && open_r) begin
        open_r   <= recording_r;
        sample_r <= sample_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Lane select
  // ==========================================================================

  logic          select_valid_r;
  logic          select_missing_r;
  sample_index_t select_sample_r;
  sample_t       raw_r            [CHANNELS_PER_SLICE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r <= 1'b0;
    end else begin
      select_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      select_missing_r <= i_missing;
      select_sample_r  <= sample_r;
    end
  end

  for (genvar c = 0; c < CHANNELS_PER_SLICE; c++) begin : g_select
    always_ff @(posedge i_clk) begin
      if (take && !i_dead[c]) begin
        raw_r[c] <= i_beat[CONTAINER_WIDTH*i_remap[c]+:SAMPLE_WIDTH];
      end
    end
  end

  // ==========================================================================
  // Offset removal and packing
  // ==========================================================================

  logic    [WORD_POSITION_WIDTH-1:0] sample_phase;
  logic    [      CHANNEL_WIDTH-1:0] done_channel;
  logic                              first_word;
  logic    [  RESUME_SKIP_WIDTH-1:0] skip_left_r;
  sample_t                           corrected    [CHANNELS_PER_SLICE];
  sample_t                           stored_r     [CHANNELS_PER_SLICE] [STORED_SAMPLES];
  word_t                             word_nxt;
  logic                              word_ready;

  assign sample_phase = select_sample_r[WORD_POSITION_WIDTH-1:0];
  assign done_channel = LAST_POSITION - sample_phase;
  assign first_word   = (select_sample_r < sample_index_t'(SAMPLES_PER_WORD));

  for (genvar c = 0; c < CHANNELS_PER_SLICE; c++) begin : g_pack
    logic signed [          RAW_WIDTH-1:0] difference;
    logic        [WORD_POSITION_WIDTH-1:0] position;

    assign difference = RAW_WIDTH'(raw_r[c]) - RAW_WIDTH'(i_offset[c]);
    assign position   = sample_phase + WORD_POSITION_WIDTH'(c);

    always_comb begin
      if (select_missing_r) begin
        corrected[c] = '0;
      end else if (difference > SAMPLE_MAX) begin
        corrected[c] = SAMPLE_MAX[SAMPLE_WIDTH-1:0];
      end else if (difference < SAMPLE_MIN) begin
        corrected[c] = SAMPLE_MIN[SAMPLE_WIDTH-1:0];
      end else begin
        corrected[c] = difference[SAMPLE_WIDTH-1:0];
      end
    end

    always_ff @(posedge i_clk) begin
      for (int p = 0; p < STORED_SAMPLES; p++) begin
        if (select_valid_r && !i_dead[c] && position == WORD_POSITION_WIDTH'(p)) begin
          stored_r[c][p] <= corrected[c];
        end
      end
    end
  end

  // Samples before sample 0 of the window are zero in a channel's first word
  always_comb begin
    word_nxt = '0;
    for (int p = 0; p < STORED_SAMPLES; p++) begin
      if (!(first_word && p < int'(done_channel))) begin
        word_nxt[SAMPLE_WIDTH*p+:SAMPLE_WIDTH] = stored_r[done_channel][p];
      end
    end
    word_nxt[SAMPLE_WIDTH*STORED_SAMPLES+:SAMPLE_WIDTH] = corrected[done_channel];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_window_start) begin
      skip_left_r <= '0;
    end else if (i_resume) begin
      skip_left_r <= RESUME_SKIP_WIDTH'(RESUME_SKIP);
    end else if (select_valid_r && skip_left_r != '0) begin
      skip_left_r <= skip_left_r - 1'b1;
    end
  end

  assign word_ready = select_valid_r && skip_left_r == '0 && !i_dead[done_channel];

  // ==========================================================================
  // Word output
  // ==========================================================================

  logic [WRITE_DELAY_WIDTH-1:0] delay_r;
  logic                         word_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r      <= '0;
      word_valid_r <= 1'b0;
    end else begin
      if (word_ready) begin
        delay_r <= WRITE_DELAY_WIDTH'(WRITE_DELAY);
      end else if (delay_r != '0) begin
        delay_r <= delay_r - 1'b1;
      end
      word_valid_r <= (delay_r == WRITE_DELAY_WIDTH'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_ready) begin
      o_word         <= word_nxt;
      o_word_channel <= done_channel;
      o_word_index   <= WORD_INDEX_WIDTH'(select_sample_r >> WORD_POSITION_WIDTH);
    end
  end

  assign o_word_valid = word_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_word_per_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      word_ready |-> delay_r == '0 && !word_valid_r);

  a_resume_while_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resume |-> open_r && recording_r && !select_valid_r && !i_window_start);

  a_word_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word_valid |=> !o_word_valid);

  // A realignment outside recording may shorten one period, so only the
  // beats that the lane takes are checked.
  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |=> !i_beat_valid [* (CYCLES_PER_PERIOD - 1)]);
`endif

endmodule
