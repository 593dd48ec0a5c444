// ============================================================================
// gmb_fv_bind_iq.sv  IQ output sums bound into simulation
// ============================================================================

module gmb_fv_bind_iq
  import gmb_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    // Line samples
    input logic                                  i_line_valid,
    input logic          [  IQ_RECORD_WIDTH-1:0] i_line_record,
    input logic                                  i_line_first,
    input logic                                  i_line_last,
    input sample_index_t                         i_line_sample,
    input iq_settings_t                          i_line_settings,
    input sample_index_t                         i_line_length,
    input status_t                               i_line_status,
    input iq_table_t                             i_coeff         [2],
    // Mixer output and IQ tokens of the pipeline
    input out_t                                  i_mixed_i,
    input out_t                                  i_mixed_q,
    input logic          [       IQ_LATENCY-1:0] i_iq_active,
    // Output tokens
    input logic                                  i_out_valid,
    input logic          [  IQ_RECORD_WIDTH-1:0] i_out_record,
    input logic                                  i_out_open,
    input logic                                  i_out_data,
    input logic                                  i_out_last,
    input out_t                                  i_out_value,
    input out_t                                  i_out_value_q,
    input logic                                  i_out_saturated
);

  localparam int MIX_DELAY = IQ_MIX_STAGES + 1;
  localparam int WINDOW_INDEX_WIDTH = $clog2(MAX_WINDOW);
  localparam longint OUT_MAX = (longint'(1) <<< (OUT_WIDTH - 1)) - 1;
  localparam longint OUT_MIN = -(longint'(1) <<< (OUT_WIDTH - 1));

  typedef logic [IQ_RECORD_WIDTH-1:0] record_t;

  typedef struct packed {
    logic          valid;
    logic          iq;
    record_t       record;
    sample_index_t sample;
  } tap_token_t;

  function automatic longint saturate(input longint value);
    if (value > OUT_MAX) begin
      return OUT_MAX;
    end
    if (value < OUT_MIN) begin
      return OUT_MIN;
    end
    return value;
  endfunction

  // ==========================================================================
  // Records
  // ==========================================================================

  // Mode, length, decimation and coefficients of each record, taken with
  // its first token
  logic          [LINE_RECORDS-1:0] iq_r;
  logic          [IQ_DECIM_WIDTH-1:0] decim_r [LINE_RECORDS];
  sample_index_t                     length_r[LINE_RECORDS];
  iq_table_t                         coeff_r [LINE_RECORDS];
  logic                              dropped;

  assign dropped = i_line_first && i_line_last && i_line_status[ST_DROPPED];

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_line_valid && i_line_first) begin
      iq_r[i_line_record]     <= i_line_settings.iq && !dropped;
      decim_r[i_line_record]  <= i_line_settings.decim;
      length_r[i_line_record] <= i_line_length;
      coeff_r[i_line_record]  <= i_coeff[i_line_settings.bank];
    end
  end

  // ==========================================================================
  // Mixed samples
  // ==========================================================================

  // The mixed value of a sample is taken from the mixer output when its
  // token is in stage 4 and stored under its record and sample index.
  tap_token_t delay_r[MIX_DELAY];
  tap_token_t mixed_token;
  out_t       mixed_i_r[LINE_RECORDS][MAX_WINDOW];
  out_t       mixed_q_r[LINE_RECORDS][MAX_WINDOW];

  assign mixed_token = delay_r[MIX_DELAY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < MIX_DELAY; stage++) begin
        delay_r[stage] <= '0;
      end
    end else begin
      delay_r[0] <= '{
          valid: i_line_valid,
          iq: i_line_valid && (i_line_first ? i_line_settings.iq && !dropped : iq_r[i_line_record]),
          record: i_line_record,
          sample: i_line_sample
      };
      for (int stage = 1; stage < MIX_DELAY; stage++) begin
        delay_r[stage] <= delay_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && mixed_token.valid && mixed_token.iq && mixed_token.sample < SAMPLE_INDEX_WIDTH'(MAX_WINDOW)) begin
      mixed_i_r[mixed_token.record][WINDOW_INDEX_WIDTH'(mixed_token.sample)] <= i_mixed_i;
      mixed_q_r[mixed_token.record][WINDOW_INDEX_WIDTH'(mixed_token.sample)] <= i_mixed_q;
    end
  end

  // ==========================================================================
  // Expected outputs
  // ==========================================================================

  // y(m) sums h[k] x(m D + 4 D - k) over the N = 8 D taps, each term
  // rounded down by 8 bits, with x zero outside the record
  sample_index_t output_r[LINE_RECORDS];
  sample_index_t output_index;
  sample_index_t outputs;
  logic          iq_output;
  longint        sum_i;
  longint        sum_q;
  longint        expected_i;
  longint        expected_q;
  logic          expected_saturated;

  assign output_index = output_r[i_out_record];
  assign outputs      = length_r[i_out_record] >> decim_r[i_out_record];
  assign iq_output    = i_out_valid && i_out_data && !i_out_open && iq_r[i_out_record];

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_out_valid) begin
      if (i_out_open) begin
        output_r[i_out_record] <= '0;
      end else if (i_out_data) begin
        output_r[i_out_record] <= output_r[i_out_record] + 1'b1;
      end
    end
  end

  always_comb begin
    int     decimation;
    int     sample;
    longint coeff;

    sum_i      = 0;
    sum_q      = 0;
    decimation = 1 << decim_r[i_out_record];
    if (iq_output) begin
      for (int tap = 0; tap < IQ_BRANCH_TAPS * decimation; tap++) begin
        sample = (int'(output_index) + IQ_LEAD) * decimation - tap;
        coeff  = longint'(coeff_r[i_out_record][tap]);
        if (sample >= 0 && sample < int'(length_r[i_out_record])) begin
          sum_i += (longint'(mixed_i_r[i_out_record][sample]) * coeff) >>> IQ_TERM_SHIFT;
          sum_q += (longint'(mixed_q_r[i_out_record][sample]) * coeff) >>> IQ_TERM_SHIFT;
        end
      end
    end
    expected_i = saturate((sum_i + (longint'(1) <<< (IQ_OUT_SHIFT - 1))) >>> IQ_OUT_SHIFT);
    expected_q = saturate((sum_q + (longint'(1) <<< (IQ_OUT_SHIFT - 1))) >>> IQ_OUT_SHIFT);
    expected_saturated = expected_i != (sum_i + (longint'(1) <<< (IQ_OUT_SHIFT - 1))) >>> IQ_OUT_SHIFT ||
        expected_q != (sum_q + (longint'(1) <<< (IQ_OUT_SHIFT - 1))) >>> IQ_OUT_SHIFT;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_iq_mixed_in_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mixed_token.valid && mixed_token.iq) == i_iq_active[IQ_MIX_STAGES]);

  a_iq_output_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iq_output |-> output_index < outputs && i_out_last == (output_index == outputs - 1'b1));

  a_iq_output_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iq_output |-> longint'(i_out_value) == expected_i && longint'(i_out_value_q) == expected_q);

  a_iq_output_saturated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iq_output |-> i_out_saturated == expected_saturated);

endmodule

// Every IQ demodulator
bind gmb_iq_demod gmb_fv_bind_iq u_fv_bind_iq (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_line_valid   (i_line_valid),
    .i_line_record  (i_line_record),
    .i_line_first   (i_line_first),
    .i_line_last    (i_line_last),
    .i_line_sample  (i_line_sample),
    .i_line_settings(i_line_settings),
    .i_line_length  (i_line_length),
    .i_line_status  (i_line_status),
    .i_coeff        (i_coeff),
    .i_mixed_i      (mixed_i),
    .i_mixed_q      (mixed_q),
    .i_iq_active    (iq_active),
    .i_out_valid    (o_out_valid),
    .i_out_record   (o_out_record),
    .i_out_open     (o_out_open),
    .i_out_data     (o_out_data),
    .i_out_last     (o_out_last),
    .i_out_value    (o_out_value),
    .i_out_value_q  (o_out_value_q),
    .i_out_saturated(o_out_saturated)
);
