// ============================================================================
// gmb_slice.sv  Eight channels from ingress lane to partial sums
// ============================================================================

module gmb_slice
  import gmb_pkg::*;
#(
    parameter  int NUM_CHANNELS      = 128,
    parameter  int SLICE_INDEX       = 0,
    localparam int ISSUE_COUNT_WIDTH = $clog2(NUM_LINES + 1)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Time base and window
    input  logic                                  i_tick,
    input  logic          [       SLOT_WIDTH-1:0] i_slot,
    input  logic                                  i_window_start,
    input  window_id_t                            i_window_id,
    input  logic          [     PERIOD_WIDTH-1:0] i_period,
    input  logic                                  i_recording,
    // Clock enables and wake of the slice
    input  logic                                  i_record_en,
    input  logic                                  i_compute_en,
    input  logic                                  i_wake,
    input  window_id_t                            i_wake_window,
    input  sample_index_t                         i_wake_sample,
    input  logic                                  i_resume,
    input  sample_index_t                         i_resume_sample,
    input  logic                                  i_abandon,
    // Record and bank of the window
    input  logic          [  LINE_MODE_WIDTH-1:0] i_line_mode,
    input  record_t                               i_record,
    input  sample_index_t                         i_length,
    input  logic          [      PITCH_WIDTH-1:0] i_pitch,
    input  logic          [      REMAP_WIDTH-1:0] i_remap        [CHANNELS_PER_SLICE],
    input  logic signed   [     SAMPLE_WIDTH-1:0] i_offset       [CHANNELS_PER_SLICE],
    input  logic                                  i_dead         [CHANNELS_PER_SLICE],
    // Captured beat of the stream
    input  logic                                  i_beat_valid,
    input  logic          [   AFE_DATA_WIDTH-1:0] i_beat,
    input  logic                                  i_missing,
    // Partials to the cascade node
    output logic                                  o_acc_valid,
    input  logic                                  i_acc_stop,
    output tag_t                                  o_acc_tag,
    output logic          [ LINE_GROUP_WIDTH-1:0] o_acc_group,
    output partial_t      [  LINES_PER_GROUP-1:0] o_acc_partial,
    output logic                                  o_acc_final,
    // Events
    output logic          [ISSUE_COUNT_WIDTH-1:0] o_issue_count,
    output logic                                  o_fault_event
);

  localparam int WORD_INDEX_WIDTH = 12;

  // ==========================================================================
  // Clock gates
  // ==========================================================================

  logic record_clk;
  logic compute_clk;

  gmb_clock_gate u_record_gate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_record_en),
      .o_gclk (record_clk)
  );

  gmb_clock_gate u_compute_gate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_compute_en),
      .o_gclk (compute_clk)
  );

  // ==========================================================================
  // Ingress lane and sample buffer
  // ==========================================================================

  logic                            word_valid;
  logic  [CHANNEL_INDEX_WIDTH-1:0] word_channel;
  logic  [   WORD_INDEX_WIDTH-1:0] word_index;
  word_t                           word;

  gmb_ingress_lane #(
      .SLICE_INDEX(SLICE_INDEX)
  ) u_lane (
      .i_clk          (record_clk),
      .i_rst_n        (i_rst_n),
      .i_beat_valid   (i_beat_valid),
      .i_beat         (i_beat),
      .i_missing      (i_missing),
      .i_window_start (i_window_start),
      .i_recording    (i_recording),
      .i_resume       (i_resume),
      .i_resume_sample(i_resume_sample),
      .i_remap        (i_remap),
      .i_offset       (i_offset),
      .i_dead         (i_dead),
      .o_word_valid   (word_valid),
      .o_word_channel (word_channel),
      .o_word_index   (word_index),
      .o_word         (word)
  );

  logic                                 dly_valid;
  logic                                 dly_stop;
  tag_t                                 dly_tag;
  logic       [CHANNEL_INDEX_WIDTH-1:0] dly_channel;
  delay_int_t                           dly_int       [NUM_LINES];
  phase_t                               dly_phase     [NUM_LINES];
  weight_t                              dly_weight;

  logic                                 eng_valid;
  logic                                 eng_stop;
  tag_t                                 eng_tag;
  logic       [CHANNEL_INDEX_WIDTH-1:0] eng_channel;
  window_t                              eng_window;
  logic       [   TAP_OFFSET_WIDTH-1:0] eng_tap_offset[NUM_LINES];
  phase_t                               eng_phase     [NUM_LINES];
  weight_t                              eng_weight;

  /* verilator lint_off UNUSEDSIGNAL */
  // The buffer counts faults through its event, the engines ignore the flag
  logic                                 eng_fault;
  /* verilator lint_on UNUSEDSIGNAL */

  // The slice builds four lines and its delay generator has no fill flag
  // yet, so the buffer takes no group clock and a clear fill.
  gmb_sample_buffer u_buffer (
      .i_clk           (i_clk),
      .i_record_clk    (record_clk),
      .i_compute_clk   (compute_clk),
      .i_group_clk     ('0),
      .i_rst_n         (i_rst_n),
      .i_line_mode     (i_line_mode),
      .i_tick          (i_tick),
      .i_slot          (i_slot),
      .i_window_start  (i_window_start),
      .i_wake          (i_wake),
      .i_wake_sample   (i_wake_sample),
      .i_resume        (i_resume),
      .i_resume_sample (i_resume_sample),
      .i_abandon       (i_abandon),
      .i_word_valid    (word_valid),
      .i_word_channel  (word_channel),
      .i_word_index    (word_index),
      .i_word          (word),
      .i_dly_valid     (dly_valid),
      .o_dly_stop      (dly_stop),
      .i_dly_tag       (dly_tag),
      .i_dly_channel   (dly_channel),
      .i_dly_int       (dly_int),
      .i_dly_phase     (dly_phase),
      .i_dly_weight    (dly_weight),
      .i_dly_fill      (1'b0),
      .o_eng_valid     (eng_valid),
      .i_eng_stop      (eng_stop),
      .o_eng_tag       (eng_tag),
      .o_eng_channel   (eng_channel),
      .o_eng_window    (eng_window),
      .o_eng_tap_offset(eng_tap_offset),
      .o_eng_phase     (eng_phase),
      .o_eng_weight    (eng_weight),
      .o_eng_fault     (eng_fault),
      .o_fault_event   (o_fault_event)
  );

  // ==========================================================================
  // Delay generator
  // ==========================================================================

  gmb_delay_gen #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SLICE_INDEX (SLICE_INDEX)
  ) u_delay_gen (
      .i_clk        (compute_clk),
      .i_rst_n      (i_rst_n),
      .i_tick       (i_tick),
      .i_slot       (i_slot),
      .i_window_id  (i_window_id),
      .i_period     (i_period),
      .i_wake       (i_wake),
      .i_wake_sample(i_wake_sample),
      .i_record     (i_record),
      .i_length     (i_length),
      .i_pitch      (i_pitch),
      .i_dead       (i_dead),
      .o_dly_valid  (dly_valid),
      .i_dly_stop   (dly_stop),
      .o_dly_tag    (dly_tag),
      .o_dly_channel(dly_channel),
      .o_dly_int    (dly_int),
      .o_dly_phase  (dly_phase),
      .o_dly_weight (dly_weight)
  );

  // ==========================================================================
  // Line engines
  // ==========================================================================

  // The four engines take the same transfers and stop together, so engine
  // 0 stands for all of them towards the buffer and the accumulator. An
  // abandoned window clears the engines and the accumulator like a reset,
  // because at that point they hold nothing of any other window.
  logic                                  pipe_rst_n;
  logic                                  line_valid  [NUM_LINES];
  logic                                  line_stop   [NUM_LINES];
  logic                                  line_issued [NUM_LINES];
  tag_t                                  line_tag    [NUM_LINES];
  logic        [CHANNEL_INDEX_WIDTH-1:0] line_channel[NUM_LINES];
  logic signed [      CONTRIB_WIDTH-1:0] line_z      [NUM_LINES];
  logic                                  acc_stop;

  assign pipe_rst_n = i_rst_n && !i_abandon;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    gmb_line_engine u_engine (
        .i_clk       (compute_clk),
        .i_rst_n     (pipe_rst_n),
        .i_valid     (eng_valid),
        .o_stop      (line_stop[line]),
        .i_tag       (eng_tag),
        .i_channel   (eng_channel),
        .i_window    (eng_window),
        .i_tap_offset(eng_tap_offset[line]),
        .i_phase     (eng_phase[line]),
        .i_weight    (eng_weight),
        .o_valid     (line_valid[line]),
        .i_stop      (acc_stop),
        .o_issued    (line_issued[line]),
        .o_tag       (line_tag[line]),
        .o_channel   (line_channel[line]),
        .o_z         (line_z[line])
    );
  end

  assign eng_stop = line_stop[0];

  // ==========================================================================
  // Slice accumulator
  // ==========================================================================

  // The slice forms the four lines of group 0, so the accumulator takes no
  // group clock and hands one group token per sample.
  logic acc_valid;

  gmb_slice_acc u_acc (
      .i_clk        (compute_clk),
      .i_group_clk  ('0),
      .i_rst_n      (pipe_rst_n),
      .i_wake       (i_wake),
      .i_line_mode  (i_line_mode),
      .i_valid      (line_valid[0]),
      .o_stop       (acc_stop),
      .i_tag        (line_tag[0]),
      .i_channel    (line_channel[0]),
      .i_issued     (line_issued),
      .i_z          (line_z),
      .o_acc_valid  (acc_valid),
      .i_acc_stop   (i_acc_stop),
      .o_acc_tag    (o_acc_tag),
      .o_acc_group  (o_acc_group),
      .o_acc_partial(o_acc_partial),
      .o_issue_count(o_issue_count)
  );

  // The accumulator drops its partials at the end of an abandonment cycle,
  // so it offers none in that cycle and neither the node nor the power
  // controller sees a handover.
  assign o_acc_valid = acc_valid && !i_abandon;

  // Last group token of the window
  logic [LINE_GROUP_WIDTH-1:0] last_group_r;

  always_ff @(posedge compute_clk) begin
    if (!i_rst_n) begin
      last_group_r <= '0;
    end else if (i_wake) begin
      case (i_line_mode)
        LINE_MODE_WIDTH'(LINE_MODE_8):  last_group_r <= LINE_GROUP_WIDTH'(1);
        LINE_MODE_WIDTH'(LINE_MODE_16): last_group_r <= LINE_GROUP_WIDTH'(MAX_GROUPS - 1);
        default:                        last_group_r <= '0;
      endcase
    end
  end

  assign o_acc_final = o_acc_tag.last && (o_acc_group == last_group_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic lines_apart;

  always_comb begin
    lines_apart = 1'b0;
    for (int line = 1; line < NUM_LINES; line++) begin
      lines_apart |= line_valid[line] != line_valid[0] || line_stop[line] != line_stop[0];
      lines_apart |= line_valid[0] && (line_tag[line] != line_tag[0]
                                    || line_channel[line] != line_channel[0]
                                    || line_issued[line] != line_issued[0]);
    end
  end

  a_engines_in_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lines_apart);

  // Nothing leaves a gated domain while its clock is stopped
  logic bank_read;

  always_comb begin
    bank_read = 1'b0;
    for (int j = 0; j < NUM_BANKS; j++) begin
      bank_read |= u_buffer.read_en[j];
    end
  end

  a_record_quiet_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_record_en |-> !word_valid);

  a_compute_quiet_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_compute_en |-> !o_acc_valid && o_issue_count == '0 && !o_fault_event && !bank_read);

  a_resume_with_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resume |-> i_record_en && i_tick);

  a_abandon_with_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abandon |-> i_compute_en && !i_wake);

  a_wake_with_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wake |-> i_compute_en && i_wake_window == i_window_id);
`endif

endmodule
