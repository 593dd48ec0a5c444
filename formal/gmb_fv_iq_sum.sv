// ============================================================================
// gmb_fv_iq_sum.sv  Proof harness, IQ outputs sum their own samples
// ============================================================================

module gmb_fv_iq_sum
  import gmb_pkg::*;
(
    input logic i_clk,

    // Free choices of the solver
    input logic          i_valid,
    input logic          i_record,
    input logic          i_iq,
    input logic          i_decim,
    input logic          i_longer,
    input logic                              i_watch_pick,
    input sample_index_t                     i_watch_sample,
    input logic signed   [IQ_TERM_WIDTH-1:0] i_watch_term
);

  localparam int NUM_RECORDS = LINE_RECORDS;

  typedef logic [IQ_RECORD_WIDTH-1:0] record_t;

  // ==========================================================================
  // Reset
  // ==========================================================================

  // The watched sample and its term are taken in reset and held, which
  // makes them free constants of the run.
  logic                                rst_n = 1'b0;
  sample_index_t                       watch_sample;
  logic signed   [IQ_TERM_WIDTH-1:0] watch_term;

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
    if (!rst_n) begin
      watch_sample   <= i_watch_sample;
      watch_term     <= i_watch_term;
    end
  end

  // ==========================================================================
  // Line tokens
  // ==========================================================================

  // Each record takes its samples in order from 0 to W - 1, interleaved
  // freely with the other record and with gaps of any length. A record
  // has IQ_BRANCH_TAPS outputs, or one more so that a slot is used twice.
  logic          [NUM_RECORDS-1:0] open_r;
  logic          [NUM_RECORDS-1:0] held_r;
  logic          [NUM_RECORDS-1:0] decim_r;
  sample_index_t                   next_r        [NUM_RECORDS];
  sample_index_t                   length_r      [NUM_RECORDS];

  record_t                         record;
  logic                            first;
  logic                            last;
  sample_index_t                   new_length;
  logic                            token_valid;
  sample_index_t                   sample;
  sample_index_t                   length;
  iq_settings_t                    settings;

  assign record = record_t'(i_record);
  assign first = !open_r[record];
  assign new_length = SAMPLE_INDEX_WIDTH'(i_longer ? IQ_BRANCH_TAPS + 1 : IQ_BRANCH_TAPS) << i_decim;
  assign length = first ? new_length : length_r[record];
  assign sample = first ? '0 : next_r[record];
  assign last = sample == length - 1'b1;
  assign token_valid = rst_n && i_valid && (!first || !held_r[record]);
  assign settings = '{
          iq: i_iq,
          decim: IQ_DECIM_WIDTH'(i_decim),
          phase_inc: '0,
          format16: 1'b0,
          bank: 1'b0
      };

  // A record is released when its last token has pushed its entries, which
  // is earlier than the release at the output register and so covers it.
  logic    release_valid;
  record_t release_record;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_r <= '0;
      held_r <= '0;
    end else begin
      if (token_valid) begin
        open_r[record] <= !last;
        next_r[record] <= sample + 1'b1;
        if (first) begin
          held_r[record]   <= 1'b1;
          decim_r[record]  <= i_decim;
          length_r[record] <= new_length;
        end
      end
      if (release_valid) begin
        held_r[release_record] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Watched sample
  // ==========================================================================

  // Every term is zero except those of the watched sample of one IQ record
  // picked by the solver. Every output of that record must then read the
  // rounded watched term exactly where the sample lies in its span, and
  // every other output of any record must read 0.
  logic          watch_used_r;
  logic          watch_active_r;
  record_t       watch_record_r;
  logic          watch_decim_r;
  sample_index_t watch_length_r;
  logic          pick;
  logic          watched;

  assign pick = token_valid && first && i_iq && !watch_used_r && i_watch_pick;
  assign watched = token_valid && sample == watch_sample &&
      (pick || (watch_active_r && !first && record == watch_record_r));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_used_r   <= 1'b0;
      watch_active_r <= 1'b0;
    end else begin
      if (pick) begin
        watch_used_r   <= 1'b1;
        watch_active_r <= 1'b1;
        watch_record_r <= record;
        watch_decim_r  <= i_decim;
        watch_length_r <= new_length;
      end
      if (release_valid && watch_active_r && release_record == watch_record_r) begin
        watch_active_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  // The terms are cut after the multipliers, so the line values and the
  // coefficients are not read.
  gmb_iq_demod dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_line_valid    (token_valid),
      .i_line_record   (record),
      .i_line_first    (first),
      .i_line_last     (last),
      .i_line_sample   (sample),
      .i_line_value    ('0),
      .i_line_settings (settings),
      .i_line_window   ('0),
      .i_line_frame    ('0),
      .i_line_tx_index ('0),
      .i_line_number   ('0),
      .i_line_overlap  (1'b0),
      .i_line_direction('0),
      .i_line_angle    ('0),
      .i_line_length   (length),
      .i_line_status   ('0),
      .i_coeff         ('{default: '0}),
      .o_out_valid     (),
      .o_out_record    (),
      .o_out_open      (),
      .o_out_data      (),
      .o_out_last      (),
      .o_out_value     (),
      .o_out_value_q   (),
      .o_out_saturated (),
      .o_out_format16  (),
      .o_out_iq        (),
      .o_out_decim     (),
      .o_out_window    (),
      .o_out_frame     (),
      .o_out_tx_index  (),
      .o_out_number    (),
      .o_out_overlap   (),
      .o_out_direction (),
      .o_out_angle     (),
      .o_out_length    (),
      .o_out_status    (),
      .o_bank_hold     (),
      .o_ops_increment (),
      .o_sat_increment ()
  );

  // ==========================================================================
  // Terms
  // ==========================================================================

  // The term registers of stage 6 are cut from the multipliers. Where the
  // write mask is set, each takes the watched term t for the watched
  // sample (-t for Q) and zero for every other sample, and zero elsewhere,
  // as the zero coefficient of a branch outside the record gives.
  localparam int TERM_DELAY = IQ_LATENCY - 2;

  typedef logic signed [IQ_TERM_WIDTH-1:0] term_t;

  logic [TERM_DELAY-1:0] watched_r;
  term_t                 term;

  always_ff @(posedge i_clk) begin
    watched_r <= {watched_r[TERM_DELAY-2:0], watched};
  end

  assign term = watched_r[TERM_DELAY-1] ? watch_term : '0;

  always_comb begin
    if (dut.u_filter.i_active[TERM_DELAY-1]) begin
      for (int slot = 0; slot < IQ_BRANCH_TAPS; slot++) begin
        assume (dut.u_filter.s6_term_i_r[slot] == (dut.u_filter.s6_write_r[slot] ? term : '0));
        assume (dut.u_filter.s6_term_q_r[slot] == (dut.u_filter.s6_write_r[slot] ? -term : '0));
      end
    end
  end

  // ==========================================================================
  // Emitted outputs
  // ==========================================================================

  // The entries of a token leave the last stage in order, and the outputs
  // of a record are emitted in order from m = 0, so the harness counts them.
  // The queue behind the last stage is not part of the proof.
  iq_token_t     exit_token;
  logic          [IQ_PUSH_COUNT_WIDTH-1:0] push_count;
  iq_entry_t     push_entry   [IQ_MAX_PUSH];
  sample_index_t emitted_r    [NUM_RECORDS];
  logic          iq_exit;

  assign exit_token     = dut.exit_token;
  assign push_count     = dut.push_count;
  assign push_entry     = dut.push_entry;
  assign iq_exit        = exit_token.valid && exit_token.iq && !exit_token.first;
  assign release_valid  = exit_token.valid && exit_token.last;
  assign release_record = exit_token.record;

  always_ff @(posedge i_clk) begin
    if (exit_token.valid && exit_token.first) begin
      emitted_r[exit_token.record] <= '0;
    end else if (iq_exit) begin
      emitted_r[exit_token.record] <= emitted_r[exit_token.record] + SAMPLE_INDEX_WIDTH'(push_count);
    end
  end

  // Span of output m from the filter sum, samples m D - L D + 1 to m D + L D
  // with L = IQ_LEAD
  sample_index_t outputs;
  logic          watched_record;

  assign outputs        = length_r[exit_token.record] >> decim_r[exit_token.record];
  assign watched_record = watch_active_r && exit_token.record == watch_record_r &&
      watch_sample < watch_length_r;

  // An output that holds the watched term t reads sat((t + 128) >>> 8)
  localparam int ROUND = 1 << (IQ_OUT_SHIFT - 1);
  localparam int OUT_MAX = (1 << (OUT_WIDTH - 1)) - 1;
  localparam int OUT_MIN = -(1 << (OUT_WIDTH - 1));

  int   rounded_i;
  int   rounded_q;
  out_t expected_term_i;
  out_t expected_term_q;

  assign rounded_i = (int'(watch_term) + ROUND) >>> IQ_OUT_SHIFT;
  assign rounded_q = (ROUND - int'(watch_term)) >>> IQ_OUT_SHIFT;
  assign expected_term_i = rounded_i > OUT_MAX ? OUT_WIDTH'(OUT_MAX) :
      (rounded_i < OUT_MIN ? OUT_WIDTH'(OUT_MIN) : OUT_WIDTH'(rounded_i));
  assign expected_term_q = rounded_q > OUT_MAX ? OUT_WIDTH'(OUT_MAX) :
      (rounded_q < OUT_MIN ? OUT_WIDTH'(OUT_MIN) : OUT_WIDTH'(rounded_q));

  // The watched term is 256 or -256, which any lost, repeated or misplaced
  // term changes, or -1, whose low half carries into the high half.
  always_comb begin
    assume (watch_term == IQ_TERM_WIDTH'(256) || watch_term == -IQ_TERM_WIDTH'(256) ||
            watch_term == -IQ_TERM_WIDTH'(1));
  end

  logic [IQ_MAX_PUSH-1:0] watched_entry;
  logic [IQ_MAX_PUSH-1:0] reused_entry;

  for (genvar entry = 0; entry < IQ_MAX_PUSH; entry++) begin : g_entry
    sample_index_t output_index;
    int            span_first;
    int            span_last;
    logic          in_span;
    out_t          expected_i;
    out_t          expected_q;

    assign output_index = emitted_r[exit_token.record] + SAMPLE_INDEX_WIDTH'(entry);
    assign span_first   = ((int'(output_index) - IQ_LEAD) <<< watch_decim_r) + 1;
    assign span_last    = (int'(output_index) + IQ_LEAD) <<< watch_decim_r;
    assign in_span = watched_record && int'(watch_sample) >= span_first && int'(watch_sample) <= span_last;
    assign expected_i = in_span ? expected_term_i : '0;
    assign expected_q = in_span ? expected_term_q : '0;

    assign watched_entry[entry] = rst_n && iq_exit && IQ_PUSH_COUNT_WIDTH'(entry) < push_count && in_span;
    assign reused_entry[entry] = watched_entry[entry] && output_index == SAMPLE_INDEX_WIDTH'(IQ_BRANCH_TAPS);

    always_comb begin
      if (rst_n && iq_exit && IQ_PUSH_COUNT_WIDTH'(entry) < push_count) begin
        a_output_sum : assert (push_entry[entry].value == expected_i && push_entry[entry].value_q == expected_q);
        a_output_count :
        assert (output_index < outputs &&
            push_entry[entry].last == (output_index == outputs - 1'b1) &&
            push_entry[entry].record == exit_token.record && push_entry[entry].data);
      end
    end
  end

  // Reach
  always_comb begin
    c_watched_output : cover (|watched_entry);
    c_watched_reused_slot : cover (|reused_entry);
    c_watched_decimated : cover (|watched_entry && watch_decim_r);
    c_watched_tail : cover (|watched_entry && exit_token.last);
    c_watched_decimated_tail : cover (|watched_entry && watch_decim_r && exit_token.last);
  end

  // Tokens in the two accumulator stages
  localparam int LOW_HALF_STAGE = IQ_LATENCY - 3;
  localparam int HIGH_HALF_STAGE = IQ_LATENCY - 2;

  iq_token_t low_token;
  iq_token_t high_token;

  assign low_token  = dut.token_r[LOW_HALF_STAGE];
  assign high_token = dut.token_r[HIGH_HALF_STAGE];

  always_comb begin
    if (rst_n && low_token.valid && low_token.iq && high_token.valid && high_token.iq) begin
      c_same_record_back_to_back : cover (low_token.record == high_token.record && watch_active_r);
      c_records_alternate : cover (low_token.record != high_token.record && watch_active_r);
    end
  end

  // Every output of a record is emitted by its last token
  always_comb begin
    if (rst_n && iq_exit && exit_token.last) begin
      a_all_emitted : assert (emitted_r[exit_token.record] + SAMPLE_INDEX_WIDTH'(push_count) == outputs);
    end
  end

endmodule
