// ============================================================================
// tb_sample_buffer.sv  Harness for the ingress front, lane and buffer
// ============================================================================

module tb_sample_buffer
  import gmb_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    // Stream and window control
    input  logic                                       afe_tvalid,
    input  logic [                 AFE_DATA_WIDTH-1:0] afe_tdata,
    output logic                                       afe_tready,
    input  logic                                       enable,
    input  logic                                       recording,
    input  logic                                       record_enable,
    input  logic                                       window_start,
    input  logic                                       compute_enable,
    input  logic                                       wake,
    input  logic [             SAMPLE_INDEX_WIDTH-1:0] wake_sample,
    input  logic                                       resume,
    input  logic [             SAMPLE_INDEX_WIDTH-1:0] resume_sample,
    input  logic                                       abandon,
    input  logic [ CHANNELS_PER_SLICE*REMAP_WIDTH-1:0] remap,
    input  logic [CHANNELS_PER_SLICE*SAMPLE_WIDTH-1:0] offset,
    input  logic [             CHANNELS_PER_SLICE-1:0] dead,
    // Front outputs
    output logic                                       tick,
    output logic [                     SLOT_WIDTH-1:0] slot,
    output logic                                       tick_locked,
    output logic                                       beat_valid,
    output logic                                       missing,
    output logic                                       missing_event,
    output logic [                                3:0] extra_count,
    // Delay requests
    input  logic                                       dly_valid,
    output logic                                       dly_stop,
    input  logic [                WINDOW_ID_WIDTH-1:0] dly_window,
    input  logic [             SAMPLE_INDEX_WIDTH-1:0] dly_sample,
    input  logic                                       dly_last,
    input  logic [                                2:0] dly_channel,
    input  logic [      NUM_LINES*DELAY_INT_WIDTH-1:0] dly_int,
    input  logic [          NUM_LINES*PHASE_WIDTH-1:0] dly_phase,
    input  logic [                   WEIGHT_WIDTH-1:0] dly_weight,
    // Engine port
    output logic                                       eng_valid,
    input  logic                                       eng_stop,
    output logic [                WINDOW_ID_WIDTH-1:0] eng_window_id,
    output logic [             SAMPLE_INDEX_WIDTH-1:0] eng_sample,
    output logic                                       eng_last,
    output logic [                                2:0] eng_channel,
    output logic [        WINDOW_WORDS*WORD_WIDTH-1:0] eng_window,
    output logic [     NUM_LINES*TAP_OFFSET_WIDTH-1:0] eng_tap_offset,
    output logic [          NUM_LINES*PHASE_WIDTH-1:0] eng_phase,
    output logic [                   WEIGHT_WIDTH-1:0] eng_weight,
    output logic                                       eng_fault,
    output logic                                       fault_event,
    // Bank probes
    output logic [                      NUM_BANKS-1:0] bank_en,
    output logic [                      NUM_BANKS-1:0] bank_we,
    output logic [      NUM_BANKS*BANK_ADDR_WIDTH-1:0] bank_addr
);

  // Reset held from time 0
  // The simulator can evaluate a clock edge at time 0 from its random start
  // state, before the testbench drives rst_n. Reset is therefore forced until
  // the first edge of clk, so no flop or assertion sees that edge out of reset.
  logic clk_seen = 1'b0;
  logic rst_held_n;

  always @(posedge clk) clk_seen <= 1'b1;

  assign rst_held_n = rst_n && clk_seen;

  // ==========================================================================
  // Ingress front, one stream
  // ==========================================================================

  logic                      afe_tvalid_array[1];
  logic [AFE_DATA_WIDTH-1:0] afe_tdata_array [1];
  logic                      afe_tready_array[1];
  logic [AFE_DATA_WIDTH-1:0] beat_array      [1];
  logic                      missing_array   [1];
  logic                      event_array     [1];
  logic [               3:0] extra_array     [1];

  assign afe_tvalid_array[0] = afe_tvalid;
  assign afe_tdata_array[0] = afe_tdata;
  assign afe_tready = afe_tready_array[0];
  assign missing = missing_array[0];
  assign missing_event = event_array[0];
  assign extra_count = extra_array[0];

  gmb_ingress_front #(
      .NUM_STREAMS(1)
  ) u_front (
      .i_clk          (clk),
      .i_rst_n        (rst_held_n),
      .i_afe_tvalid   (afe_tvalid_array),
      .i_afe_tdata    (afe_tdata_array),
      .o_afe_tready   (afe_tready_array),
      .i_enable       (enable),
      .i_recording    (recording),
      .o_tick         (tick),
      .o_slot         (slot),
      .o_tick_locked  (tick_locked),
      .o_beat_valid   (beat_valid),
      .o_beat         (beat_array),
      .o_missing      (missing_array),
      .o_missing_event(event_array),
      .o_extra_count  (extra_array)
  );

  // ==========================================================================
  // Recording clock, gated as in the slice
  // ==========================================================================

  logic record_clk;

  gmb_clock_gate u_record_gate (
      .i_clk  (clk),
      .i_rst_n(rst_held_n),
      .i_en   (record_enable),
      .o_gclk (record_clk)
  );

  // ==========================================================================
  // Ingress lane of slice 0
  // ==========================================================================

  logic        [ REMAP_WIDTH-1:0] remap_array  [CHANNELS_PER_SLICE];
  logic signed [SAMPLE_WIDTH-1:0] offset_array [CHANNELS_PER_SLICE];
  logic                           dead_array   [CHANNELS_PER_SLICE];
  logic                           word_valid;
  logic        [             2:0] word_channel;
  logic        [            11:0] word_index;
  word_t                          word;

  for (genvar c = 0; c < CHANNELS_PER_SLICE; c++) begin : g_channel
    assign remap_array[c]  = remap[REMAP_WIDTH*c+:REMAP_WIDTH];
    assign offset_array[c] = offset[SAMPLE_WIDTH*c+:SAMPLE_WIDTH];
    assign dead_array[c]   = dead[c];
  end

  gmb_ingress_lane #(
      .SLICE_INDEX(0)
  ) u_lane (
      .i_clk          (record_clk),
      .i_rst_n        (rst_held_n),
      .i_beat_valid   (beat_valid),
      .i_beat         (beat_array[0]),
      .i_missing      (missing_array[0]),
      .i_window_start (window_start),
      .i_recording    (recording),
      .i_resume       (resume),
      .i_resume_sample(resume_sample),
      .i_remap        (remap_array),
      .i_offset       (offset_array),
      .i_dead         (dead_array),
      .o_word_valid   (word_valid),
      .o_word_channel (word_channel),
      .o_word_index   (word_index),
      .o_word         (word)
  );

  // ==========================================================================
  // Sample buffer
  // ==========================================================================

  tag_t                              dly_tag;
  tag_t                              eng_tag;
  delay_int_t                        int_array       [NUM_LINES];
  phase_t                            phase_array     [NUM_LINES];
  logic       [TAP_OFFSET_WIDTH-1:0] tap_offset_array[NUM_LINES];
  phase_t                            eng_phase_array [NUM_LINES];

  assign dly_tag = '{window: dly_window, sample : dly_sample, last: dly_last};
  assign eng_window_id = eng_tag.window;
  assign eng_sample = eng_tag.sample;
  assign eng_last = eng_tag.last;

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_line
    assign int_array[l] = dly_int[DELAY_INT_WIDTH*l+:DELAY_INT_WIDTH];
    assign phase_array[l] = dly_phase[PHASE_WIDTH*l+:PHASE_WIDTH];
    assign eng_tap_offset[TAP_OFFSET_WIDTH*l+:TAP_OFFSET_WIDTH] = tap_offset_array[l];
    assign eng_phase[PHASE_WIDTH*l+:PHASE_WIDTH] = eng_phase_array[l];
  end

  // Compute clock, gated as in the slice
  logic compute_clk;

  gmb_clock_gate u_compute_gate (
      .i_clk  (clk),
      .i_rst_n(rst_held_n),
      .i_en   (compute_enable),
      .o_gclk (compute_clk)
  );

  gmb_sample_buffer u_buffer (
      .i_clk           (clk),
      .i_record_clk    (record_clk),
      .i_compute_clk   (compute_clk),
      .i_group_clk     ('0),
      .i_rst_n         (rst_held_n),
      .i_line_mode     (LINE_MODE_WIDTH'(LINE_MODE_4)),
      .i_tick          (tick),
      .i_slot          (slot),
      .i_window_start  (window_start),
      .i_wake          (wake),
      .i_wake_sample   (wake_sample),
      .i_resume        (resume),
      .i_resume_sample (resume_sample),
      .i_abandon       (abandon),
      .i_word_valid    (word_valid),
      .i_word_channel  (word_channel),
      .i_word_index    (word_index),
      .i_word          (word),
      .i_dly_valid     (dly_valid),
      .o_dly_stop      (dly_stop),
      .i_dly_tag       (dly_tag),
      .i_dly_channel   (dly_channel),
      .i_dly_int       (int_array),
      .i_dly_phase     (phase_array),
      .i_dly_weight    (dly_weight),
      .i_dly_fill      (1'b0),
      .o_eng_valid     (eng_valid),
      .i_eng_stop      (eng_stop),
      .o_eng_tag       (eng_tag),
      .o_eng_channel   (eng_channel),
      .o_eng_window    (eng_window),
      .o_eng_tap_offset(tap_offset_array),
      .o_eng_phase     (eng_phase_array),
      .o_eng_weight    (eng_weight),
      .o_eng_fault     (eng_fault),
      .o_fault_event   (fault_event)
  );

  // Probes on the enable of every bank wrapper
  for (genvar j = 0; j < NUM_BANKS; j++) begin : g_probe
    assign bank_en[j] = u_buffer.g_bank[j].u_ram.i_en;
    assign bank_we[j] = u_buffer.g_bank[j].u_ram.i_we;
    assign bank_addr[BANK_ADDR_WIDTH*j+:BANK_ADDR_WIDTH] = u_buffer.g_bank[j].u_ram.i_addr;
  end

endmodule
