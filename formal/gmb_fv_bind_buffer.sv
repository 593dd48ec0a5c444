// ============================================================================
// gmb_fv_bind_buffer.sv  Buffer read checks bound into simulation
// ============================================================================

module gmb_fv_bind_buffer
  import gmb_pkg::*;
#(
    localparam int CHANNEL_WIDTH    = $clog2(CHANNELS_PER_SLICE),
    localparam int BANK_WIDTH       = $clog2(NUM_BANKS),
    localparam int WORD_INDEX_WIDTH = 12
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic          [      SLOT_WIDTH-1:0] i_slot,
    input logic                                 i_window_start,
    input logic                                 i_wake,
    input sample_index_t                        i_wake_sample,
    input sample_index_t                        i_resume_sample,
    input logic                                 i_word_valid,
    input logic          [   CHANNEL_WIDTH-1:0] i_word_channel,
    input logic          [WORD_INDEX_WIDTH-1:0] i_word_index,
    input logic          [      BANK_WIDTH-1:0] i_write_bank,
    input logic          [ BANK_ADDR_WIDTH-1:0] i_write_addr,
    input logic                                 i_dly_valid,
    input logic                                 i_dly_stop,
    input sample_index_t                        i_dly_sample,
    input logic          [   CHANNEL_WIDTH-1:0] i_dly_channel,
    input delay_int_t                           i_dly_int      [NUM_LINES],
    input weight_t                              i_dly_weight,
    input logic                                 i_read_en      [NUM_BANKS],
    input logic          [ BANK_ADDR_WIDTH-1:0] i_read_addr    [NUM_BANKS],
    input logic                                 i_meta_valid,
    input logic          [   CHANNEL_WIDTH-1:0] i_meta_channel,
    input logic                                 i_meta_fault
);

  localparam int TIMELINE_WIDTH = 18;
  localparam int BASE_WIDTH = DELAY_INT_WIDTH + 2;
  localparam int RECORD_LEAD = 264;
  localparam logic [SLOT_WIDTH-1:0] LAST_SLOT = SLOT_WIDTH'(CYCLES_PER_PERIOD - 1);

  typedef logic signed [BASE_WIDTH-1:0] base_t;
  typedef logic signed [TIMELINE_WIDTH-1:0] period_t;

  // ==========================================================================
  // Window period
  // ==========================================================================

  logic    running_r;
  period_t period_r;
  period_t period;

  assign period = i_window_start ? '0 : period_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      period_r  <= '0;
    end else if (i_window_start) begin
      running_r <= 1'b1;
      period_r  <= '0;
    end else if (running_r && i_slot == LAST_SLOT) begin
      period_r <= period_r + 1'b1;
    end
  end

  // ==========================================================================
  // Wake sample and resume point
  // ==========================================================================

  sample_index_t wake_sample_r;
  sample_index_t resume_sample_r;
  logic          lawful_resume;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_sample_r   <= '0;
      resume_sample_r <= '0;
    end else if (i_wake) begin
      wake_sample_r   <= i_wake_sample;
      resume_sample_r <= i_resume_sample;
    end
  end

  assign lawful_resume = resume_sample_r == '0 ||
      period_t'(resume_sample_r) + period_t'(RECORD_LEAD) == period_t'(wake_sample_r);

  // ==========================================================================
  // Word written at every bank address in this window
  // ==========================================================================

  logic                        written_r[NUM_BANKS][BANK_DEPTH];
  logic [   CHANNEL_WIDTH-1:0] channel_r[NUM_BANKS][BANK_DEPTH];
  logic [WORD_INDEX_WIDTH-1:0] index_r  [NUM_BANKS][BANK_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_window_start) begin
      for (int j = 0; j < NUM_BANKS; j++) begin
        for (int a = 0; a < BANK_DEPTH; a++) begin
          written_r[j][a] <= 1'b0;
        end
      end
    end else if (i_word_valid) begin
      written_r[i_write_bank][i_write_addr] <= 1'b1;
      channel_r[i_write_bank][i_write_addr] <= i_word_channel;
      index_r[i_write_bank][i_write_addr]   <= i_word_index;
    end
  end

  // ==========================================================================
  // Requests accepted in their slot
  // ==========================================================================

  logic          served_r       [CHANNELS_PER_SLICE];
  logic          lawful_r       [CHANNELS_PER_SLICE];
  sample_index_t served_sample_r[CHANNELS_PER_SLICE];
  base_t         served_base_r  [CHANNELS_PER_SLICE];
  delay_int_t    lowest;
  delay_int_t    highest;
  logic          on_time;
  logic          lawful;

  always_comb begin
    lowest  = i_dly_int[0];
    highest = i_dly_int[0];
    for (int l = 1; l < NUM_LINES; l++) begin
      if (i_dly_int[l] < lowest) begin
        lowest = i_dly_int[l];
      end
      if (i_dly_int[l] > highest) begin
        highest = i_dly_int[l];
      end
    end
    lawful = period_t'(lowest) + period_t'(MAX_REL_DELAY) >= period_t'(i_dly_sample) &&
        period_t'(highest) <= period_t'(i_dly_sample) + period_t'(MAX_REL_DELAY) &&
        highest - lowest <= DELAY_INT_WIDTH'(MAX_SPREAD);
    on_time = period == period_t'(i_dly_sample) + period_t'(READ_LAG - 2) &&
        i_slot == SLOT_WIDTH'(i_dly_channel);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_window_start) begin
      for (int c = 0; c < CHANNELS_PER_SLICE; c++) begin
        served_r[c] <= 1'b0;
      end
    end else if (i_dly_valid && !i_dly_stop) begin
      served_r[i_dly_channel] <= on_time && i_dly_weight != '0;
      lawful_r[i_dly_channel] <= lawful;
      served_sample_r[i_dly_channel] <= i_dly_sample;
      served_base_r[i_dly_channel] <= (base_t'(lowest) - base_t'(1) + base_t'(i_dly_channel)) >>> 3;
    end
  end

  // ==========================================================================
  // Fault of each request
  // ==========================================================================

  // The scheduler hands the fault of a request to the issue metadata in the
  // cycle before its bank reads.
  logic meta_fault_r[CHANNELS_PER_SLICE];

  always_ff @(posedge i_clk) begin
    if (i_meta_valid) begin
      meta_fault_r[i_meta_channel] <= i_meta_fault;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A read belongs to the channel of its slot and to the request that
  // channel made one period earlier. Unless that request is faulted, the
  // word it finds must have been written in this window, belong to that
  // channel and be one of the three words of the request's window.
  logic  [CHANNEL_WIDTH-1:0] read_channel;
  logic                      read_served;
  logic                      read_fault;
  logic  [    NUM_BANKS-1:0] read_written;
  logic  [    NUM_BANKS-1:0] read_owned;
  logic  [    NUM_BANKS-1:0] read_in_window;
  base_t                     offset;

  always_comb begin
    read_channel = CHANNEL_WIDTH'(i_slot);
    read_fault = meta_fault_r[read_channel];
    read_served = i_slot < SLOT_WIDTH'(CHANNELS_PER_SLICE) && served_r[read_channel] &&
        period == period_t'(served_sample_r[read_channel]) + period_t'(READ_LAG - 1);
    for (int j = 0; j < NUM_BANKS; j++) begin
      offset            = base_t'(index_r[j][i_read_addr[j]]) - served_base_r[read_channel];
      read_written[j]   = written_r[j][i_read_addr[j]];
      read_owned[j]     = channel_r[j][i_read_addr[j]] == read_channel;
      read_in_window[j] = offset >= 0 && offset <= 2;
    end
  end

  for (genvar j = 0; j < NUM_BANKS; j++) begin : g_bank
    a_read_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_en[j] |-> read_served);

    a_read_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_en[j] && !read_fault |-> read_written[j]);

    a_read_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_en[j] && !read_fault |-> read_owned[j]);

    a_read_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_en[j] && !read_fault |-> read_in_window[j]);
  end

  // A request within rules V9 and V10, taken in its slot at or after the
  // wake, is not faulted while the resume point is 0 or w - RECORD_LEAD.
  a_lawful_not_faulted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meta_valid && served_r[i_meta_channel] && lawful_r[i_meta_channel] && lawful_resume &&
      served_sample_r[i_meta_channel] >= wake_sample_r |-> !i_meta_fault);

endmodule

// Bound into every sample buffer
bind gmb_sample_buffer gmb_fv_bind_buffer u_fv_bind_buffer (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_slot         (i_slot),
    .i_window_start (i_window_start),
    .i_wake         (i_wake),
    .i_wake_sample  (i_wake_sample),
    .i_resume_sample(i_resume_sample),
    .i_word_valid   (i_word_valid),
    .i_word_channel (i_word_channel),
    .i_word_index   (i_word_index),
    .i_write_bank   (write_bank_r),
    .i_write_addr   (write_addr),
    .i_dly_valid    (i_dly_valid),
    .i_dly_stop     (o_dly_stop),
    .i_dly_sample   (i_dly_tag.sample),
    .i_dly_channel  (i_dly_channel),
    .i_dly_int      (i_dly_int),
    .i_dly_weight   (i_dly_weight),
    .i_read_en      (read_en),
    .i_read_addr    (read_addr),
    .i_meta_valid   (u_scheduler.meta_valid),
    .i_meta_channel (u_scheduler.meta_channel),
    .i_meta_fault   (u_scheduler.meta_fault)
);
