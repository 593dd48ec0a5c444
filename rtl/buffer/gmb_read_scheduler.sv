// ============================================================================
// gmb_read_scheduler.sv  Window bases, bank reads and issue schedule
// ============================================================================

module gmb_read_scheduler
  import gmb_pkg::*;
#(
    parameter  int MAX_LINES     = NUM_LINES,
    localparam int NUM_GROUPS    = MAX_LINES / LINES_PER_GROUP,
    localparam int CHANNEL_WIDTH = $clog2(CHANNELS_PER_SLICE),
    localparam int BANK_WIDTH    = $clog2(NUM_BANKS)
) (
    input  logic                                 i_clk,
    input  logic          [      MAX_GROUPS-1:1] i_group_clk,
    input  logic                                 i_rst_n,
    input  logic          [ LINE_MODE_WIDTH-1:0] i_line_mode,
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
    input  delay_int_t                           i_dly_int         [ MAX_LINES],
    input  phase_t                               i_dly_phase       [ MAX_LINES],
    input  weight_t                              i_dly_weight,
    input  logic                                 i_dly_fill,
    // Bank reads
    output logic                                 o_read_en         [ NUM_BANKS],
    output logic          [ BANK_ADDR_WIDTH-1:0] o_read_addr       [ NUM_BANKS],
    input  word_t                                i_bank_rdata      [ NUM_BANKS],
    // Window load, in the cycle after the read
    output logic                                 o_load_valid,
    output logic          [   CHANNEL_WIDTH-1:0] o_load_channel,
    output logic                                 o_load_fill,
    output logic          [      BANK_WIDTH-1:0] o_load_bank,
    output logic                                 o_load_zero_base,
    // Group windows of 8- and 16-line banks
    output logic                                 o_multi,
    input  logic          [   CHANNEL_WIDTH-1:0] i_window_channel,
    output window_t                              o_group_window    [NUM_GROUPS],
    // Issue into the engine stage, one cycle before the channel slot
    output logic                                 o_issue_valid,
    input  logic                                 i_issue_stop,
    output logic          [   CHANNEL_WIDTH-1:0] o_issue_channel,
    output tag_t                                 o_issue_tag,
    output logic          [TAP_OFFSET_WIDTH-1:0] o_issue_tap_offset[ MAX_LINES],
    output phase_t                               o_issue_phase     [ MAX_LINES],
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

  assign o_dly_stop = !(due || late);
  assign accept = i_dly_valid && !o_dly_stop;

  // ==========================================================================
  // Stages A to D: window base
  // ==========================================================================

  // Group windows also track on the fill flag, and no window of a four-line
  // bank does.
  logic multi;
  logic active;

  assign active = weighted || (multi && i_dly_fill);

  logic                                 base_valid;
  logic                                 base_weighted;
  logic                                 base_late;
  logic        [     CHANNEL_WIDTH-1:0] base_channel;
  logic        [  SAMPLE_INDEX_WIDTH:0] base_sample_channel;
  logic signed [TAP_POSITION_WIDTH-1:0] base_position       [ MAX_LINES];
  logic signed [        BASE_WIDTH-1:0] base_word           [NUM_GROUPS];
  delay_int_t                           group_int           [NUM_GROUPS] [NUM_LINES];
  logic signed [TAP_POSITION_WIDTH-1:0] group_position      [NUM_GROUPS] [NUM_LINES];

  for (genvar l = 0; l < MAX_LINES; l++) begin : g_line
    assign group_int[l/LINES_PER_GROUP][l%LINES_PER_GROUP] = i_dly_int[l];
    assign base_position[l] = group_position[l/LINES_PER_GROUP][l%LINES_PER_GROUP];
  end

  gmb_read_base u_base (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_accept        (accept),
      .i_weighted      (active),
      .i_late          (late),
      .i_channel       (i_dly_channel),
      .i_sample        (i_dly_tag.sample),
      .i_int           (group_int[0]),
      .o_valid         (base_valid),
      .o_weighted      (base_weighted),
      .o_late          (base_late),
      .o_channel       (base_channel),
      .o_sample_channel(base_sample_channel),
      .o_position      (group_position[0]),
      .o_base          (base_word[0])
  );

  // Groups 1 to 3 keep only their positions and base
  for (genvar g = 1; g < NUM_GROUPS; g++) begin : g_group_base
    logic                        valid;
    logic                        group_weighted;
    logic                        group_late;
    logic [   CHANNEL_WIDTH-1:0] channel;
    logic [SAMPLE_INDEX_WIDTH:0] sample_channel;
    logic                        unused;

    gmb_read_base u_base (
        .i_clk           (i_group_clk[g]),
        .i_rst_n         (i_rst_n),
        .i_accept        (accept),
        .i_weighted      (active),
        .i_late          (late),
        .i_channel       (i_dly_channel),
        .i_sample        (i_dly_tag.sample),
        .i_int           (group_int[g]),
        .o_valid         (valid),
        .o_weighted      (group_weighted),
        .o_late          (group_late),
        .o_channel       (channel),
        .o_sample_channel(sample_channel),
        .o_position      (group_position[g]),
        .o_base          (base_word[g])
    );

    assign unused = ^{valid, group_weighted, group_late, channel, sample_channel};
  end

  // ==========================================================================
  // Stages E to J: window action and bank reads
  // ==========================================================================

  logic                        meta_valid;
  logic [   CHANNEL_WIDTH-1:0] meta_channel;
  logic                        meta_fault;
  logic [TAP_OFFSET_WIDTH-1:0] meta_tap_offset      [MAX_LINES];
  logic                        address_meta_valid;
  logic [   CHANNEL_WIDTH-1:0] address_meta_channel;
  logic                        address_meta_fault;
  logic [TAP_OFFSET_WIDTH-1:0] address_tap_offset   [NUM_LINES];
  logic                        address_read_en      [NUM_BANKS];
  logic [ BANK_ADDR_WIDTH-1:0] address_read_addr    [NUM_BANKS];

  gmb_read_address u_address (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_slot           (i_slot),
      .i_wake           (i_wake),
      .i_resume_sample  (i_resume_sample),
      .i_valid          (base_valid && !multi),
      .i_weighted       (base_weighted),
      .i_late           (base_late),
      .i_channel        (base_channel),
      .i_sample_channel (base_sample_channel),
      .i_position       (group_position[0]),
      .i_base           (base_word[0]),
      .o_read_en        (address_read_en),
      .o_read_addr      (address_read_addr),
      .o_load_valid     (o_load_valid),
      .o_load_channel   (o_load_channel),
      .o_load_fill      (o_load_fill),
      .o_load_bank      (o_load_bank),
      .o_load_zero_base (o_load_zero_base),
      .o_meta_valid     (address_meta_valid),
      .o_meta_channel   (address_meta_channel),
      .o_meta_fault     (address_meta_fault),
      .o_meta_tap_offset(address_tap_offset)
  );

  if (MAX_LINES > NUM_LINES) begin : g_groups
    logic                        group_read_en      [NUM_BANKS];
    logic [ BANK_ADDR_WIDTH-1:0] group_read_addr    [NUM_BANKS];
    logic                        group_meta_valid;
    logic [   CHANNEL_WIDTH-1:0] group_meta_channel;
    logic                        group_meta_fault;
    logic [TAP_OFFSET_WIDTH-1:0] group_tap_offset   [MAX_LINES];

    gmb_group_windows #(
        .MAX_LINES(MAX_LINES)
    ) u_group (
        .i_compute_clk    (i_clk),
        .i_group_clk      (i_group_clk),
        .i_rst_n          (i_rst_n),
        .i_slot           (i_slot),
        .i_wake           (i_wake),
        .i_line_mode      (i_line_mode),
        .i_resume_sample  (i_resume_sample),
        .o_multi          (multi),
        .i_accept         (accept),
        .i_weighted       (weighted),
        .i_valid          (base_valid),
        .i_active         (base_weighted),
        .i_late           (base_late),
        .i_channel        (base_channel),
        .i_sample_channel (base_sample_channel),
        .i_position       (base_position),
        .i_base           (base_word),
        .o_read_en        (group_read_en),
        .o_read_addr      (group_read_addr),
        .i_bank_rdata     (i_bank_rdata),
        .o_meta_valid     (group_meta_valid),
        .o_meta_channel   (group_meta_channel),
        .o_meta_fault     (group_meta_fault),
        .o_meta_tap_offset(group_tap_offset),
        .i_window_channel (i_window_channel),
        .o_window         (o_group_window)
    );

    for (genvar j = 0; j < NUM_BANKS; j++) begin : g_read
      assign o_read_en[j]   = address_read_en[j] || group_read_en[j];
      assign o_read_addr[j] = group_read_en[j] ? group_read_addr[j] : address_read_addr[j];
    end

    always_comb begin
      meta_valid   = multi ? group_meta_valid : address_meta_valid;
      meta_channel = multi ? group_meta_channel : address_meta_channel;
      meta_fault   = multi ? group_meta_fault : address_meta_fault;
      for (int l = 0; l < MAX_LINES; l++) begin
        meta_tap_offset[l] = (multi || l >= NUM_LINES) ? group_tap_offset[l] :
            address_tap_offset[l%NUM_LINES];
      end
    end

`ifndef SYNTHESIS
    for (genvar j = 0; j < NUM_BANKS; j++) begin : g_read_checks
      a_one_read_per_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(address_read_en[j] && group_read_en[j]));
    end
`endif
  end else begin : g_four_lines
    logic unused_group_inputs;

    assign multi = 1'b0;
    assign o_read_en = address_read_en;
    assign o_read_addr = address_read_addr;
    assign meta_valid = address_meta_valid;
    assign meta_channel = address_meta_channel;
    assign meta_fault = address_meta_fault;
    assign meta_tap_offset = address_tap_offset;
    assign o_group_window[0] = '0;
    assign unused_group_inputs = ^{i_group_clk, i_line_mode, i_dly_fill, i_window_channel,
        i_bank_rdata[0], i_bank_rdata[1], i_bank_rdata[2], base_position[0], base_position[1],
        base_position[2], base_position[3]};
  end

  assign o_multi = multi;

  // ==========================================================================
  // Issue
  // ==========================================================================

  gmb_read_issue #(
      .MAX_LINES(MAX_LINES)
  ) u_issue (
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
  // Sampled reset in the antecedent, because the edge that ends a one-cycle
  // reset empties the delay generator while i_rst_n is already high
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_dly_valid && o_dly_stop |=> i_dly_valid && $stable(
      i_dly_tag
  ) && $stable(
      i_dly_channel
  ));

  c_late_request :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept && late);
`endif

endmodule
