// ============================================================================
// gmb_fv_bind_iq.sv  IQ sum checker and invariants bound into the unit
// ============================================================================

// ACC_SPLIT must equal the bit at which gmb_iq_filter splits its
// accumulators. GMB_FV_IQ_PROOF leaves out the stored samples and output
// sums, which the proof cannot hold.
module gmb_fv_bind_iq
  import gmb_pkg::*;
#(
    parameter int ACC_SPLIT   = 20,
    parameter int NUM_RECORDS = LINE_RECORDS
) (
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    // Line samples
    input logic                                          i_line_valid,
    input logic          [          IQ_RECORD_WIDTH-1:0] i_line_record,
    input logic                                          i_line_first,
    input logic                                          i_line_last,
    input sample_index_t                                 i_line_sample,
    input iq_settings_t                                  i_line_settings,
    input sample_index_t                                 i_line_length,
    input status_t                                       i_line_status,
    input iq_table_t                                     i_coeff         [2],
    // Record table and input register
    input iq_settings_t                                  i_table_settings[NUM_RECORDS],
    input iq_header_t                                    i_table_header  [NUM_RECORDS],
    input sample_index_t                                 i_entry_sample,
    input iq_settings_t                                  i_entry_settings,
    input sample_index_t                                 i_entry_length,
    // Token pipeline, mixer output and IQ stage valids
    input iq_token_t                                     i_token         [IQ_LATENCY],
    input out_t                                          i_mixed_i,
    input out_t                                          i_mixed_q,
    input logic          [               IQ_LATENCY-1:0] i_iq_active,
    // Filter stages 1 to 3
    input sample_index_t                                 i_s1_output,
    input sample_index_t                                 i_s1_outputs,
    input logic          [                          2:0] i_s1_residue,
    input logic          [           IQ_DECIM_WIDTH-1:0] i_s1_decim,
    input logic                                          i_s1_first,
    input logic                                          i_s1_last,
    input logic          [           IQ_BRANCH_TAPS-1:0] i_s2_valid,
    input logic                                          i_s2_regular,
    input logic          [  $clog2(IQ_BRANCH_TAPS)-1:0] i_s2_base,
    input logic          [                          2:0] i_s2_residue,
    input logic                                          i_s2_opening,
    input logic          [           IQ_DECIM_WIDTH-1:0] i_s2_decim,
    input logic                                          i_s2_first,
    input logic                                          i_s2_last,
    input logic          [           IQ_BRANCH_TAPS-1:0] i_s3_valid,
    input logic                                          i_s3_regular,
    input logic          [  $clog2(IQ_BRANCH_TAPS)-1:0] i_s3_base,
    input logic                                          i_s3_opening,
    input logic                                          i_s3_first,
    input logic                                          i_s3_last,
    // Slot masks, emit counts and slot bases of stages 4 to 8
    input logic          [           IQ_BRANCH_TAPS-1:0] i_write         [4:7],
    input logic          [           IQ_BRANCH_TAPS-1:0] i_replace       [4:7],
    input logic          [      IQ_PUSH_COUNT_WIDTH-1:0] i_count         [4:8],
    input logic          [  $clog2(IQ_BRANCH_TAPS)-1:0] i_base          [4:7],
    // Terms of stage 6
    input logic signed   [            IQ_TERM_WIDTH-1:0] i_term_i        [IQ_BRANCH_TAPS],
    input logic signed   [            IQ_TERM_WIDTH-1:0] i_term_q        [IQ_BRANCH_TAPS],
    // Accumulator slots
    input logic          [                ACC_SPLIT-1:0] i_acc_low_i     [NUM_RECORDS] [IQ_BRANCH_TAPS],
    input logic          [                ACC_SPLIT-1:0] i_acc_low_q     [NUM_RECORDS] [IQ_BRANCH_TAPS],
    input logic          [   IQ_ACC_WIDTH-ACC_SPLIT-1:0] i_acc_high_i    [NUM_RECORDS] [IQ_BRANCH_TAPS],
    input logic          [   IQ_ACC_WIDTH-ACC_SPLIT-1:0] i_acc_high_q    [NUM_RECORDS] [IQ_BRANCH_TAPS],
    // High half inputs of stage 7
    input logic          [           IQ_BRANCH_TAPS-1:0] i_s7_carry_i,
    input logic          [           IQ_BRANCH_TAPS-1:0] i_s7_carry_q,
    input logic signed   [IQ_TERM_WIDTH-ACC_SPLIT-1:0] i_s7_term_i     [IQ_BRANCH_TAPS],
    input logic signed   [IQ_TERM_WIDTH-ACC_SPLIT-1:0] i_s7_term_q     [IQ_BRANCH_TAPS],
    // Output tokens
    input logic                                          i_out_valid,
    input logic          [          IQ_RECORD_WIDTH-1:0] i_out_record,
    input logic                                          i_out_open,
    input logic                                          i_out_data,
    input logic                                          i_out_last,
    input out_t                                          i_out_value,
    input out_t                                          i_out_value_q,
    input logic                                          i_out_saturated
);

  localparam int STAGES = IQ_LATENCY;
  localparam int TAPS = IQ_BRANCH_TAPS;
  localparam int LOW_HALF_STAGE = 6;
  localparam int HIGH_HALF_STAGE = 7;
  localparam int MIX_STAGE = IQ_MIX_STAGES;
  localparam int HIGH_WIDTH = IQ_ACC_WIDTH - ACC_SPLIT;
  localparam logic [IQ_ACC_WIDTH-1:0] ROUND_BIAS = IQ_ACC_WIDTH'(1 << (IQ_OUT_SHIFT - 1));

  typedef logic [IQ_RECORD_WIDTH-1:0] record_t;
  typedef logic signed [IQ_ACC_WIDTH-1:0] acc_t;
  typedef logic [HIGH_WIDTH-1:0] high_t;

  // Sample and output indices with room for the signed span arithmetic
  typedef logic signed [SAMPLE_INDEX_WIDTH+5:0] index_t;
  typedef logic [IQ_DECIM_WIDTH-1:0] decim_t;

  localparam index_t ZERO = '0;
  localparam index_t ONE = index_t'(1);
  localparam index_t LEAD = index_t'(IQ_LEAD);
  localparam index_t SLOT_MASK = index_t'(IQ_BRANCH_TAPS - 1);

  typedef struct packed {
    logic          valid;
    logic          iq;
    logic          data;
    logic          first;
    logic          last;
    record_t       record;
    sample_index_t sample;
  } tap_token_t;

  // ==========================================================================
  // Spans
  // ==========================================================================

  // With u = ceil(x / D), the outputs whose spans hold sample x are
  // u - L to u + L - 1, one in each slot m mod N.
  function automatic index_t rounded_up(input index_t sample, input decim_t decim);
    return (sample + (ONE <<< decim) - ONE) >>> decim;
  endfunction

  function automatic index_t slot_output(input index_t sample, input decim_t decim, input index_t slot);
    index_t first_output;
    first_output = rounded_up(sample, decim) - LEAD;
    return first_output + ((slot - first_output) & SLOT_MASK);
  endfunction

  function automatic logic output_in_record(input index_t index, input index_t outputs);
    return index >= ZERO && index < outputs;
  endfunction

  function automatic index_t span_first(input index_t index, input decim_t decim);
    index_t first_sample;
    first_sample = ((index - LEAD) <<< decim) + ONE;
    return first_sample < ZERO ? ZERO : first_sample;
  endfunction

  function automatic index_t span_last(input index_t index, input decim_t decim, input index_t length);
    index_t last_sample;
    last_sample = (index + LEAD) <<< decim;
    return last_sample > length - ONE ? length - ONE : last_sample;
  endfunction

  // ==========================================================================
  // Records
  // ==========================================================================

  // Mode, length, decimation and progress of each record, taken from its
  // tokens at the input
  logic          [   NUM_RECORDS-1:0] iq_r;
  logic          [   NUM_RECORDS-1:0] dropped_r;
  logic          [   NUM_RECORDS-1:0] open_r;
  logic          [IQ_DECIM_WIDTH-1:0] decim_r         [NUM_RECORDS];
  sample_index_t                      length_r        [NUM_RECORDS];
  sample_index_t                      next_r          [NUM_RECORDS];
  iq_table_t                          coeff_r         [NUM_RECORDS];
  logic                               dropped;

  assign dropped = i_line_first && i_line_last && i_line_status[ST_DROPPED];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else if (i_line_valid) begin
      open_r[i_line_record] <= !i_line_last;
      next_r[i_line_record] <= i_line_sample + 1'b1;
      if (i_line_first) begin
        iq_r[i_line_record]      <= i_line_settings.iq && !dropped;
        dropped_r[i_line_record] <= dropped;
        decim_r[i_line_record]   <= i_line_settings.decim;
        length_r[i_line_record]  <= i_line_length;
        coeff_r[i_line_record]   <= i_coeff[i_line_settings.bank];
      end
    end
  end

  // ==========================================================================
  // Stage tokens
  // ==========================================================================

  // The checker follows every token through its own copy of the stages,
  // with its sample index, which the unit does not carry.
  tap_token_t delay_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        delay_r[stage] <= '0;
      end
    end else begin
      delay_r[0] <= '{
          valid: i_line_valid,
          iq: i_line_valid && (i_line_first ? i_line_settings.iq && !dropped : iq_r[i_line_record]),
          data: i_line_valid && !dropped && !(i_line_first ? i_line_settings.iq : iq_r[i_line_record]),
          first: i_line_first,
          last: i_line_last,
          record: i_line_record,
          sample: i_line_sample
      };
      for (int stage = 1; stage < STAGES; stage++) begin
        delay_r[stage] <= delay_r[stage-1];
      end
    end
  end

  logic          [STAGES-1:0] stage_valid;
  record_t                    stage_record[STAGES];
  sample_index_t              stage_sample[STAGES];

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      stage_valid[stage]  = delay_r[stage].valid;
      stage_record[stage] = delay_r[stage].record;
      stage_sample[stage] = delay_r[stage].sample;
    end
  end

  // Tokens of each record in stages 0 to s - 1
  index_t ahead[NUM_RECORDS][STAGES+1];

  always_comb begin
    for (int record = 0; record < NUM_RECORDS; record++) begin
      ahead[record][0] = ZERO;
      for (int stage = 0; stage < STAGES; stage++) begin
        ahead[record][stage+1] = ahead[record][stage] +
            index_t'(delay_r[stage].valid && delay_r[stage].record == record_t'(record));
      end
    end
  end

  // Samples of each record already in the low half of its slots
  logic [ NUM_RECORDS-1:0] busy;
  index_t                  low_count [NUM_RECORDS];

  always_comb begin
    for (int record = 0; record < NUM_RECORDS; record++) begin
      busy[record]      = open_r[record] || ahead[record][STAGES] != ZERO;
      low_count[record] = index_t'(next_r[record]) - ahead[record][LOW_HALF_STAGE+1];
    end
  end

  // Slots that a token writes and replaces, the number of outputs it emits
  // and the slot of its lowest output
  typedef struct packed {
    logic [TAPS-1:0]                write;
    logic [TAPS-1:0]                replace;
    logic [IQ_PUSH_COUNT_WIDTH-1:0] count;
    logic [$clog2(TAPS)-1:0]        base;
  } slot_fields_t;

  function automatic slot_fields_t slot_fields(input tap_token_t token);
    slot_fields_t fields;
    decim_t       decim;
    index_t       length;
    index_t       index;

    decim  = decim_t'(decim_r[token.record]);
    length = index_t'(length_r[token.record]);
    fields = '0;
    for (int slot = 0; slot < TAPS; slot++) begin
      index = slot_output(index_t'(token.sample), decim, index_t'(slot));
      if (output_in_record(index, length >>> decim)) begin
        fields.write[slot]   = 1'b1;
        fields.replace[slot] = index_t'(token.sample) == span_first(index, decim);
        fields.count         = fields.count + IQ_PUSH_COUNT_WIDTH'(index_t'(token.sample) == span_last(index, decim, length));
      end
    end
    fields.base = $clog2(TAPS)'(rounded_up(index_t'(token.sample), decim) - LEAD);
    return fields;
  endfunction

  slot_fields_t later[4:8];

  always_comb begin
    for (int stage = 4; stage <= 8; stage++) begin
      later[stage] = slot_fields(delay_r[stage]);
    end
  end

  // ==========================================================================
  // Reference slots
  // ==========================================================================

  // Each slot of the reference takes the terms of stage 6 at the full
  // accumulator width, so it holds what the two halves must add up to.
  tap_token_t low_token;
  tap_token_t high_token;
  acc_t       slot_i_r  [NUM_RECORDS][TAPS];
  acc_t       slot_q_r  [NUM_RECORDS][TAPS];

  assign low_token  = delay_r[LOW_HALF_STAGE];
  assign high_token = delay_r[HIGH_HALF_STAGE];

  always_ff @(posedge i_clk) begin
    if (i_rst_n && low_token.valid && low_token.iq) begin
      for (int slot = 0; slot < TAPS; slot++) begin
        if (later[LOW_HALF_STAGE].replace[slot]) begin
          slot_i_r[low_token.record][slot] <= ROUND_BIAS + IQ_ACC_WIDTH'(i_term_i[slot]);
          slot_q_r[low_token.record][slot] <= ROUND_BIAS + IQ_ACC_WIDTH'(i_term_q[slot]);
        end else if (later[LOW_HALF_STAGE].write[slot]) begin
          slot_i_r[low_token.record][slot] <= slot_i_r[low_token.record][slot] + IQ_ACC_WIDTH'(i_term_i[slot]);
          slot_q_r[low_token.record][slot] <= slot_q_r[low_token.record][slot] + IQ_ACC_WIDTH'(i_term_q[slot]);
        end
      end
    end
  end

  // Slots that hold an output of their record, from its first sample in
  // the low half to the next output of the slot
  logic [TAPS-1:0] held_slot  [NUM_RECORDS];

  always_comb begin
    decim_t decim;
    index_t length;
    index_t index;

    for (int record = 0; record < NUM_RECORDS; record++) begin
      decim  = decim_t'(decim_r[record]);
      length = index_t'(length_r[record]);
      for (int slot = 0; slot < TAPS; slot++) begin
        index = slot_output(low_count[record] - ONE, decim, index_t'(slot));
        held_slot[record][slot] = busy[record] && iq_r[record] && low_count[record] > ZERO &&
            output_in_record(index, length >>> decim);
      end
    end
  end

  // ==========================================================================
  // Expected stage registers
  // ==========================================================================

  typedef struct packed {
    sample_index_t                         output_index;
    sample_index_t                         outputs;
    logic [2:0]                            residue;
    logic [TAPS-1:0]                       valid;
    logic                                  regular;
    logic [$clog2(TAPS)-1:0]               base;
    logic                                  opening;
    logic [IQ_DECIM_WIDTH-1:0]             decim;
    logic                                  first;
    logic                                  last;
  } stage_fields_t;

  function automatic stage_fields_t stage_fields(input tap_token_t token);
    stage_fields_t fields;
    decim_t        decim;
    index_t        length;
    index_t        rounded;
    index_t        residue;

    decim   = decim_t'(decim_r[token.record]);
    length  = index_t'(length_r[token.record]);
    rounded = rounded_up(index_t'(token.sample), decim);
    residue = (rounded <<< decim) - index_t'(token.sample);
    fields.output_index = SAMPLE_INDEX_WIDTH'(rounded);
    fields.outputs      = SAMPLE_INDEX_WIDTH'(length >>> decim);
    fields.residue      = 3'(residue);
    for (int branch = 0; branch < TAPS; branch++) begin
      fields.valid[branch] = output_in_record(rounded - LEAD + index_t'(branch), length >>> decim);
    end
    fields.regular = residue == ZERO && rounded >= LEAD;
    fields.base    = $clog2(TAPS)'(rounded - LEAD);
    fields.opening = residue == (ONE <<< decim) - ONE;
    fields.decim   = decim_r[token.record];
    fields.first   = token.first;
    fields.last    = token.last;
    return fields;
  endfunction

  tap_token_t    entry_token;
  sample_index_t entry_length;
  stage_fields_t entry;
  stage_fields_t stage1;
  stage_fields_t stage2;
  stage_fields_t stage3;

  assign entry_token  = delay_r[0];
  assign entry_length = length_r[entry_token.record];
  assign entry  = stage_fields(delay_r[0]);
  assign stage1 = stage_fields(delay_r[1]);
  assign stage2 = stage_fields(delay_r[2]);
  assign stage3 = stage_fields(delay_r[3]);

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Tokens
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    tap_token_t token;
    index_t     order;

    assign token = delay_r[stage];
    assign order = index_t'(next_r[token.record]) - ONE - ahead[token.record][stage];

    inv_iq_token :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_token[stage].valid == token.valid && (!token.valid || (i_token[stage].iq == token.iq &&
        i_token[stage].data == token.data && i_token[stage].first == token.first &&
        i_token[stage].last == token.last && i_token[stage].record == token.record)));

    inv_iq_token_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !token.valid || dropped_r[token.record] || (busy[token.record] && token.iq == iq_r[token.record] &&
        token.data == !iq_r[token.record] && index_t'(token.sample) == order &&
        token.first == (token.sample == '0) && token.last == (token.sample == length_r[token.record] - 1'b1)));
  end

  // Records
  for (genvar record = 0; record < NUM_RECORDS; record++) begin : g_record
    inv_iq_record_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !busy[record] || dropped_r[record] ||
        (open_r[record] ? next_r[record] != '0 && next_r[record] < length_r[record] :
        next_r[record] == length_r[record]));

    inv_iq_record_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !open_r[record] || (i_table_settings[record].iq == iq_r[record] &&
        i_table_settings[record].decim == decim_r[record] && i_table_header[record].length == length_r[record]));

    inv_iq_record_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !busy[record] || !iq_r[record] ||
        (length_r[record] & SAMPLE_INDEX_WIDTH'((1 << decim_r[record]) - 1)) == '0);
  end

  inv_iq_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !entry_token.valid || !entry_token.iq || (i_entry_sample == entry_token.sample &&
      i_entry_settings.decim == entry.decim && i_entry_length == entry_length));

  // Filter stages
  inv_iq_stage1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_iq_active[1] || (i_s1_output == stage1.output_index && i_s1_outputs == stage1.outputs &&
      i_s1_residue == stage1.residue && i_s1_decim == stage1.decim && i_s1_first == stage1.first &&
      i_s1_last == stage1.last));

  inv_iq_stage2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_iq_active[2] || (i_s2_valid == stage2.valid && i_s2_regular == stage2.regular &&
      i_s2_base == stage2.base && i_s2_residue == stage2.residue && i_s2_opening == stage2.opening &&
      i_s2_decim == stage2.decim && i_s2_first == stage2.first && i_s2_last == stage2.last));

  inv_iq_stage3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_iq_active[3] || (i_s3_valid == stage3.valid && i_s3_regular == stage3.regular &&
      i_s3_base == stage3.base && i_s3_opening == stage3.opening && i_s3_first == stage3.first &&
      i_s3_last == stage3.last));

  // Accumulator slots. The high half of a slot lags the low half by the
  // token in stage 7, whose carry and high term are still on their way.
  for (genvar record = 0; record < NUM_RECORDS; record++) begin : g_slots
    logic pending;

    assign pending = high_token.valid && high_token.iq && high_token.record == record_t'(record);

    for (genvar slot = 0; slot < TAPS; slot++) begin : g_slot
      acc_t  reference_i;
      acc_t  reference_q;
      high_t high_i;
      high_t high_q;

      assign reference_i = slot_i_r[record][slot];
      assign reference_q = slot_q_r[record][slot];
      assign high_i = (i_replace[HIGH_HALF_STAGE][slot] ? '0 : i_acc_high_i[record][slot]) + HIGH_WIDTH'(i_s7_term_i[slot]) +
          HIGH_WIDTH'(i_s7_carry_i[slot]);
      assign high_q = (i_replace[HIGH_HALF_STAGE][slot] ? '0 : i_acc_high_q[record][slot]) + HIGH_WIDTH'(i_s7_term_q[slot]) +
          HIGH_WIDTH'(i_s7_carry_q[slot]);

      inv_iq_slot_low :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !held_slot[record][slot] || (i_acc_low_i[record][slot] == reference_i[ACC_SPLIT-1:0] &&
          i_acc_low_q[record][slot] == reference_q[ACC_SPLIT-1:0]));

      inv_iq_slot_high :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !held_slot[record][slot] || (pending ?
          (high_i == reference_i[IQ_ACC_WIDTH-1:ACC_SPLIT] && high_q == reference_q[IQ_ACC_WIDTH-1:ACC_SPLIT]) :
          (i_acc_high_i[record][slot] == reference_i[IQ_ACC_WIDTH-1:ACC_SPLIT] &&
          i_acc_high_q[record][slot] == reference_q[IQ_ACC_WIDTH-1:ACC_SPLIT])));
    end
  end

  for (genvar stage = 4; stage <= 7; stage++) begin : g_later
    inv_iq_stage_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_iq_active[stage] || (i_write[stage] == later[stage].write && i_replace[stage] == later[stage].replace &&
        i_count[stage] == later[stage].count && i_base[stage] == later[stage].base));
  end

  inv_iq_stage8_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_iq_active[8] || i_count[8] == later[8].count);

`ifndef GMB_FV_IQ_PROOF
  // ==========================================================================
  // Mixed samples
  // ==========================================================================

  // The mixed value of a sample is taken from the mixer output when its
  // token is in stage 4 and stored under its record and sample index.
  localparam int WINDOW_INDEX_WIDTH = $clog2(MAX_WINDOW);
  localparam longint OUT_MAX = (longint'(1) <<< (OUT_WIDTH - 1)) - 1;
  localparam longint OUT_MIN = -(longint'(1) <<< (OUT_WIDTH - 1));

  function automatic longint saturate(input longint value);
    if (value > OUT_MAX) begin
      return OUT_MAX;
    end
    if (value < OUT_MIN) begin
      return OUT_MIN;
    end
    return value;
  endfunction

  tap_token_t mixed_token;
  out_t       mixed_i_r  [NUM_RECORDS][MAX_WINDOW];
  out_t       mixed_q_r  [NUM_RECORDS][MAX_WINDOW];

  assign mixed_token = delay_r[MIX_STAGE];

  always_ff @(posedge i_clk) begin
    if (i_rst_n && mixed_token.valid && mixed_token.iq && mixed_token.sample < SAMPLE_INDEX_WIDTH'(MAX_WINDOW)) begin
      mixed_i_r[mixed_token.record][WINDOW_INDEX_WIDTH'(mixed_token.sample)] <= i_mixed_i;
      mixed_q_r[mixed_token.record][WINDOW_INDEX_WIDTH'(mixed_token.sample)] <= i_mixed_q;
    end
  end

  // ==========================================================================
  // Expected slot sums
  // ==========================================================================

  // A slot written by the token now in stage 7 holds the bias and the
  // model terms of its output's samples up to that token.
  acc_t slot_sum_i[TAPS];
  acc_t slot_sum_q[TAPS];

  always_comb begin
    decim_t decim;
    index_t index;
    int     tap;
    longint coeff;

    decim = decim_r[high_token.record];
    for (int slot = 0; slot < TAPS; slot++) begin
      slot_sum_i[slot] = ROUND_BIAS;
      slot_sum_q[slot] = ROUND_BIAS;
      index = slot_output(index_t'(high_token.sample), decim, index_t'(slot));
      if (high_token.valid && high_token.iq && later[HIGH_HALF_STAGE].write[slot]) begin
        for (int sample = int'(span_first(index, decim)); sample <= int'(high_token.sample); sample++) begin
          tap   = (int'(index + LEAD) <<< decim) - sample;
          coeff = longint'(coeff_r[high_token.record][tap]);
          slot_sum_i[slot] += IQ_ACC_WIDTH'((longint'(mixed_i_r[high_token.record][sample]) * coeff) >>> IQ_TERM_SHIFT);
          slot_sum_q[slot] += IQ_ACC_WIDTH'((longint'(mixed_q_r[high_token.record][sample]) * coeff) >>> IQ_TERM_SHIFT);
        end
      end
    end
  end

  for (genvar slot = 0; slot < TAPS; slot++) begin : g_slot_sum
    inv_iq_slot_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(high_token.valid && high_token.iq && later[HIGH_HALF_STAGE].write[slot]) ||
        (slot_i_r[high_token.record][slot] == slot_sum_i[slot] &&
        slot_q_r[high_token.record][slot] == slot_sum_q[slot]));
  end

  // ==========================================================================
  // Expected outputs
  // ==========================================================================

  // y(m) sums h[k] x(m D + 4 D - k) over the N = 8 D taps, each term
  // rounded down by 8 bits, with x zero outside the record
  sample_index_t output_r[NUM_RECORDS];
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
`endif

endmodule

// Every IQ demodulator
bind gmb_iq_demod gmb_fv_bind_iq #(
    .NUM_RECORDS(NUM_RECORDS)
) u_fv_bind_iq (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_line_valid    (i_line_valid),
    .i_line_record   (i_line_record),
    .i_line_first    (i_line_first),
    .i_line_last     (i_line_last),
    .i_line_sample   (i_line_sample),
    .i_line_settings (i_line_settings),
    .i_line_length   (i_line_length),
    .i_line_status   (i_line_status),
    .i_coeff         (i_coeff),
    .i_table_settings(settings_r),
    .i_table_header  (header_r),
    .i_entry_sample  (sample_r),
    .i_entry_settings(settings_in_r),
    .i_entry_length  (length_r),
    .i_token         (token_r),
    .i_mixed_i       (mixed_i),
    .i_mixed_q       (mixed_q),
    .i_iq_active     (iq_active),
    .i_s1_output     (u_filter.s1_output_r),
    .i_s1_outputs    (u_filter.s1_outputs_r),
    .i_s1_residue    (u_filter.s1_residue_r),
    .i_s1_decim      (u_filter.s1_decim_r),
    .i_s1_first      (u_filter.s1_first_r),
    .i_s1_last       (u_filter.s1_last_r),
    .i_s2_valid      (u_filter.s2_valid_r),
    .i_s2_regular    (u_filter.s2_regular_r),
    .i_s2_base       (u_filter.s2_base_r),
    .i_s2_residue    (u_filter.s2_residue_r),
    .i_s2_opening    (u_filter.s2_opening_r),
    .i_s2_decim      (u_filter.s2_decim_r),
    .i_s2_first      (u_filter.s2_first_r),
    .i_s2_last       (u_filter.s2_last_r),
    .i_s3_valid      (u_filter.s3_valid_r),
    .i_s3_regular    (u_filter.s3_regular_r),
    .i_s3_base       (u_filter.s3_base_r),
    .i_s3_opening    (u_filter.s3_opening_r),
    .i_s3_first      (u_filter.s3_first_r),
    .i_s3_last       (u_filter.s3_last_r),
    .i_write         ('{u_filter.s4_write_r, u_filter.s5_write_r, u_filter.s6_write_r, u_filter.s7_write_r}),
    .i_replace       ('{u_filter.s4_replace_r, u_filter.s5_replace_r, u_filter.s6_replace_r, u_filter.s7_replace_r}),
    .i_count         ('{u_filter.s4_count_r, u_filter.s5_count_r, u_filter.s6_count_r, u_filter.s7_count_r,
                        u_filter.s8_count_r}),
    .i_base          ('{u_filter.s4_base_r, u_filter.s5_base_r, u_filter.s6_base_r, u_filter.s7_base_r}),
    .i_term_i        (u_filter.s6_term_i_r),
    .i_term_q        (u_filter.s6_term_q_r),
    .i_acc_low_i     (u_filter.acc_low_i),
    .i_acc_low_q     (u_filter.acc_low_q),
    .i_acc_high_i    (u_filter.acc_high_i),
    .i_acc_high_q    (u_filter.acc_high_q),
    .i_s7_carry_i    (u_filter.s7_carry_i_r),
    .i_s7_carry_q    (u_filter.s7_carry_q_r),
    .i_s7_term_i     (u_filter.s7_term_i_r),
    .i_s7_term_q     (u_filter.s7_term_q_r),
    .i_out_valid     (o_out_valid),
    .i_out_record    (o_out_record),
    .i_out_open      (o_out_open),
    .i_out_data      (o_out_data),
    .i_out_last      (o_out_last),
    .i_out_value     (o_out_value),
    .i_out_value_q   (o_out_value_q),
    .i_out_saturated (o_out_saturated)
);
