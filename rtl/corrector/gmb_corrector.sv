// ============================================================================
// gmb_corrector.sv  Line-artifact corrector, depth gain equalization
// ============================================================================

module gmb_corrector
  import gmb_pkg::*;
#(
    parameter int RECORD_WIDTH = $clog2(LINE_RECORDS)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Chain from the last cascade node
    input  logic                               i_chain_valid,
    output logic                               o_chain_stop,
    input  line_tag_t                          i_chain_tag,
    input  sum_t                               i_chain_value,
    // Window information, indexed by window id
    input  descriptor_t                        i_desc          [4],
    input  record_t                            i_record        [4],
    input  status_t                            i_status        [4],
    input  logic          [  TX_INDEX_WIDTH:0] i_tx_per_frame  [2],
    // Table read port
    output logic                               o_table_req,
    output logic                               o_table_bank,
    output logic          [               8:0] o_table_addr,
    input  logic          [              16:0] i_table_data,
    // Line samples to the output DMA
    output logic                               o_line_valid,
    output logic          [  RECORD_WIDTH-1:0] o_line_record,
    output logic                               o_line_first,
    output logic                               o_line_last,
    output out_t                               o_line_value,
    output logic                               o_line_bank,
    output logic          [   FRAME_WIDTH-1:0] o_line_frame,
    output logic          [TX_INDEX_WIDTH-1:0] o_line_tx_index,
    output logic          [    LINE_WIDTH-1:0] o_line_number,
    output logic                               o_line_overlap,
    output logic          [              15:0] o_line_direction,
    output sine_t                              o_line_angle,
    output sample_index_t                      o_line_length,
    output status_t                            o_line_status,
    // Window done
    output logic                               o_window_done,
    output window_id_t                         o_window_done_id
);

  localparam int INPUT_DEPTH = 16;
  localparam int TOKEN_WIDTH = $bits(line_tag_t) + SUM_WIDTH;
  localparam int GAIN_EXT_WIDTH = GAIN_WIDTH + 1;
  localparam int FRACTION_WIDTH = TABLE_STEP_SHIFT;
  localparam int POINT_WIDTH = TABLE_INDEX_WIDTH;
  localparam int SPLIT = GAIN_FRAC;
  localparam int PRODUCT_WIDTH = GAIN_EXT_WIDTH + FRACTION_WIDTH;
  localparam int LOW_PRODUCT_WIDTH = SPLIT + GAIN_WIDTH;
  localparam int HIGH_PRODUCT_WIDTH = (SUM_WIDTH - SPLIT) + GAIN_EXT_WIDTH;
  localparam int RESULT_WIDTH = HIGH_PRODUCT_WIDTH + 1;
  localparam int TABLE_ADDR_WIDTH = 9;
  localparam int RELOAD_READS = 2 * NUM_LINES;
  localparam int LOAD_INDEX_WIDTH = $clog2(RELOAD_READS);
  localparam logic [POINT_WIDTH-1:0] LAST_POINT = POINT_WIDTH'(TABLE_POINTS - 1);
  localparam logic signed [RESULT_WIDTH-1:0] OUT_MAX = RESULT_WIDTH'((1 << (OUT_WIDTH - 1)) - 1);
  localparam logic signed [RESULT_WIDTH-1:0] OUT_MIN = -RESULT_WIDTH'(1 << (OUT_WIDTH - 1));

  typedef logic signed [GAIN_EXT_WIDTH-1:0] gain_t;

  // ==========================================================================
  // Input FIFO
  // ==========================================================================

  // The FIFO absorbs the table load at the start of a window. The stop is
  // a safety net and stays low when the chain runs at its specified rate.
  logic      [          TOKEN_WIDTH-1:0] input_rdata;
  logic                                  input_empty;
  logic                                  input_full;
  logic      [$clog2(INPUT_DEPTH+1)-1:0] input_count;
  logic                                  input_pop;
  line_tag_t                             head_tag;
  sum_t                                  head_value;

  gmb_sync_fifo #(
      .DEPTH(INPUT_DEPTH),
      .WIDTH(TOKEN_WIDTH)
  ) u_input (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_chain_valid && !input_full),
      .i_wdata({i_chain_tag, i_chain_value}),
      .i_pop  (input_pop),
      .o_rdata(input_rdata),
      .o_full (input_full),
      .o_empty(input_empty),
      .o_count(input_count)
  );

  assign o_chain_stop           = input_full;
  assign {head_tag, head_value} = input_rdata;

  // ==========================================================================
  // Gain table cache
  // ==========================================================================

  logic                              loaded_valid_r;
  window_id_t                        loaded_window_r;
  logic                              loaded_bank_r;
  logic       [     POINT_WIDTH-1:0] loaded_point_r;
  gain_t                             low_r              [NUM_LINES];
  gain_t                             high_r             [NUM_LINES];
  gain_t                             next_r             [NUM_LINES];
  logic                              next_valid_r;

  logic                              load_active_r;
  logic                              load_prefetch_r;
  logic       [LOAD_INDEX_WIDTH-1:0] load_index_r;
  logic       [     POINT_WIDTH-1:0] load_point_r;
  logic                              capture_valid_r;
  logic                              capture_prefetch_r;
  logic       [LOAD_INDEX_WIDTH-1:0] capture_index_r;

  logic       [     POINT_WIDTH-1:0] head_point;
  logic       [  FRACTION_WIDTH-1:0] head_fraction;
  logic                              head_window_match;
  logic                              hit;
  logic                              shift_hit;
  logic                              start_reload;
  logic                              window_end;
  logic                              load_last;
  logic                              capture_last;
  logic                              start_prefetch;
  logic       [     POINT_WIDTH-1:0] prefetch_point;
  logic       [      LINE_WIDTH-1:0] request_line;
  logic       [     POINT_WIDTH-1:0] request_point;

  assign head_point = head_tag.tag.sample[SAMPLE_INDEX_WIDTH-1:TABLE_STEP_SHIFT];
  assign head_fraction = head_tag.tag.sample[TABLE_STEP_SHIFT-1:0];
  assign head_window_match = loaded_valid_r && (head_tag.tag.window == loaded_window_r);
  assign hit = head_window_match && (head_point == loaded_point_r);
  assign shift_hit = head_window_match && next_valid_r && (head_point == loaded_point_r + 1'b1);
  assign input_pop = !input_empty && (hit || shift_hit);
  assign start_reload = !input_empty && !hit && !shift_hit && !load_active_r && !capture_valid_r;
  assign window_end        = input_pop && head_tag.tag.last && (head_tag.line == LINE_WIDTH'(NUM_LINES - 1));

  assign load_last         = load_prefetch_r ? (load_index_r == LOAD_INDEX_WIDTH'(NUM_LINES - 1)) :
                                               (load_index_r == LOAD_INDEX_WIDTH'(RELOAD_READS - 1));
  assign capture_last      = capture_prefetch_r ? (capture_index_r == LOAD_INDEX_WIDTH'(NUM_LINES - 1)) :
                                                  (capture_index_r == LOAD_INDEX_WIDTH'(RELOAD_READS - 1));

  // Prefetch the point after the high one, once a load or shift settles
  always_comb begin
    start_prefetch = 1'b0;
    prefetch_point = loaded_point_r + POINT_WIDTH'(2);
    if (input_pop && shift_hit && !window_end) begin
      start_prefetch = (loaded_point_r + POINT_WIDTH'(2) < LAST_POINT);
      prefetch_point = loaded_point_r + POINT_WIDTH'(3);
    end else if (capture_valid_r && !capture_prefetch_r && capture_last) begin
      start_prefetch = (load_point_r + 1'b1 < LAST_POINT);
      prefetch_point = load_point_r + POINT_WIDTH'(2);
    end
  end

  // Request address
  always_comb begin
    if (load_prefetch_r) begin
      request_line  = load_index_r[LINE_WIDTH-1:0];
      request_point = load_point_r;
    end else begin
      request_line  = load_index_r[LOAD_INDEX_WIDTH-1:1];
      request_point = load_point_r + POINT_WIDTH'(load_index_r[0]);
    end
  end

  assign o_table_req = load_active_r;
  assign o_table_bank = loaded_bank_r;
  assign o_table_addr = TABLE_ADDR_WIDTH'(request_line) * TABLE_ADDR_WIDTH'(TABLE_POINTS) +
      TABLE_ADDR_WIDTH'(request_point);

  // Load sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_valid_r     <= 1'b0;
      loaded_window_r    <= '0;
      loaded_bank_r      <= 1'b0;
      loaded_point_r     <= '0;
      next_valid_r       <= 1'b0;
      load_active_r      <= 1'b0;
      load_prefetch_r    <= 1'b0;
      load_index_r       <= '0;
      load_point_r       <= '0;
      capture_valid_r    <= 1'b0;
      capture_prefetch_r <= 1'b0;
      capture_index_r    <= '0;
    end else begin
      capture_valid_r    <= load_active_r;
      capture_prefetch_r <= load_prefetch_r;
      capture_index_r    <= load_index_r;

      if (load_active_r) begin
        load_index_r <= load_index_r + 1'b1;
        if (load_last) begin
          load_active_r <= 1'b0;
        end
      end

      if (start_reload) begin
        loaded_valid_r  <= 1'b0;
        next_valid_r    <= 1'b0;
        loaded_window_r <= head_tag.tag.window;
        loaded_bank_r   <= i_desc[head_tag.tag.window].bank;
        load_active_r   <= 1'b1;
        load_prefetch_r <= 1'b0;
        load_index_r    <= '0;
        load_point_r    <= head_point;
      end

      if (capture_valid_r && capture_last) begin
        if (capture_prefetch_r) begin
          next_valid_r <= 1'b1;
        end else begin
          loaded_valid_r <= 1'b1;
          loaded_point_r <= load_point_r;
        end
      end

      if (input_pop && shift_hit) begin
        loaded_point_r <= loaded_point_r + 1'b1;
        next_valid_r   <= 1'b0;
      end

      if (start_prefetch) begin
        load_active_r   <= 1'b1;
        load_prefetch_r <= 1'b1;
        load_index_r    <= '0;
        load_point_r    <= prefetch_point;
      end

      // The last token of a window drops the cache, so that a later window
      // with the same id loads its own bank.
      if (window_end) begin
        loaded_valid_r  <= 1'b0;
        next_valid_r    <= 1'b0;
        load_active_r   <= 1'b0;
        capture_valid_r <= 1'b0;
      end
    end
  end

  // Cached points
  always_ff @(posedge i_clk) begin
    if (capture_valid_r) begin
      if (capture_prefetch_r) begin
        next_r[capture_index_r[LINE_WIDTH-1:0]] <= gain_t'(i_table_data[GAIN_WIDTH-1:0]);
      end else if (capture_index_r[0]) begin
        high_r[capture_index_r[LOAD_INDEX_WIDTH-1:1]] <= gain_t'(i_table_data[GAIN_WIDTH-1:0]);
      end else begin
        low_r[capture_index_r[LOAD_INDEX_WIDTH-1:1]] <= gain_t'(i_table_data[GAIN_WIDTH-1:0]);
      end
    end

    if (input_pop && shift_hit) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        low_r[l]  <= high_r[l];
        high_r[l] <= next_r[l];
      end
    end
  end

  // ==========================================================================
  // Gain interpolation and product
  // ==========================================================================

  logic                                    s1_valid_r;
  line_tag_t                               s1_tag_r;
  sum_t                                    s1_value_r;
  gain_t                                   s1_low_r;
  gain_t                                   s1_step_r;
  logic        [       FRACTION_WIDTH-1:0] s1_fraction_r;

  logic                                    s2_valid_r;
  line_tag_t                               s2_tag_r;
  sum_t                                    s2_value_r;
  gain_t                                   s2_low_r;
  logic signed [        PRODUCT_WIDTH-1:0] s2_product_r;

  logic                                    s3_valid_r;
  line_tag_t                               s3_tag_r;
  sum_t                                    s3_value_r;
  gain_t                                   s3_gain_r;

  logic                                    s4_valid_r;
  line_tag_t                               s4_tag_r;
  logic        [    LOW_PRODUCT_WIDTH-1:0] s4_low_r;
  logic signed [   HIGH_PRODUCT_WIDTH-1:0] s4_high_r;

  logic                                    s5_valid_r;
  line_tag_t                               s5_tag_r;
  logic signed [         RESULT_WIDTH-1:0] s5_result_r;

  gain_t                                   head_low;
  gain_t                                   head_high;
  gain_t                                   rounded_step;
  logic        [LOW_PRODUCT_WIDTH-SPLIT:0] low_rounded;

  always_comb begin
    if (shift_hit) begin
      head_low  = high_r[head_tag.line];
      head_high = next_r[head_tag.line];
    end else begin
      head_low  = low_r[head_tag.line];
      head_high = high_r[head_tag.line];
    end
  end

  assign rounded_step = gain_t'((s2_product_r + $signed(PRODUCT_WIDTH'(128))) >>> TABLE_STEP_SHIFT);
  assign low_rounded  = (LOW_PRODUCT_WIDTH - SPLIT + 1)'(({1'b0, s4_low_r} + (LOW_PRODUCT_WIDTH + 1)'(8192)) >> SPLIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= input_pop;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    // Table step
    if (input_pop) begin
      s1_tag_r      <= head_tag;
      s1_value_r    <= head_value;
      s1_low_r      <= head_low;
      s1_step_r     <= head_high - head_low;
      s1_fraction_r <= head_fraction;
    end

    // Step times fraction
    if (s1_valid_r) begin
      s2_tag_r     <= s1_tag_r;
      s2_value_r   <= s1_value_r;
      s2_low_r     <= s1_low_r;
      s2_product_r <= s1_step_r * $signed({1'b0, s1_fraction_r});
    end

    // Interpolated gain
    if (s2_valid_r) begin
      s3_tag_r   <= s2_tag_r;
      s3_value_r <= s2_value_r;
      s3_gain_r  <= s2_low_r + rounded_step;
    end

    // Split product, low half unsigned
    if (s3_valid_r) begin
      s4_tag_r  <= s3_tag_r;
      s4_low_r  <= s3_value_r[SPLIT-1:0] * s3_gain_r[GAIN_WIDTH-1:0];
      s4_high_r <= $signed(s3_value_r[SUM_WIDTH-1:SPLIT]) * s3_gain_r;
    end

    // Rounded sum of the halves
    if (s4_valid_r) begin
      s5_tag_r    <= s4_tag_r;
      s5_result_r <= RESULT_WIDTH'(s4_high_r) + RESULT_WIDTH'($signed({1'b0, low_rounded}));
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  descriptor_t out_desc;
  record_t     out_record;
  out_t        saturated;
  logic        out_first;

  assign out_desc   = i_desc[s5_tag_r.tag.window];
  assign out_record = i_record[s5_tag_r.tag.window];
  assign out_first  = (s5_tag_r.tag.sample == '0);

  always_comb begin
    if (s5_result_r > OUT_MAX) begin
      saturated = OUT_MAX[OUT_WIDTH-1:0];
    end else if (s5_result_r < OUT_MIN) begin
      saturated = OUT_MIN[OUT_WIDTH-1:0];
    end else begin
      saturated = s5_result_r[OUT_WIDTH-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_line_valid     <= 1'b0;
      o_window_done    <= 1'b0;
      o_window_done_id <= '0;
    end else begin
      o_line_valid <= s5_valid_r;
      o_window_done    <= s5_valid_r && s5_tag_r.tag.last && (s5_tag_r.line == LINE_WIDTH'(NUM_LINES - 1));
      o_window_done_id <= s5_tag_r.tag.window;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s5_valid_r) begin
      o_line_record <= RECORD_WIDTH'(s5_tag_r.line);
      o_line_first  <= out_first;
      o_line_last   <= s5_tag_r.tag.last;
      o_line_value  <= saturated;
    end

    // Header fields move only at the ends of a line
    if (s5_valid_r && (out_first || s5_tag_r.tag.last)) begin
      o_line_bank      <= out_desc.bank;
      o_line_frame     <= out_desc.frame;
      o_line_tx_index  <= out_desc.tx_index;
      o_line_number    <= s5_tag_r.line;
      o_line_overlap   <= 1'b0;
      o_line_direction <= 16'({out_desc.tx_index, s5_tag_r.line});
      o_line_angle     <= out_record.sine[s5_tag_r.line];
      o_line_length    <= out_desc.length;
      o_line_status    <= i_status[s5_tag_r.tag.window];
    end
  end

  // Fields that the overlap combiner will read
  logic unused_inputs;
  assign unused_inputs = ^{
    i_tx_per_frame[0],
    i_tx_per_frame[1],
    i_table_data[DEPTH_WEIGHT_WIDTH-1:GAIN_WIDTH],
    out_desc.slot,
    out_desc.skip,
    out_record.tx_index,
    out_record.overlap,
    out_record.shape,
    out_record.fnumber,
    out_record.sine_tx,
    out_record.cosine,
    out_record.zone_bound,
    out_record.spacing_log2,
    input_count
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_input_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chain_valid |-> !input_full);

  a_point_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) input_pop |-> head_point < LAST_POINT);

  a_table_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_table_req |-> o_table_addr < TABLE_ADDR_WIDTH'(NUM_LINES * TABLE_POINTS));

  a_no_reload_while_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_reload |-> !capture_valid_r);
`endif

endmodule
