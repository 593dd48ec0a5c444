// ============================================================================
// gmb_fv_buffer_reads.sv  Proof harness, buffer reads of written words
// ============================================================================

module gmb_fv_buffer_reads
  import gmb_pkg::*;
(
    input logic i_clk,

    // Free choices of the solver
    input logic                i_start,
    input sample_index_t       i_length,
    input logic                i_request_go,
    input weight_t             i_weight,
    input delay_int_t          i_lowest,
    input logic          [3:0] i_offset        [NUM_LINES],
    input logic          [2:0] i_watch_channel,
    input logic          [4:0] i_watch_row,
    input logic          [1:0] i_watch_bank,
    input logic          [2:0] i_active        [        2],
    input sample_index_t       i_wake_choice,
    input sample_index_t       i_resume_choice,
    input sample_index_t       i_wake_other,
    input sample_index_t       i_resume_other,
    input logic                i_resume,
    input logic                i_record_idle_en
);

  localparam int CHANNEL_WIDTH = $clog2(CHANNELS_PER_SLICE);
  localparam int PERIOD_WIDTH = SAMPLE_INDEX_WIDTH + 2;
  localparam int NUM_ACTIVE = 2;
  localparam int WORD_INDEX_WIDTH = 12;
  localparam int BASE_WIDTH = DELAY_INT_WIDTH + 2;
  localparam int ACCEPT_LAG = READ_LAG - 2;
  localparam int READ_PERIOD_LAG = READ_LAG - 1;
  localparam int MAX_SPREAD_SAMPLES = MAX_SPREAD;
  localparam int RECORD_LEAD = 264;
  localparam logic [SLOT_WIDTH-1:0] LAST_SLOT = SLOT_WIDTH'(CYCLES_PER_PERIOD - 1);

  typedef logic [CHANNEL_WIDTH-1:0] channel_t;
  typedef logic signed [BASE_WIDTH-1:0] base_t;
  typedef logic signed [DELAY_INT_WIDTH+1:0] wide_t;

  // Sample buffer signals
  logic                              dly_valid;
  logic                              dly_stop;
  tag_t                              dly_tag;
  channel_t                          dly_channel;
  delay_int_t                        dly_int       [ NUM_LINES];
  phase_t                            dly_phase     [ NUM_LINES];
  weight_t                           dly_weight;
  logic                              word_valid;
  channel_t                          word_channel;
  logic       [WORD_INDEX_WIDTH-1:0] word_index;

  // ==========================================================================
  // Reset and watched choices
  // ==========================================================================

  // Choices taken in reset and held are free constants of the run
  logic                              rst_n = 1'b0;
  logic       [ BANK_ADDR_WIDTH-1:0] watch_addr;
  logic       [                 1:0] watch_bank;
  logic       [                 4:0] watch_row;
  channel_t                          watch_channel;
  channel_t                          active        [NUM_ACTIVE];

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
    if (!rst_n) begin
      watch_channel <= i_watch_channel;
      watch_row     <= i_watch_row;
      watch_bank    <= i_watch_bank;
      active        <= i_active;
    end
  end

  assign watch_addr = BANK_ADDR_WIDTH'(watch_channel) * BANK_ADDR_WIDTH'(ROWS_PER_CHANNEL) +
      BANK_ADDR_WIDTH'(watch_row);

  always_comb begin
    if (!rst_n) begin
      assume (i_watch_bank < 2'(NUM_BANKS));
      assume (i_watch_row < 5'(ROWS_PER_CHANNEL));
      assume (i_active[0] != i_active[1]);
    end
  end

  // ==========================================================================
  // Time base and window
  // ==========================================================================

  logic          [  SLOT_WIDTH-1:0] slot_r;
  logic                             tick;
  logic                             running_r;
  logic          [PERIOD_WIDTH-1:0] period_r;
  logic          [PERIOD_WIDTH-1:0] period;
  sample_index_t                    length_r;
  logic                             window_start;
  logic                             requests_done_r;
  logic                             request_valid_r;
  sample_index_t                    wake_sample_r;
  sample_index_t                    resume_sample_r;

  assign tick = (slot_r == '0);
  assign window_start = rst_n && tick && i_start && i_length != '0 &&
      (!running_r || (requests_done_r && !request_valid_r &&
                      period_r >= PERIOD_WIDTH'(length_r) + PERIOD_WIDTH'(READ_LAG)));
  assign period = window_start ? '0 : period_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      slot_r    <= '0;
      running_r <= 1'b0;
      period_r  <= '0;
      length_r  <= '0;
      wake_sample_r   <= '0;
      resume_sample_r <= '0;
    end else begin
      slot_r <= (slot_r == LAST_SLOT) ? '0 : slot_r + 1'b1;
      if (window_start) begin
        running_r <= 1'b1;
        period_r <= '0;
        length_r <= i_length;
        wake_sample_r <= i_wake_choice;
        resume_sample_r <= i_resume_choice;
      end else if (running_r && slot_r == LAST_SLOT && period_r != '1) begin
        period_r <= period_r + 1'b1;
      end
    end
  end

  // Every window takes its own wake sample and resume point, which the lane
  // and the read scheduler share. The resume point is 0 or lies between
  // WAKE_PERIOD and the end of recording, and is not tied to the wake.
  always_comb begin
    if (window_start) begin
      assume (i_wake_choice < i_length);
      assume (i_resume_choice == '0 ||
          (PERIOD_WIDTH'(i_resume_choice) > PERIOD_WIDTH'(WAKE_PERIOD) &&
           PERIOD_WIDTH'(i_resume_choice) < PERIOD_WIDTH'(i_length) + PERIOD_WIDTH'(READ_LAG)));
    end
  end

  // ==========================================================================
  // Wake
  // ==========================================================================

  // The slice wakes at the tick of period w + WAKE_PERIOD. Delay requests
  // start after the wake at sample w, as the delay generator starts from it.
  // The wake port is free outside the wake cycle, because the scheduler may
  // read it only there. The resume port holds R from period WAKE_PERIOD on,
  // as the published samples do, and is free before it.
  logic          wake;
  logic          awake_r;
  logic          window_awake_r;
  sample_index_t port_wake_sample;
  sample_index_t port_resume_sample;

  assign wake = running_r && tick && !window_awake_r &&
      period_r == PERIOD_WIDTH'(wake_sample_r) + PERIOD_WIDTH'(WAKE_PERIOD);
  assign port_wake_sample = wake ? wake_sample_r : i_wake_other;
  assign port_resume_sample = (running_r && period_r >= PERIOD_WIDTH'(WAKE_PERIOD)) ?
      resume_sample_r : i_resume_other;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      awake_r        <= 1'b0;
      window_awake_r <= 1'b0;
    end else begin
      if (wake) begin
        awake_r        <= 1'b1;
        window_awake_r <= 1'b1;
      end else if (window_start) begin
        window_awake_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Recording clock
  // ==========================================================================

  // The clock runs through recording but for the pause of a slice with a
  // resume point, periods WAKE_PERIOD to R - 1, and is free outside
  // recording. The resume pulse marks the tick of period R.
  logic recording;
  logic paused;
  logic resume_due;
  logic record_en;
  logic record_clk;

  assign recording = running_r && period_r < PERIOD_WIDTH'(length_r) + PERIOD_WIDTH'(READ_LAG);
  assign paused = recording && resume_sample_r != '0 &&
      period_r >= PERIOD_WIDTH'(WAKE_PERIOD) && period_r < PERIOD_WIDTH'(resume_sample_r);
  assign resume_due = recording && tick && resume_sample_r != '0 &&
      period_r == PERIOD_WIDTH'(resume_sample_r);
  assign record_en = window_start || (recording ? !paused : i_record_idle_en);

  always_comb begin
    assume (i_resume == resume_due);
  end

  // The proof steps every register on one clock, so the flops behind this
  // gate are made enable flops of i_clk before the proof
  // (gmb_fv_clock_enable.tcl). They hold while record_en is low.
  gmb_clock_gate u_record_gate (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_en   (record_en),
      .o_gclk (record_clk)
  );

  // ==========================================================================
  // Lane writes
  // ==========================================================================

  // Channel 7 - (p mod 8) completes word p / 8 in period p and writes it in
  // slot 8 while the window records. A lane with a resume point R writes
  // nothing in periods WAKE_PERIOD to R + 6.
  logic recorded_period;

  assign recorded_period = resume_sample_r == '0 || period_r < PERIOD_WIDTH'(WAKE_PERIOD) ||
      period_r >= PERIOD_WIDTH'(resume_sample_r) + PERIOD_WIDTH'(SAMPLES_PER_WORD - 1);
  assign word_valid = running_r && slot_r == LAST_SLOT && recorded_period &&
      period_r < PERIOD_WIDTH'(length_r) + PERIOD_WIDTH'(READ_LAG);
  assign word_channel = ~channel_t'(period_r);
  assign word_index = WORD_INDEX_WIDTH'(period_r >> 3);

  // ==========================================================================
  // Delay requests
  // ==========================================================================

  // Requests come in sample and channel order. Only the two active channels
  // carry a weight. The four lines stay within the spread and every delay
  // within the relative range. The step of at most one sample per sample is
  // not assumed, because the reads must be right without it.
  sample_index_t next_sample_r;
  channel_t      next_channel_r;
  sample_index_t request_sample_r;
  channel_t      request_channel_r;
  delay_int_t    request_lowest_r;
  delay_int_t    request_int_r     [NUM_LINES];
  weight_t       request_weight_r;
  logic          request_accept;
  logic          request_load;
  logic          request_active;
  logic          request_slot;
  logic          last_request;
  delay_int_t    load_int          [NUM_LINES];
  weight_t       load_weight;

  assign request_accept = request_valid_r && !dly_stop;
  assign request_load   = !request_valid_r || request_accept;
  assign last_request   = next_sample_r == length_r - 1'b1 && next_channel_r == '1;

  always_comb begin
    request_active = 1'b0;
    for (int a = 0; a < NUM_ACTIVE; a++) begin
      if (next_channel_r == active[a]) begin
        request_active = 1'b1;
      end
    end
    load_weight = request_active ? i_weight : '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      load_int[l] = i_lowest + DELAY_INT_WIDTH'(i_offset[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      request_valid_r <= 1'b0;
      requests_done_r <= 1'b1;
      next_sample_r   <= '0;
      next_channel_r  <= '0;
    end else if (window_start) begin
      request_valid_r <= 1'b0;
      requests_done_r <= 1'b0;
      next_sample_r   <= i_wake_choice;
      next_channel_r  <= '0;
    end else if (request_load) begin
      request_valid_r <= i_request_go && !requests_done_r && window_awake_r;
      if (i_request_go && !requests_done_r && window_awake_r) begin
        next_channel_r <= next_channel_r + 1'b1;
        if (next_channel_r == '1) begin
          next_sample_r <= next_sample_r + 1'b1;
        end
        requests_done_r <= last_request;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (request_load && i_request_go && !requests_done_r && window_awake_r) begin
      request_sample_r  <= next_sample_r;
      request_channel_r <= next_channel_r;
      request_lowest_r  <= i_lowest;
      request_int_r     <= load_int;
      request_weight_r  <= load_weight;
    end
  end

  // Delay rules of a weighted request
  wide_t lowest_wide;
  wide_t sample_wide;
  logic  offset_zero;

  always_comb begin
    lowest_wide = wide_t'(i_lowest);
    sample_wide = wide_t'(next_sample_r);
    offset_zero = 1'b0;
    for (int l = 0; l < NUM_LINES; l++) begin
      offset_zero = offset_zero || i_offset[l] == '0;
    end
    if (rst_n && request_load && i_request_go && !requests_done_r && window_awake_r &&
        load_weight != '0) begin
      assume (offset_zero);
      assume (lowest_wide + wide_t'(MAX_REL_DELAY) >= sample_wide);
      for (int l = 0; l < NUM_LINES; l++) begin
        assume (i_offset[l] <= 4'(MAX_SPREAD_SAMPLES));
        assume (lowest_wide + wide_t'(i_offset[l]) <= sample_wide + wide_t'(MAX_REL_DELAY));
      end
    end
  end

  assign dly_valid   = request_valid_r;
  assign dly_tag     = '{window: '0, sample : request_sample_r, last: 1'b0};
  assign dly_channel = request_channel_r;
  assign dly_int     = request_int_r;
  assign dly_weight  = request_weight_r;

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      dly_phase[l] = '0;
    end
  end

  // ==========================================================================
  // Sample buffer
  // ==========================================================================

  gmb_sample_buffer dut (
      .i_clk           (i_clk),
      .i_record_clk    (record_clk),
      .i_compute_clk   (i_clk),
      .i_group_clk     ('0),
      .i_line_mode     (LINE_MODE_WIDTH'(LINE_MODE_4)),
      .i_wake          (wake),
      .i_wake_sample   (port_wake_sample),
      .i_resume        (i_resume),
      .i_resume_sample (port_resume_sample),
      .i_abandon       (1'b0),
      .i_rst_n         (rst_n),
      .i_tick          (tick),
      .i_slot          (slot_r),
      .i_window_start  (window_start),
      .i_word_valid    (word_valid),
      .i_word_channel  (word_channel),
      .i_word_index    (word_index),
      .i_word          ('0),
      .i_dly_valid     (dly_valid),
      .o_dly_stop      (dly_stop),
      .i_dly_tag       (dly_tag),
      .i_dly_channel   (dly_channel),
      .i_dly_int       (dly_int),
      .i_dly_phase     (dly_phase),
      .i_dly_weight    (dly_weight),
      .i_dly_fill      (1'b0),
      .o_eng_valid     (),
      .i_eng_stop      (1'b0),
      .o_eng_tag       (),
      .o_eng_channel   (),
      .o_eng_window    (),
      .o_eng_tap_offset(),
      .o_eng_phase     (),
      .o_eng_weight    (),
      .o_eng_fault     (),
      .o_fault_event   ()
  );

  // ==========================================================================
  // Bank ports
  // ==========================================================================

  logic                       bank_en  [NUM_BANKS];
  logic                       bank_we  [NUM_BANKS];
  logic [BANK_ADDR_WIDTH-1:0] bank_addr[NUM_BANKS];

  assign bank_en[0]   = dut.g_bank[0].u_ram.i_en;
  assign bank_we[0]   = dut.g_bank[0].u_ram.i_we;
  assign bank_addr[0] = dut.g_bank[0].u_ram.i_addr;
  assign bank_en[1]   = dut.g_bank[1].u_ram.i_en;
  assign bank_we[1]   = dut.g_bank[1].u_ram.i_we;
  assign bank_addr[1] = dut.g_bank[1].u_ram.i_addr;
  assign bank_en[2]   = dut.g_bank[2].u_ram.i_en;
  assign bank_we[2]   = dut.g_bank[2].u_ram.i_we;
  assign bank_addr[2] = dut.g_bank[2].u_ram.i_addr;

  // ==========================================================================
  // Requests served in time
  // ==========================================================================

  // A weighted request accepted in its own slot is the one whose words are
  // read one period later. The window base is computed here from the lowest
  // delay, independently of the scheduler.
  logic          served_r       [NUM_ACTIVE];
  sample_index_t served_sample_r[NUM_ACTIVE];
  base_t         served_base_r  [NUM_ACTIVE];
  logic          on_time;

  assign on_time = wide_t'(period) == wide_t'(request_sample_r) + wide_t'(ACCEPT_LAG) &&
      slot_r == SLOT_WIDTH'(request_channel_r);

  always_ff @(posedge i_clk) begin
    if (!rst_n || window_start) begin
      for (int a = 0; a < NUM_ACTIVE; a++) begin
        served_r[a] <= 1'b0;
      end
    end else if (request_accept) begin
      for (int a = 0; a < NUM_ACTIVE; a++) begin
        if (request_channel_r == active[a]) begin
          served_r[a] <= on_time && request_weight_r != '0;
          served_sample_r[a] <= request_sample_r;
          served_base_r[a]   <= (base_t'(request_lowest_r) - base_t'(1) + base_t'(request_channel_r)) >>> 3;
        end
      end
    end
  end

  // ==========================================================================
  // Watched word
  // ==========================================================================

  // Identity of the word last written to the watched bank and address in
  // this window
  logic                            watch_written_r;
  channel_t                        watch_channel_r;
  logic     [WORD_INDEX_WIDTH-1:0] watch_index_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || window_start) begin
      watch_written_r <= 1'b0;
    end else if (bank_en[watch_bank] && bank_we[watch_bank] && bank_addr[watch_bank] == watch_addr) begin
      watch_written_r <= 1'b1;
      watch_channel_r <= word_channel;
      watch_index_r   <= word_index;
    end
  end

  // ==========================================================================
  // Fault of each request
  // ==========================================================================

  // The scheduler hands the fault of a request to the issue metadata one
  // cycle before its bank reads.
  logic meta_valid;
  logic meta_fault;
  logic meta_active;
  logic meta_fault_r  [NUM_ACTIVE];
  logic meta_lawful_r [NUM_ACTIVE];
  logic lawful_resume;

  assign meta_valid = dut.u_scheduler.meta_valid;
  assign meta_fault = dut.u_scheduler.meta_fault;
  assign lawful_resume = resume_sample_r == '0 ||
      PERIOD_WIDTH'(resume_sample_r) + PERIOD_WIDTH'(RECORD_LEAD) == PERIOD_WIDTH'(wake_sample_r);

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ACTIVE; a++) begin
      if (meta_valid && dut.u_scheduler.meta_channel == active[a]) begin
        meta_fault_r[a] <= meta_fault;
      end
    end
  end

  always_comb begin
    meta_active = 1'b0;
    for (int a = 0; a < NUM_ACTIVE; a++) begin
      if (dut.u_scheduler.meta_channel == active[a] && served_r[a]) begin
        meta_active = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic  read_active;
  logic  read_served;
  logic  read_fault;
  base_t read_base;
  base_t read_offset;

  always_comb begin
    read_active = 1'b0;
    read_served = 1'b0;
    read_fault  = 1'b0;
    read_base   = '0;
    for (int a = 0; a < NUM_ACTIVE; a++) begin
      if (slot_r == SLOT_WIDTH'(active[a])) begin
        read_active = 1'b1;
        read_served = served_r[a] &&
            wide_t'(period) == wide_t'(served_sample_r[a]) + wide_t'(READ_PERIOD_LAG);
        read_fault = meta_fault_r[a];
        read_base = served_base_r[a];
      end
    end
    read_offset = base_t'(watch_index_r) - read_base;
  end

  logic any_read;

  always_comb begin
    any_read = 1'b0;
    for (int j = 0; j < NUM_BANKS; j++) begin
      any_read = any_read || (bank_en[j] && !bank_we[j]);
    end
  end

  // The job buffer_faults proves the second property with the same
  // helpers, so that each job keeps within its time limit.
`ifndef GMB_FV_BUFFER_FAULTS
  always_comb begin
    if (rst_n) begin
      if (any_read) begin
        a_read_served : assert (read_active && read_served);
      end
      // A faulted request may read any word, and its data is not used
      if (bank_en[watch_bank] && !bank_we[watch_bank] && bank_addr[watch_bank] == watch_addr &&
          !read_fault) begin
        a_read_written : assert (watch_written_r);
        a_read_channel : assert (SLOT_WIDTH'(watch_channel_r) == slot_r);
        a_read_in_window : assert (read_offset >= 0 && read_offset <= 2);
      end
    end
  end
`else
  always_comb begin
    if (rst_n && meta_valid && meta_active && lawful_resume) begin
      a_lawful_not_faulted : assert (!meta_fault);
    end
  end
`endif

  logic request_spread_ok;
  logic request_high_ok;

  always_comb begin
    request_spread_ok = 1'b1;
    request_high_ok   = 1'b1;
    for (int l = 0; l < NUM_LINES; l++) begin
      request_spread_ok = request_spread_ok && request_int_r[l] >= request_lowest_r &&
          request_int_r[l] - request_lowest_r <= DELAY_INT_WIDTH'(MAX_SPREAD_SAMPLES);
      request_high_ok = request_high_ok &&
          wide_t'(request_int_r[l]) <= wide_t'(request_sample_r) + wide_t'(MAX_REL_DELAY);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // The scheduler period, the write pointer and the watched word follow
  // from the harness period. Ring position and counts are kept here as
  // counters, so that no invariant needs a divide.
  localparam int COUNT_WIDTH = PERIOD_WIDTH + 2;
  localparam int PAUSE_WORD = WAKE_PERIOD / SAMPLES_PER_WORD;
  localparam logic [2:0] PAUSE_PHASE = 3'(WAKE_PERIOD % SAMPLES_PER_WORD);
  localparam logic [1:0] PAUSE_BANK = 2'(PAUSE_WORD % NUM_BANKS);
  localparam logic [4:0] PAUSE_ROW = 5'((PAUSE_WORD / NUM_BANKS) % ROWS_PER_CHANNEL);
  localparam int PLACE_SLOTS = 3;

  logic [ COUNT_WIDTH-1:0] written_periods;
  logic [ COUNT_WIDTH-1:0] first_word;
  logic [ COUNT_WIDTH-1:0] ring_position;
  logic [ COUNT_WIDTH-1:0] ring_words;
  logic                    channel_ahead;
  logic                    top_this_turn;
  logic [ COUNT_WIDTH-1:0] top_turn;
  logic [ COUNT_WIDTH-1:0] top_word;
  logic [ COUNT_WIDTH-1:0] top_period;
  logic                    top_written;
  logic                    counting;
  logic [PERIOD_WIDTH-1:0] accept_sample;
  logic [             1:0] ring_bank_r;
  logic [             4:0] ring_row_r;
  logic [PERIOD_WIDTH-1:0] ring_turns_r;
  logic                    resume_period;
  logic                    pointer_paused;
  logic                    pointer_tracks;

  always_ff @(posedge i_clk) begin
    if (!rst_n || window_start) begin
      ring_bank_r  <= '0;
      ring_row_r   <= '0;
      ring_turns_r <= '0;
    end else if (running_r && slot_r == LAST_SLOT && period_r[2:0] == 3'd7 && period_r != '1) begin
      if (ring_bank_r == 2'(NUM_BANKS - 1)) begin
        ring_bank_r <= '0;
        if (ring_row_r == 5'(ROWS_PER_CHANNEL - 1)) begin
          ring_row_r   <= '0;
          ring_turns_r <= ring_turns_r + 1'b1;
        end else begin
          ring_row_r <= ring_row_r + 1'b1;
        end
      end else begin
        ring_bank_r <= ring_bank_r + 1'b1;
      end
    end
  end

  always_comb begin
    written_periods = COUNT_WIDTH'(length_r) + COUNT_WIDTH'(READ_LAG);
    if (COUNT_WIDTH'(period_r) < written_periods) begin
      written_periods = COUNT_WIDTH'(period_r);
    end
    if (!running_r) begin
      written_periods = '0;
    end
    first_word = COUNT_WIDTH'(watch_bank) + COUNT_WIDTH'(NUM_BANKS) * COUNT_WIDTH'(watch_row);
    ring_position = COUNT_WIDTH'(ring_bank_r) + COUNT_WIDTH'(NUM_BANKS) * COUNT_WIDTH'(ring_row_r);
    ring_words = COUNT_WIDTH'(RING_WORDS) * COUNT_WIDTH'(ring_turns_r) + ring_position;

    // The newest word of the watched channel and address up to this period,
    // whether or not the lane wrote it. The channel has completed word
    // (p + c) / 8 - 1 by period p, one more than the slice counter holds
    // when p mod 8 + c reaches 8.
    channel_ahead = 4'(period_r[2:0]) + 4'(watch_channel) >= 4'(SAMPLES_PER_WORD);
    top_this_turn = first_word < ring_position + COUNT_WIDTH'(channel_ahead);
    top_turn = COUNT_WIDTH'(ring_turns_r) - COUNT_WIDTH'(!top_this_turn);
    top_word = first_word + COUNT_WIDTH'(RING_WORDS) * top_turn;
    top_period = (top_word << 3) - COUNT_WIDTH'(watch_channel) + COUNT_WIDTH'(SAMPLES_PER_WORD - 1);
    top_written = (top_this_turn || ring_turns_r != '0) && top_period < written_periods &&
        (resume_sample_r == '0 || top_period < COUNT_WIDTH'(WAKE_PERIOD) ||
         top_period >= COUNT_WIDTH'(resume_sample_r) + COUNT_WIDTH'(SAMPLES_PER_WORD - 1));
    counting = running_r && period_r != '1;

    // The pointer holds the place of period WAKE_PERIOD through the pause
    // and is placed in the third cycle of period R.
    resume_period = resume_sample_r != '0 && period_r == PERIOD_WIDTH'(resume_sample_r);
    pointer_paused = paused || (recording && resume_period && slot_r < SLOT_WIDTH'(PLACE_SLOTS));
    pointer_tracks = recording && !pointer_paused;

    accept_sample = period_r - PERIOD_WIDTH'(ACCEPT_LAG);
    if (period_r >= PERIOD_WIDTH'(ACCEPT_LAG + (2 ** (PERIOD_WIDTH - 1)) - 1)) begin
      accept_sample = PERIOD_WIDTH'((2 ** (PERIOD_WIDTH - 1)) - 1);
    end
  end

  always_comb begin
    if (rst_n) begin
      inv_watch_choice :
      assert (watch_bank < 2'(NUM_BANKS) &&
          watch_row < 5'(ROWS_PER_CHANNEL) && active[0] != active[1]);
      inv_slot : assert (slot_r <= LAST_SLOT);
      inv_backlog_idle :
      assert (dut.u_scheduler.u_issue.backlog_empty && !dut.u_scheduler.u_issue.lost_r.valid);
      inv_running : assert (dut.u_scheduler.running_r == awake_r);
      inv_awake :
      assert (!window_awake_r || (running_r && awake_r &&
          period_r >= PERIOD_WIDTH'(wake_sample_r) + PERIOD_WIDTH'(WAKE_PERIOD)));
      if (running_r) begin
        inv_window_choice :
        assert (wake_sample_r < length_r && (resume_sample_r == '0 ||
            (PERIOD_WIDTH'(resume_sample_r) > PERIOD_WIDTH'(WAKE_PERIOD) &&
             PERIOD_WIDTH'(resume_sample_r) < PERIOD_WIDTH'(length_r) + PERIOD_WIDTH'(READ_LAG))));
      end
      if (window_awake_r) begin
        inv_resume_latched :
        assert (dut.u_scheduler.u_address.resume_r == resume_sample_r &&
            dut.u_scheduler.u_address.resume_on_r == (resume_sample_r != '0));
      end
      if (!requests_done_r) begin
        inv_next_after_wake : assert (next_sample_r >= wake_sample_r);
      end
      if (request_valid_r) begin
        inv_request_after_wake : assert (request_sample_r >= wake_sample_r);
      end
      inv_served_after_wake :
      assert ((!served_r[0] || served_sample_r[0] >= wake_sample_r) &&
          (!served_r[1] || served_sample_r[1] >= wake_sample_r));
      inv_request_awake : assert (!request_valid_r || window_awake_r);
      inv_served_awake : assert (window_awake_r || (!served_r[0] && !served_r[1]));
      if (window_awake_r) begin
        inv_accept_sample : assert (dut.u_scheduler.accept_sample_r == accept_sample);
      end
      if (running_r) begin
        inv_ring_range :
        assert (ring_bank_r < 2'(NUM_BANKS) && ring_row_r < 5'(ROWS_PER_CHANNEL) &&
            ring_turns_r < PERIOD_WIDTH'(256));
      end
      if (counting) begin
        inv_ring_words : assert (ring_words == COUNT_WIDTH'(period_r >> 3));
      end
      if (pointer_tracks) begin
        inv_write_phase : assert (dut.group_phase_r == period_r[2:0]);
        inv_write_bank : assert (dut.write_bank_r == ring_bank_r);
        inv_write_row : assert (dut.write_row_r == ring_row_r);
      end
      if (pointer_paused) begin
        inv_pause_place :
        assert (dut.group_phase_r == PAUSE_PHASE && dut.write_bank_r == PAUSE_BANK &&
            dut.write_row_r == PAUSE_ROW);
      end
      inv_digits_stage :
      assert (dut.digits_valid_r == (recording && resume_period && slot_r == SLOT_WIDTH'(1)));
      inv_place_stage :
      assert (dut.place_valid_r == (recording && resume_period && slot_r == SLOT_WIDTH'(2)));
      if (watch_written_r) begin
        inv_watch_channel : assert (watch_channel_r == watch_channel);
      end
      if (counting && top_written) begin
        inv_watch_identity : assert (watch_written_r && COUNT_WIDTH'(watch_index_r) == top_word);
      end
      inv_length :
      assert (length_r <= SAMPLE_INDEX_WIDTH'(MAX_WINDOW) && (!running_r || length_r != '0));
      if (request_valid_r) begin
        inv_request_range : assert (request_sample_r < length_r);
      end
      if (!requests_done_r) begin
        inv_next_range : assert (next_sample_r < length_r);
      end
      if (served_r[0] || served_r[1]) begin
        inv_served_range :
        assert ((!served_r[0] || served_sample_r[0] < length_r) &&
            (!served_r[1] || served_sample_r[1] < length_r));
      end
      if (request_valid_r) begin
        inv_request_order :
        assert ({request_sample_r, request_channel_r} + 1'b1 ==
            {next_sample_r, next_channel_r} || requests_done_r);
      end
      if (request_valid_r && request_weight_r != '0) begin
        inv_request_active :
        assert (request_channel_r == active[0] || request_channel_r == active[1]);
        inv_request_low :
        assert (wide_t'(request_lowest_r) + wide_t'(MAX_REL_DELAY) >= wide_t'(request_sample_r));
        inv_request_lowest :
        assert (request_int_r[0] == request_lowest_r ||
            request_int_r[1] == request_lowest_r || request_int_r[2] == request_lowest_r ||
            request_int_r[3] == request_lowest_r);
        inv_request_spread : assert (request_spread_ok);
        inv_request_high : assert (request_high_ok);
      end
    end
  end

  always_comb begin
    assume (i_length <= SAMPLE_INDEX_WIDTH'(MAX_WINDOW));
  end

endmodule
