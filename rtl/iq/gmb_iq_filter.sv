// ============================================================================
// gmb_iq_filter.sv  Polyphase low-pass filter and decimator of IQ records
// ============================================================================

module gmb_iq_filter
  import gmb_pkg::*;
#(
    parameter int NUM_RECORDS = LINE_RECORDS
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // IQ token in stages 0 to 8
    input  logic          [         IQ_LATENCY-1:0] i_active,
    // Token in the input register
    input  sample_index_t                           i_sample,
    input  logic          [     IQ_DECIM_WIDTH-1:0] i_decim,
    input  logic                                    i_bank,
    input  sample_index_t                           i_length,
    input  logic                                    i_first,
    input  logic                                    i_last,
    // Records in the two accumulator stages
    input  logic          [    IQ_RECORD_WIDTH-1:0] i_low_record,
    input  logic          [    IQ_RECORD_WIDTH-1:0] i_high_record,
    // Coefficients and mixed sample
    input  iq_table_t                               i_coeff         [          2],
    input  out_t                                    i_mixed_i,
    input  out_t                                    i_mixed_q,
    // Outputs of the token in stage 8
    output logic          [IQ_PUSH_COUNT_WIDTH-1:0] o_emit_count,
    output out_t                                    o_emit_i        [IQ_MAX_PUSH],
    output out_t                                    o_emit_q        [IQ_MAX_PUSH],
    output logic          [        IQ_MAX_PUSH-1:0] o_emit_saturated,
    // Counts of this cycle
    output logic          [  IQ_OPS_STEP_WIDTH-1:0] o_ops_count,
    output logic          [  IQ_SAT_STEP_WIDTH-1:0] o_sat_count
);

  localparam int TAPS = IQ_BRANCH_TAPS;
  localparam int BRANCH_WIDTH = $clog2(IQ_BRANCH_TAPS);
  localparam int RESIDUE_WIDTH = 3;
  localparam int REMAINING_WIDTH = SAMPLE_INDEX_WIDTH + 1;
  localparam int SPLIT = 20;
  localparam int HIGH_WIDTH = IQ_ACC_WIDTH - SPLIT;
  localparam int TERM_HIGH_WIDTH = IQ_TERM_WIDTH - SPLIT;
  localparam int EMIT_LOW_WIDTH = SPLIT - IQ_OUT_SHIFT;
  localparam int EMIT_WIDTH = IQ_ACC_WIDTH - IQ_OUT_SHIFT;

  // Partial products of x (split at bit 12) and h (split at bit 9)
  localparam int SAMPLE_SPLIT = 12;
  localparam int COEFF_SPLIT = 9;
  localparam int SAMPLE_HIGH_WIDTH = OUT_WIDTH - SAMPLE_SPLIT;
  localparam int COEFF_HIGH_WIDTH = IQ_COEFF_WIDTH - COEFF_SPLIT;
  localparam int HIGH_HIGH_WIDTH = SAMPLE_HIGH_WIDTH + COEFF_HIGH_WIDTH;
  localparam int HIGH_LOW_WIDTH = SAMPLE_HIGH_WIDTH + COEFF_SPLIT + 1;
  localparam int LOW_HIGH_WIDTH = SAMPLE_SPLIT + 1 + COEFF_HIGH_WIDTH;
  localparam int LOW_LOW_KEPT = SAMPLE_SPLIT + COEFF_SPLIT - IQ_TERM_SHIFT;

  // Accumulators start at 128 rather than 0, so the rounding of the output
  // is already in the sum and the output is a plain bit slice.
  localparam logic [SPLIT-1:0] ROUND_BIAS = SPLIT'(1 << (IQ_OUT_SHIFT - 1));

  localparam logic signed [EMIT_WIDTH-1:0] EMIT_MAX = (1 << (OUT_WIDTH - 1)) - 1;
  localparam logic signed [EMIT_WIDTH-1:0] EMIT_MIN = -(1 << (OUT_WIDTH - 1));

  typedef logic [BRANCH_WIDTH-1:0] branch_t;
  typedef logic [RESIDUE_WIDTH-1:0] residue_t;
  typedef logic [IQ_PUSH_COUNT_WIDTH-1:0] count_t;
  typedef logic [SPLIT-1:0] low_t;
  typedef logic [HIGH_WIDTH-1:0] high_t;
  typedef logic signed [IQ_TERM_WIDTH-1:0] term_t;
  typedef logic signed [TERM_HIGH_WIDTH-1:0] term_high_t;
  typedef logic [EMIT_LOW_WIDTH-1:0] emit_low_t;
  typedef logic signed [EMIT_WIDTH-1:0] emit_t;
  typedef logic signed [HIGH_HIGH_WIDTH-1:0] high_high_t;
  typedef logic signed [HIGH_LOW_WIDTH-1:0] high_low_t;
  typedef logic signed [LOW_HIGH_WIDTH-1:0] low_high_t;
  typedef logic [LOW_LOW_KEPT-1:0] low_low_kept_t;

  // Four partial products of one term
  typedef struct packed {
    high_high_t    high_high;
    high_low_t     high_low;
    low_high_t     low_high;
    low_low_kept_t low_low;
  } parts_t;

  // Copies of one coefficient, by the sample piece that reads them
  localparam int COPIES = 2;
  localparam int LOW_COPY = 0;
  localparam int HIGH_COPY = 1;

  function automatic iq_coeff_t branch_coeff(input iq_table_t table_row, input branch_t branch,
                                             input logic [IQ_DECIM_WIDTH-1:0] decim,
                                             input residue_t residue);
    logic [IQ_COEFF_INDEX_WIDTH-1:0] index;

    index = IQ_COEFF_INDEX_WIDTH'(branch) << decim;
    index = index | IQ_COEFF_INDEX_WIDTH'(residue);
    return table_row[index];
  endfunction

  // With x = 4096 xh + xl and h = 512 hh + hl, (x h) >>> 8 equals
  // 8192 xh hh + 16 xh hl + 2 xl hh + ((xl hl) >>> 8) exactly, because the
  // first three products are multiples of 256. Each sample piece takes its
  // own copy of h.
  function automatic parts_t term_parts(input out_t sample, input iq_coeff_t by_high,
                                        input iq_coeff_t by_low);
    logic signed [       SAMPLE_HIGH_WIDTH-1:0] sample_high;
    logic signed [              SAMPLE_SPLIT:0] sample_low;
    logic signed [        COEFF_HIGH_WIDTH-1:0] coeff_high;
    logic signed [               COEFF_SPLIT:0] coeff_low;
    logic signed [        COEFF_HIGH_WIDTH-1:0] coeff_high_by_low;
    logic        [SAMPLE_SPLIT+COEFF_SPLIT-1:0] low_low;
    parts_t                                     parts;

    sample_high       = sample[OUT_WIDTH-1:SAMPLE_SPLIT];
    sample_low        = $signed({1'b0, sample[SAMPLE_SPLIT-1:0]});
    coeff_high        = by_high[IQ_COEFF_WIDTH-1:COEFF_SPLIT];
    coeff_low         = $signed({1'b0, by_high[COEFF_SPLIT-1:0]});
    coeff_high_by_low = by_low[IQ_COEFF_WIDTH-1:COEFF_SPLIT];
    low_low           = sample[SAMPLE_SPLIT-1:0] * by_low[COEFF_SPLIT-1:0];
    parts.high_high   = sample_high * coeff_high;
    parts.high_low    = sample_high * coeff_low;
    parts.low_high    = sample_low * coeff_high_by_low;
    parts.low_low     = LOW_LOW_KEPT'(low_low >> IQ_TERM_SHIFT);
    return parts;
  endfunction

  function automatic term_t term_sum(input parts_t parts);
    return (IQ_TERM_WIDTH'(parts.high_high) <<< (SAMPLE_SPLIT + COEFF_SPLIT - IQ_TERM_SHIFT)) +
        (IQ_TERM_WIDTH'(parts.high_low) <<< (SAMPLE_SPLIT - IQ_TERM_SHIFT)) +
        (IQ_TERM_WIDTH'(parts.low_high) <<< (COEFF_SPLIT - IQ_TERM_SHIFT)) +
        IQ_TERM_WIDTH'(parts.low_low);
  endfunction

  // ==========================================================================
  // Output index and residue
  // ==========================================================================

  // u = ceil(n / D) and r = (-n) mod D
  residue_t                           decim_mask;
  sample_index_t                      rounded_sample;

  sample_index_t                      s1_output_r;
  sample_index_t                      s1_outputs_r;
  residue_t                           s1_residue_r;
  logic          [IQ_DECIM_WIDTH-1:0] s1_decim_r;
  logic                               s1_bank_r;
  logic                               s1_first_r;
  logic                               s1_last_r;

  assign decim_mask     = RESIDUE_WIDTH'((1 << i_decim) - 1);
  assign rounded_sample = i_sample + SAMPLE_INDEX_WIDTH'(decim_mask);

  always_ff @(posedge i_clk) begin
    if (i_active[0]) begin
      s1_output_r  <= rounded_sample >> i_decim;
      s1_outputs_r <= i_length >> i_decim;
      s1_residue_r <= (RESIDUE_WIDTH'(0) - i_sample[RESIDUE_WIDTH-1:0]) & decim_mask;
      s1_decim_r   <= i_decim;
      s1_bank_r    <= i_bank;
      s1_first_r   <= i_first;
      s1_last_r    <= i_last;
    end
  end

  // ==========================================================================
  // Outputs in range
  // ==========================================================================

  // Branch j feeds output m = u - 4 + j, which is accumulated only for
  // 0 <= m < M.
  logic signed [REMAINING_WIDTH-1:0] remaining;
  logic        [           TAPS-1:0] in_range;

  logic        [           TAPS-1:0] s2_valid_r;
  logic                              s2_regular_r;
  branch_t                           s2_base_r;
  residue_t                          s2_residue_r;
  logic                              s2_opening_r;
  logic        [ IQ_DECIM_WIDTH-1:0] s2_decim_r;
  logic                              s2_bank_r;
  logic                              s2_first_r;
  logic                              s2_last_r;

  assign remaining = $signed({1'b0, s1_outputs_r}) - $signed({1'b0, s1_output_r});

  always_comb begin
    for (int branch = 0; branch < TAPS; branch++) begin
      in_range[branch] = ((branch >= IQ_LEAD) || (s1_output_r >= SAMPLE_INDEX_WIDTH'(IQ_LEAD - branch))) &&
          (remaining > REMAINING_WIDTH'(branch - IQ_LEAD));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_active[1]) begin
      s2_valid_r   <= in_range;
      s2_regular_r <= (s1_residue_r == '0) && (s1_output_r >= SAMPLE_INDEX_WIDTH'(IQ_LEAD));
      s2_base_r    <= s1_output_r[BRANCH_WIDTH-1:0] - BRANCH_WIDTH'(IQ_LEAD);
      s2_residue_r <= s1_residue_r;
      s2_opening_r <= s1_residue_r == RESIDUE_WIDTH'((1 << s1_decim_r) - 1);
      s2_decim_r   <= s1_decim_r;
      s2_bank_r    <= s1_bank_r;
      s2_first_r   <= s1_first_r;
      s2_last_r    <= s1_last_r;
    end
  end

  // ==========================================================================
  // Coefficient fetch
  // ==========================================================================

  // Branch j takes h[j D + r] from the record's bank
  iq_table_t            bank_table;

  iq_coeff_t            s3_coeff_r   [TAPS];
  logic      [TAPS-1:0] s3_valid_r;
  logic                 s3_regular_r;
  branch_t              s3_base_r;
  logic                 s3_opening_r;
  logic                 s3_first_r;
  logic                 s3_last_r;

  assign bank_table = i_coeff[s2_bank_r];

  always_ff @(posedge i_clk) begin
    if (i_active[2]) begin
      for (int branch = 0; branch < TAPS; branch++) begin
        s3_coeff_r[branch] <=
            branch_coeff(bank_table, BRANCH_WIDTH'(branch), s2_decim_r, s2_residue_r);
      end
      s3_valid_r   <= s2_valid_r;
      s3_regular_r <= s2_regular_r;
      s3_base_r    <= s2_base_r;
      s3_opening_r <= s2_opening_r;
      s3_first_r   <= s2_first_r;
      s3_last_r    <= s2_last_r;
    end
  end

  // ==========================================================================
  // Slot order and write masks
  // ==========================================================================

  // Output m lives in slot m mod 8, so branch j of the token goes to slot
  // (base + j) mod 8 with base = (u - 4) mod 8. The outputs to emit are
  // branches 0 to count - 1: the regular output first, then the tail. The
  // first term of an output replaces the slot: every term of sample 0, and
  // branch 7 of a sample with r = D - 1.
  count_t               emit_count;
  branch_t              slot_branch  [TAPS];
  iq_coeff_t            slot_coeff   [TAPS];

  // Each coefficient is held four times, once for each sample piece of the
  // I and the Q term, and the copies are kept apart in synthesis. A shared
  // register drove the recoding of all four multipliers and missed the clock
  // in the small build on its fan-out.
  (* keep *)
  iq_coeff_t            s4_coeff_i_r [TAPS] [COPIES];
  (* keep *)
  iq_coeff_t            s4_coeff_q_r [TAPS] [COPIES];
  logic      [TAPS-1:0] s4_write_r;
  logic      [TAPS-1:0] s4_replace_r;
  count_t               s4_count_r;
  branch_t              s4_base_r;

  assign emit_count = count_t'(s3_regular_r) + (s3_last_r ? count_t'(IQ_TAIL) : '0);

  always_comb begin
    for (int slot = 0; slot < TAPS; slot++) begin
      slot_branch[slot] = BRANCH_WIDTH'(slot) - s3_base_r;
      slot_coeff[slot]  = s3_valid_r[slot_branch[slot]] ? s3_coeff_r[slot_branch[slot]] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_active[3]) begin
      for (int slot = 0; slot < TAPS; slot++) begin
        s4_coeff_i_r[slot] <= '{default: slot_coeff[slot]};
        s4_coeff_q_r[slot] <= '{default: slot_coeff[slot]};
        s4_write_r[slot] <= s3_valid_r[slot_branch[slot]];
        s4_replace_r[slot] <= s3_valid_r[slot_branch[slot]] &&
            (s3_first_r || (s3_opening_r && (slot_branch[slot] == BRANCH_WIDTH'(TAPS - 1))));
      end
      s4_count_r <= emit_count;
      s4_base_r  <= s3_base_r;
    end
  end

  // ==========================================================================
  // Term multipliers
  // ==========================================================================

  // Each term is formed from four partial products, summed in the next
  // stage, so that no multiplier ends in a carry chain of the full product
  // width.
  parts_t             s5_parts_i_r [TAPS];
  parts_t             s5_parts_q_r [TAPS];
  logic    [TAPS-1:0] s5_write_r;
  logic    [TAPS-1:0] s5_replace_r;
  count_t             s5_count_r;
  branch_t            s5_base_r;

  always_ff @(posedge i_clk) begin
    if (i_active[4]) begin
      for (int slot = 0; slot < TAPS; slot++) begin
        s5_parts_i_r[slot] <= term_parts(
            i_mixed_i, s4_coeff_i_r[slot][HIGH_COPY], s4_coeff_i_r[slot][LOW_COPY]
        );
        s5_parts_q_r[slot] <= term_parts(
            i_mixed_q, s4_coeff_q_r[slot][HIGH_COPY], s4_coeff_q_r[slot][LOW_COPY]
        );
      end
      s5_write_r   <= s4_write_r;
      s5_replace_r <= s4_replace_r;
      s5_count_r   <= s4_count_r;
      s5_base_r    <= s4_base_r;
    end
  end

  // ==========================================================================
  // Terms
  // ==========================================================================

  term_t              s6_term_i_r  [TAPS];
  term_t              s6_term_q_r  [TAPS];
  logic    [TAPS-1:0] s6_write_r;
  logic    [TAPS-1:0] s6_replace_r;
  count_t             s6_count_r;
  branch_t            s6_base_r;

  always_ff @(posedge i_clk) begin
    if (i_active[5]) begin
      for (int slot = 0; slot < TAPS; slot++) begin
        s6_term_i_r[slot] <= term_sum(s5_parts_i_r[slot]);
        s6_term_q_r[slot] <= term_sum(s5_parts_q_r[slot]);
      end
      s6_write_r   <= s5_write_r;
      s6_replace_r <= s5_replace_r;
      s6_count_r   <= s5_count_r;
      s6_base_r    <= s5_base_r;
    end
  end

  // ==========================================================================
  // Accumulator clocks
  // ==========================================================================

  // Records past the six of a four-line bank have their accumulators behind
  // one more gate, so a four-line transmit gives them no edge.
  localparam int LOWER_RECORDS = (NUM_RECORDS < LINE_RECORDS) ? NUM_RECORDS : LINE_RECORDS;

  logic record_clk[NUM_RECORDS];

  for (genvar record = 0; record < LOWER_RECORDS; record++) begin : g_lower_clock
    assign record_clk[record] = i_clk;
  end

  if (NUM_RECORDS > LINE_RECORDS) begin : g_upper_clock
    logic upper_clk;
    logic upper_enable;

    assign upper_enable = (i_active[6] && (32'(i_low_record) >= LINE_RECORDS)) ||
        (i_active[7] && (32'(i_high_record) >= LINE_RECORDS));

    gmb_clock_gate u_upper_gate (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (upper_enable),
        .o_gclk (upper_clk)
    );

    for (genvar record = LINE_RECORDS; record < NUM_RECORDS; record++) begin : g_record
      assign record_clk[record] = upper_clk;
    end
  end

  // ==========================================================================
  // Accumulators, low half
  // ==========================================================================

  // Each half is read, added and written back in its own cycle, so a
  // record whose next token follows in the next cycle reads the updated
  // half and needs no forwarding. The carry passes to the high half. A
  // replacing term starts from the rounding bias.
  low_t                  acc_low_i      [NUM_RECORDS] [TAPS];
  low_t                  acc_low_q      [NUM_RECORDS] [TAPS];
  low_t                  low_read_i     [       TAPS];
  low_t                  low_read_q     [       TAPS];
  logic       [ SPLIT:0] low_sum_i      [       TAPS];
  logic       [ SPLIT:0] low_sum_q      [       TAPS];

  logic       [TAPS-1:0] s7_carry_i_r;
  logic       [TAPS-1:0] s7_carry_q_r;
  term_high_t            s7_term_i_r    [       TAPS];
  term_high_t            s7_term_q_r    [       TAPS];
  emit_low_t             s7_emit_low_i_r[IQ_MAX_PUSH];
  emit_low_t             s7_emit_low_q_r[IQ_MAX_PUSH];
  logic       [TAPS-1:0] s7_write_r;
  logic       [TAPS-1:0] s7_replace_r;
  count_t                s7_count_r;
  branch_t               s7_base_r;

  // Record select
  always_comb begin
    low_read_i = '{default: '0};
    low_read_q = '{default: '0};
    for (int record = 0; record < NUM_RECORDS; record++) begin
      if (i_low_record == IQ_RECORD_WIDTH'(record)) begin
        low_read_i = acc_low_i[record];
        low_read_q = acc_low_q[record];
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < TAPS; slot++) begin
      low_sum_i[slot] = {1'b0, s6_replace_r[slot] ? ROUND_BIAS : low_read_i[slot]} +
          {1'b0, s6_term_i_r[slot][SPLIT-1:0]};
      low_sum_q[slot] = {1'b0, s6_replace_r[slot] ? ROUND_BIAS : low_read_q[slot]} +
          {1'b0, s6_term_q_r[slot][SPLIT-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_active[6]) begin
      for (int slot = 0; slot < TAPS; slot++) begin
        s7_carry_i_r[slot] <= low_sum_i[slot][SPLIT];
        s7_carry_q_r[slot] <= low_sum_q[slot][SPLIT];
        s7_term_i_r[slot]  <= s6_term_i_r[slot][IQ_TERM_WIDTH-1:SPLIT];
        s7_term_q_r[slot]  <= s6_term_q_r[slot][IQ_TERM_WIDTH-1:SPLIT];
      end
      for (int entry = 0; entry < IQ_MAX_PUSH; entry++) begin
        s7_emit_low_i_r[entry] <= low_sum_i[s6_base_r+BRANCH_WIDTH'(entry)][SPLIT-1:IQ_OUT_SHIFT];
        s7_emit_low_q_r[entry] <= low_sum_q[s6_base_r+BRANCH_WIDTH'(entry)][SPLIT-1:IQ_OUT_SHIFT];
      end
      s7_write_r   <= s6_write_r;
      s7_replace_r <= s6_replace_r;
      s7_count_r   <= s6_count_r;
      s7_base_r    <= s6_base_r;
    end
  end

  // ==========================================================================
  // Accumulators, high half
  // ==========================================================================

  high_t  acc_high_i   [NUM_RECORDS][TAPS];
  high_t  acc_high_q   [NUM_RECORDS][TAPS];
  high_t  high_read_i  [TAPS];
  high_t  high_read_q  [TAPS];
  high_t  high_sum_i   [TAPS];
  high_t  high_sum_q   [TAPS];

  emit_t  s8_emit_i_r  [IQ_MAX_PUSH];
  emit_t  s8_emit_q_r  [IQ_MAX_PUSH];
  count_t s8_count_r;

  // Record select
  always_comb begin
    high_read_i = '{default: '0};
    high_read_q = '{default: '0};
    for (int record = 0; record < NUM_RECORDS; record++) begin
      if (i_high_record == IQ_RECORD_WIDTH'(record)) begin
        high_read_i = acc_high_i[record];
        high_read_q = acc_high_q[record];
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < TAPS; slot++) begin
      high_sum_i[slot] = (s7_replace_r[slot] ? '0 : high_read_i[slot]) + HIGH_WIDTH'(s7_term_i_r[slot]) +
          HIGH_WIDTH'(s7_carry_i_r[slot]);
      high_sum_q[slot] = (s7_replace_r[slot] ? '0 : high_read_q[slot]) + HIGH_WIDTH'(s7_term_q_r[slot]) +
          HIGH_WIDTH'(s7_carry_q_r[slot]);
    end
  end

  // ==========================================================================
  // Accumulator registers
  // ==========================================================================

  for (genvar record = 0; record < NUM_RECORDS; record++) begin : g_record_acc
    low_t  low_i_r [TAPS];
    low_t  low_q_r [TAPS];
    high_t high_i_r[TAPS];
    high_t high_q_r[TAPS];

    always_ff @(posedge record_clk[record]) begin
      if (i_active[6] && (i_low_record == IQ_RECORD_WIDTH'(record))) begin
        for (int slot = 0; slot < TAPS; slot++) begin
          if (s6_write_r[slot]) begin
            low_i_r[slot] <= low_sum_i[slot][SPLIT-1:0];
            low_q_r[slot] <= low_sum_q[slot][SPLIT-1:0];
          end
        end
      end
    end

    always_ff @(posedge record_clk[record]) begin
      if (i_active[7] && (i_high_record == IQ_RECORD_WIDTH'(record))) begin
        for (int slot = 0; slot < TAPS; slot++) begin
          if (s7_write_r[slot]) begin
            high_i_r[slot] <= high_sum_i[slot];
            high_q_r[slot] <= high_sum_q[slot];
          end
        end
      end
    end

    assign acc_low_i[record]  = low_i_r;
    assign acc_low_q[record]  = low_q_r;
    assign acc_high_i[record] = high_i_r;
    assign acc_high_q[record] = high_q_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_active[7]) begin
      for (int entry = 0; entry < IQ_MAX_PUSH; entry++) begin
        s8_emit_i_r[entry] <= {high_sum_i[s7_base_r+BRANCH_WIDTH'(entry)], s7_emit_low_i_r[entry]};
        s8_emit_q_r[entry] <= {high_sum_q[s7_base_r+BRANCH_WIDTH'(entry)], s7_emit_low_q_r[entry]};
      end
      s8_count_r <= s7_count_r;
    end
  end

  // ==========================================================================
  // Saturation and counts
  // ==========================================================================

  logic [IQ_MAX_PUSH-1:0] saturated_i;
  logic [IQ_MAX_PUSH-1:0] saturated_q;

  always_comb begin
    for (int entry = 0; entry < IQ_MAX_PUSH; entry++) begin
      saturated_i[entry] = (s8_emit_i_r[entry] > EMIT_MAX) || (s8_emit_i_r[entry] < EMIT_MIN);
      saturated_q[entry] = (s8_emit_q_r[entry] > EMIT_MAX) || (s8_emit_q_r[entry] < EMIT_MIN);
      o_emit_i[entry] = saturated_i[entry] ? (s8_emit_i_r[entry][EMIT_WIDTH-1] ? EMIT_MIN[OUT_WIDTH-1:0] :
          EMIT_MAX[OUT_WIDTH-1:0]) : s8_emit_i_r[entry][OUT_WIDTH-1:0];
      o_emit_q[entry] = saturated_q[entry] ? (s8_emit_q_r[entry][EMIT_WIDTH-1] ? EMIT_MIN[OUT_WIDTH-1:0] :
          EMIT_MAX[OUT_WIDTH-1:0]) : s8_emit_q_r[entry][OUT_WIDTH-1:0];
    end
  end

  // Counts leave the gated domain only with a token in stage 8
  assign o_emit_count     = i_active[8] ? s8_count_r : '0;
  assign o_emit_saturated = saturated_i | saturated_q;

  always_comb begin
    o_sat_count = '0;
    if (i_active[8]) begin
      for (int entry = 0; entry < IQ_MAX_PUSH; entry++) begin
        if (count_t'(entry) < s8_count_r) begin
          o_sat_count = o_sat_count + IQ_SAT_STEP_WIDTH'(saturated_i[entry]) +
              IQ_SAT_STEP_WIDTH'(saturated_q[entry]);
        end
      end
    end
  end

  always_comb begin
    o_ops_count = '0;
    if (i_active[3]) begin
      for (int branch = 0; branch < TAPS; branch++) begin
        o_ops_count = o_ops_count + IQ_OPS_STEP_WIDTH'(s3_valid_r[branch]);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_records_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_active[6] |-> 32'(i_low_record) < NUM_RECORDS) and
      (i_active[7] |-> 32'(i_high_record) < NUM_RECORDS));

  a_first_emits_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active[3] && s3_first_r |-> emit_count == '0);

  // Slots that hold a started output of their record
  logic [TAPS-1:0] live_r  [NUM_RECORDS];
  logic [TAPS-1:0] live;
  logic [TAPS-1:0] emitted;

  always_comb begin
    live = '0;
    for (int record = 0; record < NUM_RECORDS; record++) begin
      if (i_low_record == IQ_RECORD_WIDTH'(record)) begin
        live = live_r[record];
      end
    end
    for (int slot = 0; slot < TAPS; slot++) begin
      emitted[slot] = count_t'(BRANCH_WIDTH'(slot) - s6_base_r) < s6_count_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '{default: '0};
    end else if (i_active[6]) begin
      live_r[i_low_record] <= (live | s6_replace_r) & ~emitted;
    end
  end

  a_added_to_started_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active[6] |-> (s6_write_r & ~s6_replace_r & ~live) == '0);

  a_emitted_output_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active[6] |-> (emitted & ~live) == '0);

  a_replaced_output_not_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active[6] |-> (s6_replace_r & live) == '0);

  a_emitted_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active[3] |-> (~s3_valid_r & TAPS'((1 << emit_count) - 1)) == '0);

  // Multiplier registers hold without a token. The previous values and stage
  // bits are registered on the gated clock, because $stable against the
  // free-clock stage bits failed in simulation on a correct design.
  logic [TAPS-1:0][4*IQ_COEFF_WIDTH-1:0] coeffs;
  logic [TAPS-1:0][2*$bits(parts_t)-1:0] products;
  logic [TAPS-1:0][4*IQ_COEFF_WIDTH-1:0] coeffs_before_r;
  logic [TAPS-1:0][2*$bits(parts_t)-1:0] products_before_r;
  logic                                  coeff_token_r;
  logic                                  parts_token_r;

  always_comb begin
    for (int slot = 0; slot < TAPS; slot++) begin
      coeffs[slot] = {
        s4_coeff_i_r[slot][LOW_COPY],
        s4_coeff_i_r[slot][HIGH_COPY],
        s4_coeff_q_r[slot][LOW_COPY],
        s4_coeff_q_r[slot][HIGH_COPY]
      };
      products[slot] = {s5_parts_i_r[slot], s5_parts_q_r[slot]};
    end
  end

  always_ff @(posedge i_clk) begin
    coeffs_before_r <= coeffs;
    products_before_r <= products;
    coeff_token_r <= i_active[3] || !i_rst_n;
    parts_token_r <= i_active[4] || !i_rst_n;
  end

  a_coeff_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !coeff_token_r |-> coeffs === coeffs_before_r);

  a_parts_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !parts_token_r |-> products === products_before_r);
`endif

endmodule
