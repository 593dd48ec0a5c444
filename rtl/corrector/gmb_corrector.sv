// ============================================================================
// gmb_corrector.sv  Line-artifact corrector, gain and overlap modes
// ============================================================================

module gmb_corrector
  import gmb_pkg::*;
#(
    parameter  int RECORD_WIDTH = $clog2(LINE_RECORDS),
    localparam int GEN_WIDTH    = 16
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
    input  iq_bank_t                           i_iq_bank       [2],
    input  logic          [     GEN_WIDTH-1:0] i_bank_gen,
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
    output sample_index_t                      o_line_sample,
    output out_t                               o_line_value,
    output iq_settings_t                       o_line_settings,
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
  localparam int TABLE_VALUE_WIDTH = DEPTH_WEIGHT_WIDTH + 1;
  localparam int FRACTION_WIDTH = TABLE_STEP_SHIFT;
  localparam int POINT_WIDTH = TABLE_INDEX_WIDTH;
  localparam int STEP_PRODUCT_WIDTH = TABLE_VALUE_WIDTH + FRACTION_WIDTH + 1;
  localparam logic [POINT_WIDTH-1:0] LAST_POINT = POINT_WIDTH'(TABLE_POINTS - 1);

  // Split products: gain mode cuts V at bit 14, overlap mode cuts A - B at 15
  localparam int GAIN_SPLIT = GAIN_FRAC;
  localparam int WEIGHT_SPLIT = 15;
  localparam int DIFF_WIDTH = OUT_WIDTH + 1;
  localparam int X_LOW_WIDTH = WEIGHT_SPLIT;
  localparam int X_HIGH_WIDTH = SUM_WIDTH - GAIN_SPLIT;
  localparam int Y_LOW_WIDTH = DEPTH_WEIGHT_WIDTH;
  localparam int LOW_PRODUCT_WIDTH = X_LOW_WIDTH + Y_LOW_WIDTH;
  localparam int LOW_WEIGHT_SPLIT = 9;
  localparam int LOWER_PRODUCT_WIDTH = X_LOW_WIDTH + LOW_WEIGHT_SPLIT;
  localparam int UPPER_PRODUCT_WIDTH = X_LOW_WIDTH + Y_LOW_WIDTH - LOW_WEIGHT_SPLIT;
  localparam int HIGH_PRODUCT_WIDTH = X_HIGH_WIDTH + TABLE_VALUE_WIDTH;
  localparam int LOW_ROUNDED_WIDTH = LOW_PRODUCT_WIDTH - GAIN_SPLIT + 1;
  localparam int RESULT_WIDTH = 32;

  localparam logic signed [RESULT_WIDTH-1:0] OUT_MAX = (1 << (OUT_WIDTH - 1)) - 1;
  localparam logic signed [RESULT_WIDTH-1:0] OUT_MIN = -(1 << (OUT_WIDTH - 1));
  localparam logic [RECORD_WIDTH-1:0] FLUSH_RECORD = RECORD_WIDTH'(NUM_LINES);
  localparam status_t NO_PARTNER = status_t'(1 << ST_NO_PARTNER);
  localparam status_t COMBINED = status_t'(1 << ST_COMBINED);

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

  logic          [   NUM_WINDOWS-1:0] plan_valid;
  logic          [   NUM_WINDOWS-1:0] plan_overlap;
  logic          [   NUM_WINDOWS-1:0] plan_partner;
  logic          [   NUM_WINDOWS-1:0] plan_store;
  logic                               window_open;
  status_t                            partner_status;
  logic                               flush_start;
  logic                               flush_drop;
  sample_index_t                      store_length;
  logic          [TX_INDEX_WIDTH-1:0] flush_tx;
  logic          [   FRAME_WIDTH-1:0] flush_frame;
  iq_settings_t                       flush_settings;
  sample_index_t                      flush_length;
  sine_t         [               1:0] flush_sine;
  status_t                            flush_status;
  logic                               flush_busy;
  logic                               window_end;
  window_id_t                         end_id;

  gmb_corrector_plan u_plan (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_record_valid  (i_record_valid),
      .i_window_id     (i_window_id),
      .i_skip          (i_skip),
      .i_desc          (i_desc),
      .i_record        (i_record),
      .i_status        (i_status),
      .i_tx_per_frame  (i_tx_per_frame),
      .i_format        (i_format),
      .i_iq_bank       (i_iq_bank),
      .i_bank_gen      (i_bank_gen),
      .i_window_end    (window_end),
      .i_end_id        (end_id),
      .i_flush_busy    (flush_busy),
      .o_plan_valid    (plan_valid),
      .o_plan_overlap  (plan_overlap),
      .o_plan_partner  (plan_partner),
      .o_plan_store    (plan_store),
      .o_window_open   (window_open),
      .o_partner_status(partner_status),
      .o_flush_start   (flush_start),
      .o_flush_drop    (flush_drop),
      .o_store_length  (store_length),
      .o_flush_tx      (flush_tx),
      .o_flush_frame   (flush_frame),
      .o_flush_settings(flush_settings),
      .o_flush_length  (flush_length),
      .o_flush_sine    (flush_sine),
      .o_flush_status  (flush_status)
  );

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
      .i_clear(1'b0),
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

  plan_t                             head_plan;
  logic                              head_planned;
  logic         [   POINT_WIDTH-1:0] head_point;
  logic         [FRACTION_WIDTH-1:0] head_fraction;
  logic                              hit;
  logic                              shift_hit;
  logic                              cache_drop;
  table_value_t                      head_low;
  table_value_t                      head_high;

  assign head_plan = '{
          overlap: plan_overlap[head_tag.tag.window],
          partner: plan_partner[head_tag.tag.window],
          store: plan_store[head_tag.tag.window]
      };
  assign head_planned = plan_valid[head_tag.tag.window];
  assign head_point = head_tag.tag.sample[SAMPLE_INDEX_WIDTH-1:TABLE_STEP_SHIFT];
  assign head_fraction = head_tag.tag.sample[TABLE_STEP_SHIFT-1:0];
  assign cache_drop = input_pop && head_tag.tag.last && (head_tag.line == LINE_WIDTH'(NUM_LINES - 1));

  // The last token of a window drops the cache, so that a later window
  // with the same id loads its own bank.
  gmb_corrector_cache u_cache (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_head_valid  (!input_empty && head_planned),
      .i_head_window (head_tag.tag.window),
      .i_head_point  (head_point),
      .i_head_line   (head_tag.line),
      .i_head_bank   (i_desc[head_tag.tag.window].bank),
      .i_head_overlap(head_plan.overlap),
      .i_pop         (input_pop),
      .i_drop        (cache_drop),
      .o_hit         (hit),
      .o_shift_hit   (shift_hit),
      .o_low         (head_low),
      .o_high        (head_high),
      .o_table_req   (o_table_req),
      .o_table_bank  (o_table_bank),
      .o_table_addr  (o_table_addr),
      .i_table_data  (i_table_data)
  );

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
      .i_flush_start   (flush_start),
      .i_flush_drop    (flush_drop),
      .i_flush_length  (store_length),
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

  logic                                   s1_weighted;
  table_value_t                           s1_low_r;
  table_value_t                           s1_step_r;
  logic         [     FRACTION_WIDTH-1:0] s1_fraction_r;

  logic                                   s2_valid_r;
  sum_t                                   s2_value_r;
  out_t                                   s2_a_r;
  table_value_t                           s2_low_r;
  logic signed  [ STEP_PRODUCT_WIDTH-1:0] s2_product_r;

  logic                                   s3_valid_r;
  entry_t                                 s3_entry_r;
  table_value_t                           s3_weight_r;
  logic         [        X_LOW_WIDTH-1:0] s3_x_low_r;
  logic signed  [       X_HIGH_WIDTH-1:0] s3_x_high_r;
  sum_t                                   s3_addend_r;

  logic                                   s4_valid_r;
  entry_t                                 s4_entry_r;
  logic         [LOWER_PRODUCT_WIDTH-1:0] s4_low_lower_r;
  logic         [UPPER_PRODUCT_WIDTH-1:0] s4_low_upper_r;
  logic signed  [ HIGH_PRODUCT_WIDTH-1:0] s4_high_r;
  sum_t                                   s4_addend_r;

  logic                                   s5_valid_r;
  entry_t                                 s5_entry_r;
  logic signed  [       RESULT_WIDTH-1:0] s5_rounded_r;
  sum_t                                   s5_addend_r;
  logic signed  [       RESULT_WIDTH-1:0] result;

  table_value_t                           rounded_step;
  logic signed  [         DIFF_WIDTH-1:0] difference;
  logic         [    LOW_PRODUCT_WIDTH:0] low_sum;
  logic         [  LOW_ROUNDED_WIDTH-1:0] low_rounded;
  logic                                   s3_weighted;

  assign s1_weighted = (s1_entry_r.op == OP_GAIN) || (s1_entry_r.op == OP_COMBINE);
  assign s3_weighted = (s3_entry_r.op == OP_GAIN) || (s3_entry_r.op == OP_COMBINE);
  assign rounded_step = table_value_t'((s2_product_r + $signed(
      STEP_PRODUCT_WIDTH'(128)
  )) >>> TABLE_STEP_SHIFT);
  assign difference = DIFF_WIDTH'(s2_a_r) - DIFF_WIDTH'(partner_value);
  assign result = s5_rounded_r + RESULT_WIDTH'(s5_addend_r);

  assign low_sum = (LOW_PRODUCT_WIDTH + 1)'(s4_low_lower_r) +
      ((LOW_PRODUCT_WIDTH + 1)'(s4_low_upper_r) << LOW_WEIGHT_SPLIT);

  always_comb begin
    if (s4_entry_r.op == OP_COMBINE) begin
      low_rounded = LOW_ROUNDED_WIDTH'((low_sum + (LOW_PRODUCT_WIDTH + 1)'(1 << (WEIGHT_SPLIT - 1)))
                                       >> WEIGHT_SPLIT);
    end else begin
      low_rounded = LOW_ROUNDED_WIDTH'((low_sum + (LOW_PRODUCT_WIDTH + 1)'(1 << (GAIN_SPLIT - 1)))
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

    // Split products. The low product is formed in two parts, on the weight
    // bits below and above LOW_WEIGHT_SPLIT, and summed in the next stage,
    // which passes the addend on to the output register. No stage then
    // holds more than two carry chains in a row.
    if (s3_valid_r) begin
      s4_entry_r  <= s3_entry_r;
      s4_addend_r <= s3_addend_r;
      if (s3_weighted) begin
        s4_low_lower_r <= s3_x_low_r * s3_weight_r[LOW_WEIGHT_SPLIT-1:0];
        s4_low_upper_r <= s3_x_low_r * s3_weight_r[Y_LOW_WIDTH-1:LOW_WEIGHT_SPLIT];
        s4_high_r      <= s3_x_high_r * s3_weight_r;
      end
    end

    // Rounded sum
    if (s4_valid_r) begin
      s5_entry_r  <= s4_entry_r;
      s5_addend_r <= s4_addend_r;
      if (s4_entry_r.op == OP_PASS) begin
        s5_rounded_r <= '0;
      end else begin
        s5_rounded_r <= RESULT_WIDTH'(s4_high_r) + RESULT_WIDTH'($signed({1'b0, low_rounded}));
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
  iq_settings_t                       bank_settings;
  iq_settings_t                       out_settings;
  logic          [   FRAME_WIDTH-1:0] out_frame;
  logic          [TX_INDEX_WIDTH-1:0] out_tx;
  logic                               out_overlap;
  sine_t                              out_angle;
  sample_index_t                      out_length;
  status_t                            out_status;
  logic          [              15:0] out_direction;

  assign out_window = s5_entry_r.tag.tag.window;
  assign out_desc = i_desc[out_window];
  assign out_record = i_record[out_window];
  assign out_plan = '{
          overlap: plan_overlap[out_window],
          partner: plan_partner[out_window],
          store: plan_store[out_window]
      };

  assign bank_settings = '{
          iq: i_iq_bank[out_desc.bank].iq,
          decim: i_iq_bank[out_desc.bank].decim,
          phase_inc: i_iq_bank[out_desc.bank].phase_inc,
          format16: i_format[out_desc.bank],
          bank: out_desc.bank
      };

  // Header fields of the line
  always_comb begin
    if (s5_entry_r.flush) begin
      out_settings = flush_settings;
      out_frame    = flush_frame;
      out_tx       = flush_tx;
      out_overlap  = 1'b1;
      out_angle    = flush_sine[s5_entry_r.tag.line[0]];
      out_length   = flush_length;
      out_status   = flush_status;
    end else begin
      out_settings = bank_settings;
      out_frame    = out_desc.frame;
      out_tx       = out_desc.tx_index;
      out_overlap  = out_plan.overlap;
      out_angle    = out_record.sine[s5_entry_r.tag.line];
      out_length   = out_desc.length;
      out_status   = i_status[out_window];
      if (s5_entry_r.op == OP_COMBINE) begin
        out_status = out_status | partner_status | COMBINED;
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
      o_window_done_id <= window_end ? end_id : o_window_done_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s5_valid_r && s5_entry_r.emit) begin
      o_line_record   <= s5_entry_r.record;
      o_line_first    <= s5_entry_r.first;
      o_line_last     <= s5_entry_r.last;
      o_line_sample   <= s5_entry_r.tag.tag.sample;
      o_line_value    <= saturate(result);
      o_line_settings <= out_settings;
    end

    // Header fields move only at the ends of a line
    if (s5_valid_r && s5_entry_r.emit && (s5_entry_r.first || s5_entry_r.last)) begin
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

  // FORMAT is the settings bit, so the two outputs never differ
  assign o_line_format16 = o_line_settings.format16;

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
    s5_entry_r.store,
    out_plan.partner,
    out_plan.store,
    s1_entry_r.first,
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

  a_token_of_open_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) input_pop |-> window_open);

  a_plan_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_start |-> !flush_active && !window_open);

  a_store_within_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store_collect |-> s1_entry_r.tag.tag.sample < store_length);
`endif

endmodule
