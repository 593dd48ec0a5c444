// ============================================================================
// gmb_corrector.sv  Line-artifact corrector, gain and overlap modes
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
    // Record deadline of every accepted window
    input  logic                               i_record_valid,
    input  window_id_t                         i_window_id,
    input  logic                               i_skip,
    // Window information, indexed by window id
    input  descriptor_t                        i_desc          [4],
    input  record_t                            i_record        [4],
    input  status_t                            i_status        [4],
    input  logic          [  TX_INDEX_WIDTH:0] i_tx_per_frame  [2],
    input  logic                               i_format        [2],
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
    output logic                               o_line_format16,
    output window_id_t                         o_line_window,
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

  localparam int NUM_WINDOWS = 2 ** WINDOW_ID_WIDTH;
  localparam int INPUT_DEPTH = 16;
  localparam int TOKEN_WIDTH = $bits(line_tag_t) + SUM_WIDTH;
  localparam int EVENT_WIDTH = WINDOW_ID_WIDTH + 1;
  localparam int TABLE_VALUE_WIDTH = DEPTH_WEIGHT_WIDTH + 1;
  localparam int FRACTION_WIDTH = TABLE_STEP_SHIFT;
  localparam int POINT_WIDTH = TABLE_INDEX_WIDTH;
  localparam int STEP_PRODUCT_WIDTH = TABLE_VALUE_WIDTH + FRACTION_WIDTH + 1;
  localparam int TABLE_ADDR_WIDTH = 9;
  localparam int RELOAD_READS = 2 * NUM_LINES;
  localparam int LOAD_INDEX_WIDTH = $clog2(RELOAD_READS);
  localparam logic [POINT_WIDTH-1:0] LAST_POINT = POINT_WIDTH'(TABLE_POINTS - 1);
  localparam logic [TABLE_ADDR_WIDTH-1:0] WEIGHT_BASE = TABLE_ADDR_WIDTH'(NUM_LINES * TABLE_POINTS);

  // Split products: gain mode cuts V at bit 14, overlap mode cuts A - B at 15
  localparam int GAIN_SPLIT = GAIN_FRAC;
  localparam int WEIGHT_SPLIT = 15;
  localparam int DIFF_WIDTH = OUT_WIDTH + 1;
  localparam int X_LOW_WIDTH = WEIGHT_SPLIT;
  localparam int X_HIGH_WIDTH = SUM_WIDTH - GAIN_SPLIT;
  localparam int Y_LOW_WIDTH = DEPTH_WEIGHT_WIDTH;
  localparam int LOW_PRODUCT_WIDTH = X_LOW_WIDTH + Y_LOW_WIDTH;
  localparam int HIGH_PRODUCT_WIDTH = X_HIGH_WIDTH + TABLE_VALUE_WIDTH;
  localparam int LOW_ROUNDED_WIDTH = LOW_PRODUCT_WIDTH - GAIN_SPLIT + 1;
  localparam int RESULT_WIDTH = 32;

  localparam logic signed [RESULT_WIDTH-1:0] OUT_MAX = (1 << (OUT_WIDTH - 1)) - 1;
  localparam logic signed [RESULT_WIDTH-1:0] OUT_MIN = -(1 << (OUT_WIDTH - 1));
  localparam logic [RECORD_WIDTH-1:0] FLUSH_RECORD = RECORD_WIDTH'(NUM_LINES);
  localparam status_t CARRIED_STATUS =
      status_t'((1 << ST_MISSING_SAMPLE) | (1 << ST_WINDOW_FAULT) | (1 << ST_TAG_ERROR));
  localparam status_t NO_PARTNER = status_t'(1 << ST_NO_PARTNER);
  localparam status_t COMBINED = status_t'(1 << ST_COMBINED);
  localparam status_t DROPPED = status_t'(1 << ST_DROPPED);

  typedef logic signed [TABLE_VALUE_WIDTH-1:0] table_value_t;

  // Pipeline operations
  typedef enum logic [1:0] {
    OP_GAIN,
    OP_COMBINE,
    OP_PASS,
    OP_NONE
  } op_t;

  typedef struct packed {
    logic overlap;
    logic partner;
    logic last;
    logic store;
  } plan_t;

  typedef struct packed {
    logic                    flush;
    op_t                     op;
    logic                    store;
    logic                    emit;
    logic                    first;
    logic                    last;
    logic [RECORD_WIDTH-1:0] record;
    line_tag_t               tag;
  } entry_t;

  function automatic out_t saturate(input logic signed [RESULT_WIDTH-1:0] value);
    if (value > OUT_MAX) begin
      return OUT_MAX[OUT_WIDTH-1:0];
    end else if (value < OUT_MIN) begin
      return OUT_MIN[OUT_WIDTH-1:0];
    end
    return value[OUT_WIDTH-1:0];
  endfunction

  // ==========================================================================
  // Record deadlines and window plans
  // ==========================================================================

  // Deadlines queue up while an earlier window still has tokens or a flush
  // in the corrector, so that every plan sees the store as its predecessor
  // left it.
  logic       [EVENT_WIDTH-1:0] event_rdata;
  logic       [EVENT_WIDTH-1:0] event_count;
  logic                         event_empty;
  logic                         event_full;
  logic                         event_pop;
  window_id_t                   apply_id;
  logic                         apply_skip;

  gmb_sync_fifo #(
      .DEPTH(NUM_WINDOWS),
      .WIDTH(EVENT_WIDTH)
  ) u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_record_valid),
      .i_wdata({i_window_id, i_skip}),
      .i_pop  (event_pop),
      .o_rdata(event_rdata),
      .o_full (event_full),
      .o_empty(event_empty),
      .o_count(event_count)
  );

  assign {apply_id, apply_skip} = event_rdata;

  plan_t                              plan_r           [NUM_WINDOWS];
  logic          [   NUM_WINDOWS-1:0] plan_valid_r;
  logic                               window_open_r;
  status_t                            partner_status_r;

  // Lines in the store
  logic                               store_valid_r;
  logic                               store_pending_r;
  logic          [TX_INDEX_WIDTH-1:0] store_tx_r;
  logic          [   FRAME_WIDTH-1:0] store_frame_r;
  logic                               store_format16_r;
  sample_index_t                      store_length_r;
  sine_t         [               1:0] store_sine_r;
  status_t                            store_status_r;

  // Lines being flushed
  logic          [TX_INDEX_WIDTH-1:0] flush_tx_r;
  logic          [   FRAME_WIDTH-1:0] flush_frame_r;
  logic                               flush_format16_r;
  sample_index_t                      flush_length_r;
  sine_t         [               1:0] flush_sine_r;
  status_t                            flush_status_r;

  descriptor_t                        apply_desc;
  record_t                            apply_record;
  logic                               apply_overlap;
  logic                               apply_last;
  logic                               apply_follows;
  logic                               apply_partner;
  logic                               apply_flush;
  logic                               apply_drop;
  logic                               apply_store;
  logic                               flush_busy;
  logic                               window_end;
  window_id_t                         end_id;

  assign apply_desc = i_desc[apply_id];
  assign apply_record = i_record[apply_id];
  assign apply_overlap = !apply_skip && apply_record.overlap;
  assign apply_last = ({1'b0, apply_desc.tx_index} == i_tx_per_frame[apply_desc.bank] - 1'b1);
  assign apply_follows = ({1'b0, store_tx_r} + 1'b1 == {1'b0, apply_desc.tx_index});
  assign apply_partner = apply_overlap && store_valid_r && apply_follows &&
      (store_frame_r == apply_desc.frame) && (store_sine_r == apply_record.sine[1:0]);
  assign apply_flush = store_valid_r && !apply_partner;
  assign apply_drop = (store_length_r != apply_desc.length);
  assign apply_store = apply_overlap && !apply_last;
  assign event_pop = !event_empty && !window_open_r && !flush_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_valid_r    <= '0;
      window_open_r   <= 1'b0;
      store_valid_r   <= 1'b0;
      store_pending_r <= 1'b0;
    end else begin
      if (event_pop) begin
        plan_valid_r[apply_id] <= !apply_skip;
        window_open_r          <= !apply_skip;
        store_valid_r          <= 1'b0;
        store_pending_r        <= apply_store;
      end

      // The stored lines count once their window has left
      if (window_end) begin
        plan_valid_r[end_id] <= 1'b0;
        window_open_r        <= 1'b0;
        store_valid_r        <= store_pending_r;
        store_pending_r      <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (event_pop) begin
      plan_r[apply_id] <= '{
          overlap: apply_overlap,
          partner: apply_partner,
          last: apply_last,
          store: apply_store
      };
      partner_status_r <= store_status_r;
    end

    if (event_pop && apply_flush) begin
      flush_tx_r       <= store_tx_r;
      flush_frame_r    <= store_frame_r;
      flush_format16_r <= store_format16_r;
      flush_length_r   <= store_length_r;
      flush_sine_r     <= store_sine_r;
      flush_status_r   <= store_status_r | NO_PARTNER | (apply_drop ? DROPPED : '0);
    end

    if (event_pop && apply_store) begin
      store_tx_r       <= apply_desc.tx_index;
      store_frame_r    <= apply_desc.frame;
      // FORMAT is kept with the stored lines, because their bank can be
      // rewritten once their window has left.
      store_format16_r <= i_format[apply_desc.bank];
      store_length_r   <= apply_desc.length;
      store_sine_r     <= apply_record.sine[3:2];
    end

    if (window_end && store_pending_r) begin
      store_status_r <= i_status[end_id] & CARRIED_STATUS;
    end
  end

  // ==========================================================================
  // Input FIFO
  // ==========================================================================

  // The FIFO absorbs the table load at the start of a window. The stop is
  // a safety net and stays low when the chain runs at its specified rate.
  logic      [          TOKEN_WIDTH-1:0] input_rdata;
  logic      [$clog2(INPUT_DEPTH+1)-1:0] input_count;
  logic                                  input_empty;
  logic                                  input_full;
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
  // Table cache
  // ==========================================================================

  // Gain windows cache GAIN[l], overlap windows DEPTH_WEIGHT in every line
  logic                                loaded_valid_r;
  window_id_t                          loaded_window_r;
  logic                                loaded_bank_r;
  logic                                loaded_overlap_r;
  logic         [     POINT_WIDTH-1:0] loaded_point_r;
  table_value_t                        low_r              [NUM_LINES];
  table_value_t                        high_r             [NUM_LINES];
  table_value_t                        next_r             [NUM_LINES];
  logic                                next_valid_r;

  logic                                load_active_r;
  logic                                load_prefetch_r;
  logic         [LOAD_INDEX_WIDTH-1:0] load_index_r;
  logic         [     POINT_WIDTH-1:0] load_point_r;
  logic                                capture_valid_r;
  logic                                capture_prefetch_r;
  logic         [LOAD_INDEX_WIDTH-1:0] capture_index_r;

  plan_t                               head_plan;
  logic                                head_planned;
  logic         [     POINT_WIDTH-1:0] head_point;
  logic         [  FRACTION_WIDTH-1:0] head_fraction;
  logic                                head_window_match;
  logic                                hit;
  logic                                shift_hit;
  logic                                start_reload;
  logic                                cache_drop;
  logic                                load_last;
  logic                                capture_last;
  logic                                start_prefetch;
  logic         [     POINT_WIDTH-1:0] prefetch_point;
  logic         [      LINE_WIDTH-1:0] request_line;
  logic         [     POINT_WIDTH-1:0] request_point;
  table_value_t                        table_value;

  assign head_plan = plan_r[head_tag.tag.window];
  assign head_planned = plan_valid_r[head_tag.tag.window];
  assign head_point = head_tag.tag.sample[SAMPLE_INDEX_WIDTH-1:TABLE_STEP_SHIFT];
  assign head_fraction = head_tag.tag.sample[TABLE_STEP_SHIFT-1:0];
  assign head_window_match = loaded_valid_r && (head_tag.tag.window == loaded_window_r);
  assign hit = head_window_match && (head_point == loaded_point_r);
  assign shift_hit = head_window_match && next_valid_r && (head_point == loaded_point_r + 1'b1);
  assign start_reload = !input_empty && head_planned && !hit && !shift_hit && !load_active_r &&
      !capture_valid_r;
  assign cache_drop = input_pop && head_tag.tag.last && (head_tag.line == LINE_WIDTH'(NUM_LINES - 1));

  assign load_last         = load_prefetch_r ? (load_index_r == LOAD_INDEX_WIDTH'(NUM_LINES - 1)) :
                                               (load_index_r == LOAD_INDEX_WIDTH'(RELOAD_READS - 1));
  assign capture_last      = capture_prefetch_r ? (capture_index_r == LOAD_INDEX_WIDTH'(NUM_LINES - 1)) :
                                                  (capture_index_r == LOAD_INDEX_WIDTH'(RELOAD_READS - 1));

  // Prefetch the point after the high one, once a load or shift settles
  always_comb begin
    start_prefetch = 1'b0;
    prefetch_point = loaded_point_r + POINT_WIDTH'(2);
    if (input_pop && shift_hit && !cache_drop) begin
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
  assign o_table_addr = loaded_overlap_r ? WEIGHT_BASE + TABLE_ADDR_WIDTH'(request_point) :
      TABLE_ADDR_WIDTH'(request_line) * TABLE_ADDR_WIDTH'(TABLE_POINTS) + TABLE_ADDR_WIDTH'(request_point);
  assign table_value = loaded_overlap_r ? table_value_t'(i_table_data[DEPTH_WEIGHT_WIDTH-1:0]) :
      table_value_t'(i_table_data[GAIN_WIDTH-1:0]);

  // Load sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_valid_r     <= 1'b0;
      loaded_window_r    <= '0;
      loaded_bank_r      <= 1'b0;
      loaded_overlap_r   <= 1'b0;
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
        loaded_valid_r   <= 1'b0;
        next_valid_r     <= 1'b0;
        loaded_window_r  <= head_tag.tag.window;
        loaded_bank_r    <= i_desc[head_tag.tag.window].bank;
        loaded_overlap_r <= head_plan.overlap;
        load_active_r    <= 1'b1;
        load_prefetch_r  <= 1'b0;
        load_index_r     <= '0;
        load_point_r     <= head_point;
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
      if (cache_drop) begin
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
        next_r[capture_index_r[LINE_WIDTH-1:0]] <= table_value;
      end else if (capture_index_r[0]) begin
        high_r[capture_index_r[LOAD_INDEX_WIDTH-1:1]] <= table_value;
      end else begin
        low_r[capture_index_r[LOAD_INDEX_WIDTH-1:1]] <= table_value;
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
  // Pipeline entry
  // ==========================================================================

  logic          flush_valid;
  logic          flush_line;
  sample_index_t flush_sample;
  logic          flush_first;
  logic          flush_last;
  out_t          flush_value;
  logic          flush_active;
  logic          flush_started;
  sample_index_t flush_covered;
  logic          flush_take;
  logic          flush_hold;
  logic          store_hold;
  logic          head_weighted;
  entry_t        head_entry;
  entry_t        flush_entry;

  // Orphans take their ring slots first, and the token that writes a store
  // word waits until the flush has read the old word at that address.
  assign flush_take = flush_valid;
  assign flush_hold = flush_active && !flush_started;
  assign store_hold = head_entry.store && head_tag.line[0] && (head_tag.tag.sample[1:0] == '1) &&
      flush_active && (head_tag.tag.sample >= flush_covered);
  assign input_pop = !input_empty && head_planned && (hit || shift_hit) && !flush_take &&
      !flush_hold && !store_hold;

  // Token entry
  always_comb begin
    head_entry        = '0;
    head_entry.tag    = head_tag;
    head_entry.first  = (head_tag.tag.sample == '0);
    head_entry.last   = head_tag.tag.last;
    head_entry.record = RECORD_WIDTH'(head_tag.line);
    head_entry.store  = head_plan.store && head_tag.line[1];
    head_entry.emit   = !head_entry.store;
    if (!head_plan.overlap) begin
      head_entry.op = OP_GAIN;
    end else if (head_entry.store) begin
      head_entry.op = OP_NONE;
    end else if (head_plan.partner && !head_tag.line[1]) begin
      head_entry.op = OP_COMBINE;
    end else begin
      head_entry.op = OP_PASS;
    end
  end

  assign head_weighted = (head_entry.op == OP_GAIN) || (head_entry.op == OP_COMBINE);

  // Orphan entry
  always_comb begin
    flush_entry                = '0;
    flush_entry.flush          = 1'b1;
    flush_entry.op             = OP_PASS;
    flush_entry.emit           = 1'b1;
    flush_entry.first          = flush_first;
    flush_entry.last           = flush_last;
    flush_entry.record         = FLUSH_RECORD + RECORD_WIDTH'(flush_line);
    flush_entry.tag.tag.sample = flush_sample;
    flush_entry.tag.tag.last   = flush_last;
    flush_entry.tag.line       = {1'b1, flush_line};
  end

  // ==========================================================================
  // Line store
  // ==========================================================================

  logic   s1_valid_r;
  entry_t s1_entry_r;
  sum_t   s1_value_r;
  entry_t s2_entry_r;
  out_t   s1_saturated;
  logic   s1_token;
  logic   store_read;
  logic   store_collect;
  logic   store_write;
  out_t   partner_value;

  assign s1_saturated = saturate(RESULT_WIDTH'(s1_value_r));
  assign s1_token = s1_valid_r && !s1_entry_r.flush;
  assign store_read = s1_token && (s1_entry_r.op == OP_COMBINE) && (s1_entry_r.tag.line == '0) &&
      (s1_entry_r.tag.tag.sample[1:0] == '0);
  assign store_collect = s1_token && s1_entry_r.store;
  assign store_write = store_collect && s1_entry_r.tag.line[0] && (s1_entry_r.tag.tag.sample[1:0] == '1);

  gmb_line_store u_line_store (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_read          (store_read),
      .i_collect       (store_collect),
      .i_write         (store_write),
      .i_sample        (s1_entry_r.tag.tag.sample),
      .i_line          (s1_entry_r.tag.line[0]),
      .i_value         (s1_saturated),
      .i_partner_sample(s2_entry_r.tag.tag.sample),
      .i_partner_line  (s2_entry_r.tag.line[0]),
      .o_partner       (partner_value),
      .i_flush_start   (event_pop && apply_flush),
      .i_flush_drop    (apply_drop),
      .i_flush_length  (store_length_r),
      .i_flush_hurry   (store_hold && !input_empty && head_planned),
      .i_flush_take    (flush_take),
      .o_flush_valid   (flush_valid),
      .o_flush_line    (flush_line),
      .o_flush_sample  (flush_sample),
      .o_flush_first   (flush_first),
      .o_flush_last    (flush_last),
      .o_flush_value   (flush_value),
      .o_flush_active  (flush_active),
      .o_flush_started (flush_started),
      .o_flush_covered (flush_covered)
  );

  // ==========================================================================
  // Weight interpolation and products
  // ==========================================================================

  logic                                  s1_weighted;
  table_value_t                          s1_low_r;
  table_value_t                          s1_step_r;
  logic         [    FRACTION_WIDTH-1:0] s1_fraction_r;

  logic                                  s2_valid_r;
  sum_t                                  s2_value_r;
  out_t                                  s2_a_r;
  table_value_t                          s2_low_r;
  logic signed  [STEP_PRODUCT_WIDTH-1:0] s2_product_r;

  logic                                  s3_valid_r;
  entry_t                                s3_entry_r;
  table_value_t                          s3_weight_r;
  logic         [       X_LOW_WIDTH-1:0] s3_x_low_r;
  logic signed  [      X_HIGH_WIDTH-1:0] s3_x_high_r;
  sum_t                                  s3_addend_r;

  logic                                  s4_valid_r;
  entry_t                                s4_entry_r;
  logic         [ LOW_PRODUCT_WIDTH-1:0] s4_low_r;
  logic signed  [HIGH_PRODUCT_WIDTH-1:0] s4_high_r;
  sum_t                                  s4_addend_r;

  logic                                  s5_valid_r;
  entry_t                                s5_entry_r;
  logic signed  [      RESULT_WIDTH-1:0] s5_result_r;

  table_value_t                          head_low;
  table_value_t                          head_high;
  table_value_t                          rounded_step;
  logic signed  [        DIFF_WIDTH-1:0] difference;
  logic         [ LOW_ROUNDED_WIDTH-1:0] low_rounded;
  logic                                  s3_weighted;

  always_comb begin
    if (shift_hit) begin
      head_low  = high_r[head_tag.line];
      head_high = next_r[head_tag.line];
    end else begin
      head_low  = low_r[head_tag.line];
      head_high = high_r[head_tag.line];
    end
  end

  assign s1_weighted = (s1_entry_r.op == OP_GAIN) || (s1_entry_r.op == OP_COMBINE);
  assign s3_weighted = (s3_entry_r.op == OP_GAIN) || (s3_entry_r.op == OP_COMBINE);
  assign rounded_step = table_value_t'((s2_product_r + $signed(
      STEP_PRODUCT_WIDTH'(128)
  )) >>> TABLE_STEP_SHIFT);
  assign difference = DIFF_WIDTH'(s2_a_r) - DIFF_WIDTH'(partner_value);

  always_comb begin
    if (s4_entry_r.op == OP_COMBINE) begin
      low_rounded = LOW_ROUNDED_WIDTH'(({1'b0, s4_low_r} + (LOW_PRODUCT_WIDTH + 1)'(1 << (WEIGHT_SPLIT - 1)))
                                       >> WEIGHT_SPLIT);
    end else begin
      low_rounded = LOW_ROUNDED_WIDTH'(({1'b0, s4_low_r} + (LOW_PRODUCT_WIDTH + 1)'(1 << (GAIN_SPLIT - 1)))
                                       >> GAIN_SPLIT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= input_pop || flush_take;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    // Entry and table step
    if (flush_take) begin
      s1_entry_r <= flush_entry;
      s1_value_r <= SUM_WIDTH'(flush_value);
    end else if (input_pop) begin
      s1_entry_r <= head_entry;
      s1_value_r <= head_value;
      if (head_weighted) begin
        s1_low_r      <= head_low;
        s1_step_r     <= head_high - head_low;
        s1_fraction_r <= head_fraction;
      end
    end

    // Step times fraction, own line saturated
    if (s1_valid_r) begin
      s2_entry_r <= s1_entry_r;
      s2_value_r <= s1_value_r;
      s2_a_r     <= s1_saturated;
      if (s1_weighted) begin
        s2_low_r     <= s1_low_r;
        s2_product_r <= s1_step_r * $signed({1'b0, s1_fraction_r});
      end
    end

    // Interpolated weight and product operands
    if (s2_valid_r) begin
      s3_entry_r <= s2_entry_r;
      case (s2_entry_r.op)
        OP_GAIN: begin
          s3_weight_r <= s2_low_r + rounded_step;
          s3_x_low_r  <= X_LOW_WIDTH'(s2_value_r[GAIN_SPLIT-1:0]);
          s3_x_high_r <= s2_value_r[SUM_WIDTH-1:GAIN_SPLIT];
          s3_addend_r <= '0;
        end
        OP_COMBINE: begin
          s3_weight_r <= s2_low_r + rounded_step;
          s3_x_low_r  <= difference[WEIGHT_SPLIT-1:0];
          s3_x_high_r <= X_HIGH_WIDTH'($signed(difference[DIFF_WIDTH-1:WEIGHT_SPLIT]));
          s3_addend_r <= SUM_WIDTH'(partner_value);
        end
        OP_PASS: begin
          s3_addend_r <= s2_value_r;
        end
        default: ;
      endcase
    end

    // Split products
    if (s3_valid_r) begin
      s4_entry_r  <= s3_entry_r;
      s4_addend_r <= s3_addend_r;
      if (s3_weighted) begin
        s4_low_r  <= s3_x_low_r * s3_weight_r[Y_LOW_WIDTH-1:0];
        s4_high_r <= s3_x_high_r * s3_weight_r;
      end
    end

    // Rounded sum
    if (s4_valid_r) begin
      s5_entry_r <= s4_entry_r;
      if (s4_entry_r.op == OP_PASS) begin
        s5_result_r <= RESULT_WIDTH'(s4_addend_r);
      end else begin
        s5_result_r <= RESULT_WIDTH'(s4_high_r) + RESULT_WIDTH'($signed({1'b0, low_rounded})) +
            RESULT_WIDTH'(s4_addend_r);
      end
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  descriptor_t                        out_desc;
  record_t                            out_record;
  plan_t                              out_plan;
  window_id_t                         out_window;
  logic                               out_format16;
  logic          [   FRAME_WIDTH-1:0] out_frame;
  logic          [TX_INDEX_WIDTH-1:0] out_tx;
  logic                               out_overlap;
  sine_t                              out_angle;
  sample_index_t                      out_length;
  status_t                            out_status;
  logic          [              15:0] out_direction;

  assign out_window = s5_entry_r.tag.tag.window;
  assign out_desc   = i_desc[out_window];
  assign out_record = i_record[out_window];
  assign out_plan   = plan_r[out_window];

  // Header fields of the line
  always_comb begin
    if (s5_entry_r.flush) begin
      out_format16 = flush_format16_r;
      out_frame    = flush_frame_r;
      out_tx       = flush_tx_r;
      out_overlap  = 1'b1;
      out_angle    = flush_sine_r[s5_entry_r.tag.line[0]];
      out_length   = flush_length_r;
      out_status   = flush_status_r;
    end else begin
      out_format16 = i_format[out_desc.bank];
      out_frame    = out_desc.frame;
      out_tx       = out_desc.tx_index;
      out_overlap  = out_plan.overlap;
      out_angle    = out_record.sine[s5_entry_r.tag.line];
      out_length   = out_desc.length;
      out_status   = i_status[out_window];
      if (s5_entry_r.op == OP_COMBINE) begin
        out_status = out_status | partner_status_r | COMBINED;
      end else if (out_plan.overlap) begin
        out_status = out_status | NO_PARTNER;
      end
    end

    // Direction 2 t + line in overlap mode, 4 t + line otherwise
    if (out_overlap) begin
      out_direction = 16'({out_tx, 1'b0}) + 16'(s5_entry_r.tag.line);
    end else begin
      out_direction = 16'({out_tx, s5_entry_r.tag.line});
    end
  end

  assign window_end = s5_valid_r && !s5_entry_r.flush && s5_entry_r.tag.tag.last &&
      (s5_entry_r.tag.line == LINE_WIDTH'(NUM_LINES - 1));
  assign end_id = out_window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_line_valid     <= 1'b0;
      o_window_done    <= 1'b0;
      o_window_done_id <= '0;
    end else begin
      o_line_valid     <= s5_valid_r && s5_entry_r.emit;
      o_window_done    <= window_end;
      o_window_done_id <= end_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s5_valid_r && s5_entry_r.emit) begin
      o_line_record <= s5_entry_r.record;
      o_line_first  <= s5_entry_r.first;
      o_line_last   <= s5_entry_r.last;
      o_line_value  <= saturate(s5_result_r);
    end

    // Header fields move only at the ends of a line
    if (s5_valid_r && s5_entry_r.emit && (s5_entry_r.first || s5_entry_r.last)) begin
      o_line_format16  <= out_format16;
      o_line_window    <= out_window;
      o_line_frame     <= out_frame;
      o_line_tx_index  <= out_tx;
      o_line_number    <= s5_entry_r.tag.line;
      o_line_overlap   <= out_overlap;
      o_line_direction <= out_direction;
      o_line_angle     <= out_angle;
      o_line_length    <= out_length;
      o_line_status    <= out_status;
    end
  end

  // A flush entry counts as busy until it has left the last stage
  assign flush_busy = flush_active || (s1_valid_r && s1_entry_r.flush) || (s2_valid_r && s2_entry_r.flush) ||
      (s3_valid_r && s3_entry_r.flush) || (s4_valid_r && s4_entry_r.flush) ||
      (s5_valid_r && s5_entry_r.flush);

  // Record fields that the corrector does not read
  logic unused_inputs;
  assign unused_inputs = ^{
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
    apply_desc.slot,
    apply_desc.skip,
    apply_record.tx_index,
    apply_record.shape,
    apply_record.fnumber,
    apply_record.sine_tx,
    apply_record.cosine,
    apply_record.zone_bound,
    apply_record.spacing_log2,
    head_plan.last,
    s5_entry_r.store,
    out_plan.partner,
    out_plan.last,
    out_plan.store,
    s1_entry_r.first,
    event_count,
    input_count
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_input_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chain_valid |-> !input_full);

  a_events_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_valid |-> !event_full);

  a_point_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) input_pop |-> head_point < LAST_POINT);

  a_table_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_table_req |-> o_table_addr < WEIGHT_BASE + TABLE_ADDR_WIDTH'(TABLE_POINTS));

  a_no_reload_while_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_reload |-> !capture_valid_r);

  a_token_of_open_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) input_pop |-> window_open_r);

  a_plan_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_pop |-> !flush_active && !window_open_r);

  a_end_of_open_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_end |-> window_open_r);

  a_store_within_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store_collect |-> s1_entry_r.tag.tag.sample < store_length_r);
`endif

endmodule
