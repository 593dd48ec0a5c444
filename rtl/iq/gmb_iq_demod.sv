// ============================================================================
// gmb_iq_demod.sv  IQ demodulator between the corrector and the DMA
// ============================================================================

module gmb_iq_demod
  import gmb_pkg::*;
#(
    parameter int RECORD_WIDTH = $clog2(LINE_RECORDS),
    parameter int NUM_RECORDS  = LINE_RECORDS,
    parameter int LANE_GATE    = 0
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Line samples from the corrector
    input  logic                                  i_line_valid,
    input  logic          [     RECORD_WIDTH-1:0] i_line_record,
    input  logic                                  i_line_first,
    input  logic                                  i_line_last,
    input  sample_index_t                         i_line_sample,
    input  out_t                                  i_line_value,
    input  iq_settings_t                          i_line_settings,
    input  window_id_t                            i_line_window,
    input  logic          [      FRAME_WIDTH-1:0] i_line_frame,
    input  logic          [   TX_INDEX_WIDTH-1:0] i_line_tx_index,
    input  logic          [HEADER_LINE_WIDTH-1:0] i_line_number,
    input  logic                                  i_line_overlap,
    input  logic          [                 15:0] i_line_direction,
    input  sine_t                                 i_line_angle,
    input  sample_index_t                         i_line_length,
    input  status_t                               i_line_status,
    input  lane_fields_t                          i_line_fields,
    // Filter coefficients of both banks
    input  iq_table_t                             i_coeff         [2],
    // Tokens to the output DMA
    output logic                                  o_out_valid,
    output logic          [     RECORD_WIDTH-1:0] o_out_record,
    output logic                                  o_out_open,
    output logic                                  o_out_data,
    output logic                                  o_out_last,
    output out_t                                  o_out_value,
    output out_t                                  o_out_value_q,
    output logic                                  o_out_saturated,
    output logic                                  o_out_format16,
    output logic                                  o_out_iq,
    output logic          [   IQ_DECIM_WIDTH-1:0] o_out_decim,
    output window_id_t                            o_out_window,
    output logic          [      FRAME_WIDTH-1:0] o_out_frame,
    output logic          [   TX_INDEX_WIDTH-1:0] o_out_tx_index,
    output logic          [HEADER_LINE_WIDTH-1:0] o_out_number,
    output logic                                  o_out_overlap,
    output logic          [                 15:0] o_out_direction,
    output sine_t                                 o_out_angle,
    output sample_index_t                         o_out_length,
    output status_t                               o_out_status,
    output lane_fields_t                          o_out_fields,
    // Bank hold and events
    output logic          [                  1:0] o_bank_hold,
    output logic          [IQ_OPS_STEP_WIDTH-1:0] o_ops_increment,
    output logic          [IQ_SAT_STEP_WIDTH-1:0] o_sat_increment
);

  localparam int STAGES = IQ_LATENCY;
  localparam int LAST_STAGE = STAGES - 1;
  localparam int LOW_HALF_STAGE = 6;
  localparam int HIGH_HALF_STAGE = 7;
  localparam int RING_DEPTH = STAGES - 1;
  localparam int RING_INDEX_WIDTH = $clog2(RING_DEPTH);

  typedef logic [IQ_RECORD_WIDTH-1:0] record_t;
  typedef logic [RING_INDEX_WIDTH-1:0] ring_index_t;
  typedef logic [IQ_PUSH_COUNT_WIDTH-1:0] count_t;

  record_t line_record;
  logic    capture;
  logic    dropped;

  assign line_record = i_line_record;
  assign capture     = i_rst_n && i_line_valid;
  assign dropped     = i_line_first && i_line_last && i_line_status[ST_DROPPED];

  // ==========================================================================
  // Lane clock
  // ==========================================================================

  // Lane 1 runs on a gate of its own. An arriving token, which comes from a
  // corrector register, opens it for the edge that captures the token, and
  // anything left in the lane keeps it open.
  logic lane_clk;
  logic lane_busy;

  if (LANE_GATE != 0) begin : g_lane_gate
    gmb_clock_gate u_lane_gate (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_line_valid || lane_busy),
        .o_gclk (lane_clk)
    );
  end else begin : g_free_clock
    logic unused_busy;

    assign lane_clk    = i_clk;
    assign unused_busy = lane_busy;
  end

  // ==========================================================================
  // Record table
  // ==========================================================================

  // A record is open from its first to its last token and held until its
  // last entry has left the output register.
  logic         [NUM_RECORDS-1:0] open_r;
  logic         [NUM_RECORDS-1:0] held_r;
  iq_settings_t                   settings_r     [NUM_RECORDS];
  iq_header_t                     header_r       [NUM_RECORDS];
  record_t                        out_record;
  logic                           release_record;

  assign release_record = o_out_valid && o_out_last;

  always_ff @(posedge lane_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      held_r <= '0;
    end else begin
      for (int record = 0; record < NUM_RECORDS; record++) begin
        if (i_line_valid && (line_record == IQ_RECORD_WIDTH'(record))) begin
          if (i_line_first) begin
            open_r[record] <= !i_line_last;
          end else if (i_line_last) begin
            open_r[record] <= 1'b0;
          end
        end
        if (i_line_valid && i_line_first && (line_record == IQ_RECORD_WIDTH'(record))) begin
          held_r[record] <= 1'b1;
        end else if (release_record && (out_record == IQ_RECORD_WIDTH'(record))) begin
          held_r[record] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge lane_clk) begin
    for (int record = 0; record < NUM_RECORDS; record++) begin
      if (capture && i_line_first && (line_record == IQ_RECORD_WIDTH'(record))) begin
        settings_r[record] <= i_line_settings;
        header_r[record] <= '{
            window: i_line_window,
            frame: i_line_frame,
            tx_index: i_line_tx_index,
            number: i_line_number,
            overlap: i_line_overlap,
            direction: i_line_direction,
            angle: i_line_angle,
            length: i_line_length,
            status: i_line_status,
            fields: i_line_fields
        };
      end else if (capture && i_line_last && (line_record == IQ_RECORD_WIDTH'(record))) begin
        header_r[record].status <= i_line_status;
        header_r[record].fields.incomplete <= i_line_fields.incomplete;
      end
    end
  end

  // ==========================================================================
  // Input register
  // ==========================================================================

  // A first token brings its record's settings, every later token reads
  // them from the table.
  iq_settings_t  entry_settings;
  sample_index_t entry_length;

  iq_token_t     token_r        [STAGES];
  sample_index_t sample_r;
  out_t          value_r;
  iq_settings_t  settings_in_r;
  sample_index_t length_r;

  iq_settings_t  table_settings;
  sample_index_t table_length;

  always_comb begin
    table_settings = '0;
    table_length   = '0;
    for (int record = 0; record < NUM_RECORDS; record++) begin
      if (line_record == IQ_RECORD_WIDTH'(record)) begin
        table_settings = settings_r[record];
        table_length   = header_r[record].length;
      end
    end
  end

  assign entry_settings = i_line_first ? i_line_settings : table_settings;
  assign entry_length   = i_line_first ? i_line_length : table_length;

  always_ff @(posedge lane_clk) begin
    if (!i_rst_n) begin
      token_r[0] <= '0;
    end else if (i_line_valid) begin
      token_r[0] <= '{
          valid: 1'b1,
          iq: entry_settings.iq && !dropped,
          data: !entry_settings.iq && !dropped,
          first: i_line_first,
          last: i_line_last,
          record: line_record
      };
    end else begin
      token_r[0].valid <= 1'b0;
    end
  end

  always_ff @(posedge lane_clk) begin
    if (capture) begin
      sample_r      <= i_line_sample;
      value_r       <= i_line_value;
      settings_in_r <= entry_settings;
      length_r      <= entry_length;
    end
  end

  // ==========================================================================
  // Token pipeline
  // ==========================================================================

  logic [STAGES-1:0] iq_active;

  always_ff @(posedge lane_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage < STAGES; stage++) begin
        token_r[stage] <= '0;
      end
    end else begin
      for (int stage = 1; stage < STAGES; stage++) begin
        if (token_r[stage-1].valid) begin
          token_r[stage] <= token_r[stage-1];
        end else begin
          token_r[stage].valid <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      iq_active[stage] = token_r[stage].valid && token_r[stage].iq;
    end
  end

  // RF samples wait in a ring of eight entries addressed by a free-running
  // count, which returns to the same entry exactly when the token reaches
  // the last stage.
  ring_index_t ring_index_r;
  out_t        ring_r       [RING_DEPTH];
  out_t        ring_value;

  assign ring_value = ring_r[ring_index_r];

  always_ff @(posedge lane_clk) begin
    if (!i_rst_n) begin
      ring_index_r <= '0;
    end else begin
      ring_index_r <= ring_index_r + 1'b1;
    end
  end

  always_ff @(posedge lane_clk) begin
    if (token_r[0].valid && token_r[0].data) begin
      ring_r[ring_index_r] <= value_r;
    end
  end

  // ==========================================================================
  // Gated clock
  // ==========================================================================

  logic iq_clk;
  logic gate_enable;

  assign gate_enable = |iq_active;

  gmb_clock_gate u_gate (
      .i_clk  (lane_clk),
      .i_rst_n(i_rst_n),
      .i_en   (gate_enable),
      .o_gclk (iq_clk)
  );

  // ==========================================================================
  // Mixer and filter
  // ==========================================================================

  out_t                           mixed_i;
  out_t                           mixed_q;
  count_t                         emit_count;
  out_t                           emit_i         [IQ_MAX_PUSH];
  out_t                           emit_q         [IQ_MAX_PUSH];
  logic   [      IQ_MAX_PUSH-1:0] emit_saturated;
  logic   [IQ_OPS_STEP_WIDTH-1:0] ops_count;
  logic   [IQ_SAT_STEP_WIDTH-1:0] sat_count;

  gmb_iq_mixer u_mixer (
      .i_clk      (iq_clk),
      .i_rst_n    (i_rst_n),
      .i_active   (iq_active[IQ_MIX_STAGES-1:0]),
      .i_sample   (sample_r),
      .i_phase_inc(settings_in_r.phase_inc),
      .i_value    (value_r),
      .o_mixed_i  (mixed_i),
      .o_mixed_q  (mixed_q)
  );

  gmb_iq_filter #(
      .NUM_RECORDS(NUM_RECORDS)
  ) u_filter (
      .i_clk           (iq_clk),
      .i_rst_n         (i_rst_n),
      .i_active        (iq_active),
      .i_sample        (sample_r),
      .i_decim         (settings_in_r.decim),
      .i_bank          (settings_in_r.bank),
      .i_length        (length_r),
      .i_first         (token_r[0].first),
      .i_last          (token_r[0].last),
      .i_low_record    (token_r[LOW_HALF_STAGE].record),
      .i_high_record   (token_r[HIGH_HALF_STAGE].record),
      .i_coeff         (i_coeff),
      .i_mixed_i       (mixed_i),
      .i_mixed_q       (mixed_q),
      .o_emit_count    (emit_count),
      .o_emit_i        (emit_i),
      .o_emit_q        (emit_q),
      .o_emit_saturated(emit_saturated),
      .o_ops_count     (ops_count),
      .o_sat_count     (sat_count)
  );

  // ==========================================================================
  // Queue entries
  // ==========================================================================

  // The entry of an open token, an RF sample or a regular output goes
  // first, the tail outputs after it.
  iq_token_t exit_token;
  count_t    push_count;
  iq_entry_t push_entry [IQ_MAX_PUSH];

  assign exit_token = token_r[LAST_STAGE];

  always_comb begin
    push_count = '0;
    for (int entry = 0; entry < IQ_MAX_PUSH; entry++) begin
      push_entry[entry] = '{
          record: exit_token.record,
          open: 1'b0,
          data: 1'b1,
          last: exit_token.last && (count_t'(entry + 1) == emit_count),
          saturated: emit_saturated[entry],
          value: emit_i[entry],
          value_q: emit_q[entry]
      };
    end
    if (exit_token.valid) begin
      if (exit_token.iq && !exit_token.first) begin
        push_count = emit_count;
      end else begin
        push_count = count_t'(1);
        push_entry[0] = '{
            record: exit_token.record,
            open: exit_token.first,
            data: exit_token.data,
            last: exit_token.last,
            saturated: 1'b0,
            value: exit_token.data ? ring_value : '0,
            value_q: '0
        };
      end
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================

  iq_entry_t    out_entry;
  iq_settings_t out_settings;
  iq_header_t   out_header;

  logic queue_busy;

  gmb_iq_queue #(
      .NUM_RECORDS(NUM_RECORDS)
  ) u_queue (
      .i_clk       (lane_clk),
      .i_rst_n     (i_rst_n),
      .i_push_count(push_count),
      .i_push_entry(push_entry),
      .i_settings  (settings_r),
      .i_header    (header_r),
      .o_valid     (o_out_valid),
      .o_entry     (out_entry),
      .o_settings  (out_settings),
      .o_header    (out_header),
      .o_busy      (queue_busy)
  );

  assign out_record      = out_entry.record;
  assign o_out_record    = out_entry.record;
  assign o_out_open      = out_entry.open;
  assign o_out_data      = out_entry.data;
  assign o_out_last      = out_entry.last;
  assign o_out_value     = out_entry.value;
  assign o_out_value_q   = out_entry.value_q;
  assign o_out_saturated = out_entry.saturated;
  assign o_out_format16  = out_settings.format16;
  assign o_out_iq        = out_settings.iq;
  assign o_out_decim     = out_settings.decim;
  assign o_out_window    = out_header.window;
  assign o_out_frame     = out_header.frame;
  assign o_out_tx_index  = out_header.tx_index;
  assign o_out_number    = out_header.number;
  assign o_out_overlap   = out_header.overlap;
  assign o_out_direction = out_header.direction;
  assign o_out_angle     = out_header.angle;
  assign o_out_length    = out_header.length;
  assign o_out_status    = out_header.status;
  assign o_out_fields    = out_header.fields;

  // ==========================================================================
  // Bank hold and counts
  // ==========================================================================

  always_comb begin
    o_bank_hold = '0;
    for (int record = 0; record < NUM_RECORDS; record++) begin
      if (held_r[record]) begin
        o_bank_hold[settings_r[record].bank] = 1'b1;
      end
    end
  end

  always_ff @(posedge lane_clk) begin
    if (!i_rst_n) begin
      o_ops_increment <= '0;
      o_sat_increment <= '0;
    end else begin
      o_ops_increment <= ops_count;
      o_sat_increment <= sat_count;
    end
  end

  // Anything in the lane keeps its clock running
  logic any_stage;

  always_comb begin
    any_stage = 1'b0;
    for (int stage = 0; stage < STAGES; stage++) begin
      any_stage = any_stage || token_r[stage].valid;
    end
  end

  assign lane_busy = (|held_r) || any_stage || queue_busy || o_out_valid || (o_ops_increment != '0) ||
      (o_sat_increment != '0);

  // Settings that the pipeline or the output does not read
  logic unused_settings;
  assign unused_settings = ^{settings_in_r.iq, settings_in_r.format16, out_settings.phase_inc, out_settings.bank};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (IQ_LATENCY > IQ_MAX_LATENCY) begin : g_latency_check
    $error("IQ_LATENCY exceeds the latency bound");
  end

  if (RECORD_WIDTH != IQ_RECORD_WIDTH) begin : g_record_check
    $error("RECORD_WIDTH must equal IQ_RECORD_WIDTH");
  end

  if (NUM_RECORDS > 2 ** IQ_RECORD_WIDTH) begin : g_records_check
    $error("NUM_RECORDS exceeds the record field");
  end

  if (HEADER_LINE_WIDTH != LINE_NUMBER_WIDTH) begin : g_line_width_check
    $error("HEADER_LINE_WIDTH must equal LINE_NUMBER_WIDTH");
  end

  if (2 ** RING_INDEX_WIDTH != RING_DEPTH) begin : g_ring_check
    $error("the RF ring depth must be a power of two");
  end

  if (NUM_RECORDS < 2 ** RECORD_WIDTH) begin : g_record_range
    a_record_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_line_valid |-> i_line_record < RECORD_WIDTH'(NUM_RECORDS));
  end

  a_first_finds_record_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid && i_line_first |-> !open_r[line_record]);

  a_not_reopened_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid && i_line_first |-> !held_r[line_record]);

  a_token_of_open_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid && !i_line_first |-> open_r[line_record]);

  a_first_at_sample_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid && i_line_first && !dropped |-> i_line_sample == '0);

  a_dropped_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid && i_line_status[ST_DROPPED] |-> i_line_first && i_line_last);

  a_sample_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid && !dropped |-> i_line_sample < entry_length);

  a_last_at_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid && !dropped |-> i_line_last == (i_line_sample == entry_length - 1'b1));

  a_iq_length_divisible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid && i_line_first && i_line_settings.iq && !dropped |->
      (i_line_length & SAMPLE_INDEX_WIDTH'((1 << i_line_settings.decim) - 1)) == '0);

  record_t entry_record;
  assign entry_record = token_r[0].record;

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_r[0].valid |-> ##(LAST_STAGE) exit_token.valid && exit_token.record == $past(
      entry_record, LAST_STAGE
  ));

  a_iq_first_emits_open_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exit_token.valid && exit_token.iq && exit_token.first |-> emit_count == '0);

  a_tail_at_last_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exit_token.valid && exit_token.iq && !exit_token.first |->
      (emit_count >= count_t'(IQ_TAIL)) == exit_token.last);

  a_output_of_held_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_valid |-> held_r[out_record]);

  a_output_open_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && o_out_open |-> !o_out_data || !o_out_iq);
`endif

endmodule
