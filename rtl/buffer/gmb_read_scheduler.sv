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
    input  sample_index_t                        i_resume_sample,
    input  logic                                 i_abandon,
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
  localparam int SCHEDULE_WIDTH = SAMPLE_INDEX_WIDTH + 2;
  localparam int TAP_POSITION_WIDTH = DELAY_INT_WIDTH + 2;
  localparam int BASE_WIDTH = TAP_POSITION_WIDTH - $clog2(SAMPLES_PER_WORD);
  localparam logic [SLOT_WIDTH-1:0] LAST_SLOT = SLOT_WIDTH'(CYCLES_PER_PERIOD - 1);
  localparam logic [SLOT_WIDTH-1:0] LAST_READ_SLOT = SLOT_WIDTH'(CHANNELS_PER_SLICE - 1);
  localparam logic signed [SCHEDULE_WIDTH-1:0] SCHEDULE_MAX = {1'b0, {(SCHEDULE_WIDTH - 1) {1'b1}}};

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

  // ==========================================================================
  // Stages A to D: window base
  // ==========================================================================

  logic                                 base_valid;
  logic                                 base_weighted;
  logic                                 base_late;
  logic        [     CHANNEL_WIDTH-1:0] base_channel;
  logic        [  SAMPLE_INDEX_WIDTH:0] base_sample_channel;
  logic signed [TAP_POSITION_WIDTH-1:0] base_position       [NUM_LINES];
  logic signed [        BASE_WIDTH-1:0] base_word;

  gmb_read_base u_base (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_accept        (accept),
      .i_weighted      (weighted),
      .i_late          (late),
      .i_channel       (i_dly_channel),
      .i_sample        (i_dly_tag.sample),
      .i_int           (i_dly_int),
      .o_valid         (base_valid),
      .o_weighted      (base_weighted),
      .o_late          (base_late),
      .o_channel       (base_channel),
      .o_sample_channel(base_sample_channel),
      .o_position      (base_position),
      .o_base          (base_word)
  );

  // ==========================================================================
  // Stages E to J: window action and bank reads
  // ==========================================================================

  logic                        meta_valid;
  logic [   CHANNEL_WIDTH-1:0] meta_channel;
  logic                        meta_fault;
  logic [TAP_OFFSET_WIDTH-1:0] meta_tap_offset[NUM_LINES];

  gmb_read_address u_address (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_slot           (i_slot),
      .i_wake           (i_wake),
      .i_resume_sample  (i_resume_sample),
      .i_valid          (base_valid),
      .i_weighted       (base_weighted),
      .i_late           (base_late),
      .i_channel        (base_channel),
      .i_sample_channel (base_sample_channel),
      .i_position       (base_position),
      .i_base           (base_word),
      .o_read_en        (o_read_en),
      .o_read_addr      (o_read_addr),
      .o_load_valid     (o_load_valid),
      .o_load_channel   (o_load_channel),
      .o_load_fill      (o_load_fill),
      .o_load_bank      (o_load_bank),
      .o_load_zero_base (o_load_zero_base),
      .o_meta_valid     (meta_valid),
      .o_meta_channel   (meta_channel),
      .o_meta_fault     (meta_fault),
      .o_meta_tap_offset(meta_tap_offset)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================

  gmb_read_issue u_issue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot            (i_slot),
      .i_abandon         (i_abandon),
      .i_accept          (accept),
      .i_weighted        (weighted),
      .i_channel         (i_dly_channel),
      .i_tag             (i_dly_tag),
      .i_phase           (i_dly_phase),
      .i_weight          (i_dly_weight),
      .i_meta_valid      (meta_valid),
      .i_meta_channel    (meta_channel),
      .i_meta_fault      (meta_fault),
      .i_meta_tap_offset (meta_tap_offset),
      .o_issue_valid     (o_issue_valid),
      .i_issue_stop      (i_issue_stop),
      .o_issue_channel   (o_issue_channel),
      .o_issue_tag       (o_issue_tag),
      .o_issue_tap_offset(o_issue_tap_offset),
      .o_issue_phase     (o_issue_phase),
      .o_issue_weight    (o_issue_weight),
      .o_issue_fault     (o_issue_fault),
      .o_fault_event     (o_fault_event)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dly_valid && o_dly_stop |=> i_dly_valid && $stable(
      i_dly_tag
  ) && $stable(
      i_dly_channel
  ));

  c_late_request :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept && late);
`endif

endmodule
