// ============================================================================
// gmb_sample_buffer.sv  Three-bank sample store, windows and engine issue
// ============================================================================

module gmb_sample_buffer
  import gmb_pkg::*;
#(
    parameter  int MAX_LINES        = NUM_LINES,
    localparam int NUM_GROUPS       = MAX_LINES / LINES_PER_GROUP,
    localparam int CHANNEL_WIDTH    = $clog2(CHANNELS_PER_SLICE),
    localparam int WORD_INDEX_WIDTH = 12
) (
    input  logic                                 i_clk,
    input  logic                                 i_record_clk,
    input  logic                                 i_compute_clk,
    input  logic          [      MAX_GROUPS-1:1] i_group_clk,
    input  logic                                 i_rst_n,
    // Line mode of the window
    input  logic          [ LINE_MODE_WIDTH-1:0] i_line_mode,
    // Time base and window
    input  logic                                 i_tick,
    input  logic          [      SLOT_WIDTH-1:0] i_slot,
    input  logic                                 i_window_start,
    input  logic                                 i_wake,
    input  sample_index_t                        i_wake_sample,
    input  logic                                 i_resume,
    input  sample_index_t                        i_resume_sample,
    input  logic                                 i_abandon,
    // Words from the ingress lane
    input  logic                                 i_word_valid,
    input  logic          [   CHANNEL_WIDTH-1:0] i_word_channel,
    input  logic          [WORD_INDEX_WIDTH-1:0] i_word_index,
    input  word_t                                i_word,
    // Delay requests
    input  logic                                 i_dly_valid,
    output logic                                 o_dly_stop,
    input  tag_t                                 i_dly_tag,
    input  logic          [   CHANNEL_WIDTH-1:0] i_dly_channel,
    input  delay_int_t                           i_dly_int       [MAX_LINES],
    input  phase_t                               i_dly_phase     [MAX_LINES],
    input  weight_t                              i_dly_weight,
    input  logic                                 i_dly_fill,
    // Line engines
    output logic                                 o_eng_valid,
    input  logic                                 i_eng_stop,
    output tag_t                                 o_eng_tag,
    output logic          [   CHANNEL_WIDTH-1:0] o_eng_channel,
    output window_t       [      NUM_GROUPS-1:0] o_eng_window,
    output logic          [TAP_OFFSET_WIDTH-1:0] o_eng_tap_offset[MAX_LINES],
    output phase_t                               o_eng_phase     [MAX_LINES],
    output weight_t                              o_eng_weight,
    output logic                                 o_eng_fault,
    // Error event
    output logic                                 o_fault_event
);

  localparam int BANK_WIDTH = $clog2(NUM_BANKS);
  localparam int ROW_WIDTH = $clog2(ROWS_PER_CHANNEL);
  localparam int GROUP_WIDTH = $clog2(CHANNELS_PER_SLICE);
  localparam logic [SLOT_WIDTH-1:0] WRITE_SLOT_INDEX = SLOT_WIDTH'(WRITE_SLOT);

  typedef logic [TAP_OFFSET_WIDTH-1:0] tap_offset_t;

  if (MAX_LINES != NUM_LINES && MAX_LINES != 2 * NUM_LINES && MAX_LINES != 4 * NUM_LINES) begin : g_bad_lines
    $error("gmb_sample_buffer: MAX_LINES must be 4, 8 or 16");
  end

  typedef struct packed {
    logic [CHANNEL_WIDTH-1:0]    channel;
    tag_t                        tag;
    tap_offset_t [MAX_LINES-1:0] tap_offset;
    phase_t [MAX_LINES-1:0]      phase;
    weight_t                     weight;
    logic                        fault;
  } issue_t;

  // ==========================================================================
  // Write pointer
  // ==========================================================================

  // Channel 7 - (p mod 8) completes word p / 8 in period p, so one bank and
  // row counter serves the whole slice and steps after every eighth period.
  logic [GROUP_WIDTH-1:0] group_phase_r;
  logic [ BANK_WIDTH-1:0] write_bank_r;
  logic [  ROW_WIDTH-1:0] write_row_r;
  logic                   period_end;

  assign period_end = (i_slot == WRITE_SLOT_INDEX);

  // Resume word split, three stages from the tick of the resume period.
  // No word is written before slot 8, so the pointer is placed in time.
  logic         digits_valid_r;
  logic         place_valid_r;
  word_digits_t resume_digits_r;
  word_place_t  resume_place_r;

  always_ff @(posedge i_record_clk) begin
    if (!i_rst_n) begin
      digits_valid_r <= 1'b0;
      place_valid_r  <= 1'b0;
    end else begin
      digits_valid_r <= i_resume;
      place_valid_r  <= digits_valid_r;
    end
  end

  always_ff @(posedge i_record_clk) begin
    if (i_resume) begin
      resume_digits_r <= word_digits(PLACE_WORD_WIDTH'(i_resume_sample >> GROUP_WIDTH));
    end
    if (digits_valid_r) begin
      resume_place_r <= word_place(resume_digits_r);
    end
  end

  always_ff @(posedge i_record_clk) begin
    if (!i_rst_n || i_window_start) begin
      group_phase_r <= '0;
      write_bank_r  <= '0;
      write_row_r   <= '0;
    end else if (place_valid_r) begin
      group_phase_r <= i_resume_sample[GROUP_WIDTH-1:0];
      write_bank_r  <= resume_place_r.bank;
      write_row_r   <= wrap_row(resume_place_r.row);
    end else if (period_end) begin
      group_phase_r <= group_phase_r + 1'b1;
      if (group_phase_r == '1) begin
        if (write_bank_r == BANK_WIDTH'(NUM_BANKS - 1)) begin
          write_bank_r <= '0;
          write_row_r  <= (write_row_r == ROW_WIDTH'(ROWS_PER_CHANNEL - 1)) ? '0 : write_row_r + 1'b1;
        end else begin
          write_bank_r <= write_bank_r + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Read scheduler
  // ==========================================================================

  logic                              read_en         [ NUM_BANKS];
  logic        [BANK_ADDR_WIDTH-1:0] read_addr       [ NUM_BANKS];
  logic                              load_valid;
  logic        [  CHANNEL_WIDTH-1:0] load_channel;
  logic                              load_fill;
  logic        [     BANK_WIDTH-1:0] load_bank;
  logic                              load_zero_base;
  logic                              issue_valid;
  logic                              issue_stop;
  issue_t                            issue;
  tap_offset_t                       issue_tap_offset[ MAX_LINES];
  phase_t                            issue_phase     [ MAX_LINES];
  word_t                             bank_rdata      [ NUM_BANKS];
  logic                              multi;
  window_t                           group_window    [NUM_GROUPS];

  gmb_read_scheduler #(
      .MAX_LINES(MAX_LINES)
  ) u_scheduler (
      .i_clk             (i_compute_clk),
      .i_group_clk       (i_group_clk),
      .i_rst_n           (i_rst_n),
      .i_line_mode       (i_line_mode),
      .i_slot            (i_slot),
      .i_wake            (i_wake),
      .i_wake_sample     (i_wake_sample),
      .i_resume_sample   (i_resume_sample),
      .i_abandon         (i_abandon),
      .i_dly_valid       (i_dly_valid),
      .o_dly_stop        (o_dly_stop),
      .i_dly_tag         (i_dly_tag),
      .i_dly_channel     (i_dly_channel),
      .i_dly_int         (i_dly_int),
      .i_dly_phase       (i_dly_phase),
      .i_dly_weight      (i_dly_weight),
      .i_dly_fill        (i_dly_fill),
      .o_read_en         (read_en),
      .o_read_addr       (read_addr),
      .i_bank_rdata      (bank_rdata),
      .o_load_valid      (load_valid),
      .o_load_channel    (load_channel),
      .o_load_fill       (load_fill),
      .o_load_bank       (load_bank),
      .o_load_zero_base  (load_zero_base),
      .o_multi           (multi),
      .i_window_channel  (issue.channel),
      .o_group_window    (group_window),
      .o_issue_valid     (issue_valid),
      .i_issue_stop      (issue_stop),
      .o_issue_channel   (issue.channel),
      .o_issue_tag       (issue.tag),
      .o_issue_tap_offset(issue_tap_offset),
      .o_issue_phase     (issue_phase),
      .o_issue_weight    (issue.weight),
      .o_issue_fault     (issue.fault),
      .o_fault_event     (o_fault_event)
  );

  always_comb begin
    for (int l = 0; l < MAX_LINES; l++) begin
      issue.tap_offset[l] = issue_tap_offset[l];
      issue.phase[l]      = issue_phase[l];
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic [BANK_ADDR_WIDTH-1:0] write_addr;

  assign write_addr = BANK_ADDR_WIDTH'(i_word_channel) * BANK_ADDR_WIDTH'(ROWS_PER_CHANNEL) +
      BANK_ADDR_WIDTH'(write_row_r);

  for (genvar j = 0; j < NUM_BANKS; j++) begin : g_bank
    logic write;

    assign write = i_word_valid && write_bank_r == BANK_WIDTH'(j);

    gmb_ram_1rw #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (write || read_en[j]),
        .i_we   (write),
        .i_addr (write ? write_addr : read_addr[j]),
        .i_wdata(i_word),
        .o_rdata(bank_rdata[j])
    );
  end

  // ==========================================================================
  // Window registers
  // ==========================================================================

  window_t window_r[CHANNELS_PER_SLICE];
  word_t base_word;
  word_t middle_word;
  word_t top_word;

  // Word b sits in the base bank and the next two words follow it around
  // the banks. Word -1 is never fetched and reads as zero.
  always_comb begin
    case (load_bank)
      2'd1: begin
        base_word   = bank_rdata[1];
        middle_word = bank_rdata[2];
        top_word    = bank_rdata[0];
      end
      2'd2: begin
        base_word   = bank_rdata[2];
        middle_word = bank_rdata[0];
        top_word    = bank_rdata[1];
      end
      default: begin
        base_word   = bank_rdata[0];
        middle_word = bank_rdata[1];
        top_word    = bank_rdata[2];
      end
    endcase
    if (load_zero_base) begin
      base_word = '0;
    end
  end

  for (genvar c = 0; c < CHANNELS_PER_SLICE; c++) begin : g_window
    always_ff @(posedge i_compute_clk) begin
      if (load_valid && load_channel == CHANNEL_WIDTH'(c)) begin
        if (load_fill) begin
          window_r[c] <= {top_word, middle_word, base_word};
        end else begin
          window_r[c] <= {top_word, window_r[c][WINDOW_WORDS*WORD_WIDTH-1:WORD_WIDTH]};
        end
      end
    end
  end

  // ==========================================================================
  // Engine issue
  // ==========================================================================

  logic        eng_valid_r;
  logic        eng_fault_r;
  window_t     eng_window_r;
  tap_offset_t eng_tap_offset_r[NUM_LINES];
  phase_t      eng_phase_r     [NUM_LINES];

  assign issue_stop = eng_valid_r && i_eng_stop;

  always_ff @(posedge i_compute_clk) begin
    if (!i_rst_n || i_abandon) begin
      eng_valid_r <= 1'b0;
      eng_fault_r <= 1'b0;
    end else if (!issue_stop) begin
      eng_valid_r <= issue_valid;
      eng_fault_r <= issue_valid && issue.fault;
    end
  end

  // Operands of a zero-weight channel hold their previous value
  always_ff @(posedge i_compute_clk) begin
    if (issue_valid) begin
      o_eng_tag     <= issue.tag;
      o_eng_channel <= issue.channel;
      o_eng_weight  <= issue.weight;
      if (issue.weight != '0) begin
        eng_window_r <= multi ? group_window[0] : window_r[issue.channel];
        for (int l = 0; l < NUM_LINES; l++) begin
          eng_tap_offset_r[l] <= issue.tap_offset[l];
          eng_phase_r[l]      <= issue.phase[l];
        end
      end
    end
  end

  assign o_eng_valid     = eng_valid_r;
  assign o_eng_fault     = eng_fault_r;
  assign o_eng_window[0] = eng_window_r;

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_eng_line
    assign o_eng_tap_offset[l] = eng_tap_offset_r[l];
    assign o_eng_phase[l]      = eng_phase_r[l];
  end

  // Operands of groups 1 to 3 on their own clocks
  for (genvar g = 1; g < NUM_GROUPS; g++) begin : g_eng_group
    window_t     group_window_r;
    tap_offset_t tap_offset_r   [LINES_PER_GROUP];
    phase_t      phase_r        [LINES_PER_GROUP];

    always_ff @(posedge i_group_clk[g]) begin
      if (issue_valid && issue.weight != '0) begin
        group_window_r <= group_window[g];
        for (int j = 0; j < LINES_PER_GROUP; j++) begin
          tap_offset_r[j] <= issue.tap_offset[LINES_PER_GROUP*g+j];
          phase_r[j]      <= issue.phase[LINES_PER_GROUP*g+j];
        end
      end
    end

    assign o_eng_window[g] = group_window_r;

    for (genvar j = 0; j < LINES_PER_GROUP; j++) begin : g_line
      assign o_eng_tap_offset[LINES_PER_GROUP*g+j] = tap_offset_r[j];
      assign o_eng_phase[LINES_PER_GROUP*g+j]      = phase_r[j];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [WORD_INDEX_WIDTH-1:0] write_index_r;

  always_ff @(posedge i_record_clk) begin
    if (!i_rst_n || i_window_start) begin
      write_index_r <= '0;
    end else if (place_valid_r) begin
      write_index_r <= WORD_INDEX_WIDTH'(i_resume_sample >> GROUP_WIDTH);
    end else if (period_end && group_phase_r == '1) begin
      write_index_r <= write_index_r + 1'b1;
    end
  end

  for (genvar j = 0; j < NUM_BANKS; j++) begin : g_bank_checks
    a_one_access_per_cycle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_en[j] && g_bank[j].write));
  end

  a_resume_at_tick :
  assert property (@(posedge i_record_clk) disable iff (!i_rst_n) i_resume |-> i_tick);

  a_pointer_placed_before_write :
  assert property (@(posedge i_record_clk) disable iff (!i_rst_n)
      (i_resume || digits_valid_r || place_valid_r) |-> !period_end && !i_word_valid);

  a_write_in_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_valid |-> period_end);

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word_valid |-> i_word_channel == ~group_phase_r && i_word_index == write_index_r);

  a_tick_in_slot_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tick == (i_slot == '0));

  a_window_start_at_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_start |-> i_tick);

  // Sampled reset in the antecedent, because the edge that ends a one-cycle
  // reset empties the engine input while i_rst_n is already high
  a_engine_hold :
  assert property (@(posedge i_compute_clk) disable iff (!i_rst_n)
      i_rst_n && o_eng_valid && i_eng_stop && !i_abandon |=> o_eng_valid && $stable(
      o_eng_tag
  ) && $stable(
      o_eng_channel
  ) && $stable(
      o_eng_weight
  ) && $stable(
      o_eng_window
  ));

  a_fault_with_transfer :
  assert property (@(posedge i_compute_clk) disable iff (!i_rst_n) o_eng_fault |-> o_eng_valid);

`endif

endmodule
