// ============================================================================
// gmb_delay_gen.sv  Per-slice delays and aperture weights
// ============================================================================

module gmb_delay_gen
  import gmb_pkg::*;
#(
    parameter int NUM_CHANNELS = 128,
    parameter int SLICE_INDEX  = 0
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Time base
    input  logic                                    i_tick,
    input  logic          [         SLOT_WIDTH-1:0] i_slot,
    input  logic          [       PERIOD_WIDTH-1:0] i_period,
    // Wake, with the record and bank of the window
    input  logic                                    i_wake,
    input  sample_index_t                           i_wake_sample,
    input  window_id_t                              i_window_id,
    input  record_t                                 i_record,
    input  sample_index_t                           i_length,
    input  logic          [        PITCH_WIDTH-1:0] i_pitch,
    input  logic                                    i_dead       [CHANNELS_PER_SLICE],
    // Delays to the read scheduler
    output logic                                    o_dly_valid,
    input  logic                                    i_dly_stop,
    output tag_t                                    o_dly_tag,
    output logic          [CHANNEL_INDEX_WIDTH-1:0] o_dly_channel,
    output delay_int_t                              o_dly_int    [         NUM_LINES],
    output phase_t                                  o_dly_phase  [         NUM_LINES],
    output weight_t                                 o_dly_weight
);

  localparam int QUEUE_DEPTH = 3 * CHANNELS_PER_SLICE;
  localparam int QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam int MAGNITUDE_WIDTH = POSITION_WIDTH - 1;
  localparam int ELEMENT_WIDTH = 7;
  localparam int APERTURE_WIDTH = FNUMBER_WIDTH + MAGNITUDE_WIDTH;
  localparam int FNUMBER_HALF = FNUMBER_WIDTH / 2;
  localparam int DECISION_WIDTH = 40;
  localparam int DIFFERENCE_WIDTH = 37;
  localparam int PRODUCT_WIDTH = MAGNITUDE_WIDTH + SINE_WIDTH;
  localparam int DEPTH_SHIFT = 19;
  localparam int ENGINE_ROOT_WIDTH = 24;
  localparam int FINE_SHIFT = 3;

  typedef logic [CHANNEL_INDEX_WIDTH-1:0] channel_index_t;
  typedef logic [MAGNITUDE_WIDTH-1:0] magnitude_t;
  typedef logic signed [DIFFERENCE_WIDTH-1:0] difference_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic [QUEUE_COUNT_WIDTH-1:0] queue_count_t;

  // Element index 2g - N + 1 of every channel, split into magnitude and sign
  function automatic logic [ELEMENT_WIDTH-1:0] element_magnitude(int channel);
    int element;
    element = 2 * (CHANNELS_PER_SLICE * SLICE_INDEX + channel) - NUM_CHANNELS + 1;
    return ELEMENT_WIDTH'((element < 0) ? -element : element);
  endfunction

  function automatic logic element_negative(int channel);
    return 2 * (CHANNELS_PER_SLICE * SLICE_INDEX + channel) < NUM_CHANNELS - 1;
  endfunction

  // ==========================================================================
  // Window setup
  // ==========================================================================

  // The compute clock starts with the wake pulse, so the window is taken
  // there. The record, length and bank hold from the deadline on.
  window_id_t                         window_id_r;
  logic                               running_r;
  logic                               setup_busy_r;
  channel_index_t                     setup_channel_r;
  sine_t                              sine_r;
  logic           [FNUMBER_WIDTH-1:0] fnumber_r;
  logic           [  SHAPE_WIDTH-1:0] shape_r;
  sample_index_t                      first_sample_r;
  sample_index_t                      last_sample_r;
  logic           [  PITCH_WIDTH-1:0] pitch_r;
  logic                               dead_r          [CHANNELS_PER_SLICE];
  logic                               setup_last;

  assign setup_last = setup_channel_r == channel_index_t'(CHANNELS_PER_SLICE - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_busy_r    <= 1'b0;
      setup_channel_r <= '0;
    end else begin
      if (i_wake) begin
        setup_busy_r    <= 1'b1;
        setup_channel_r <= '0;
      end else if (setup_busy_r) begin
        setup_busy_r    <= !setup_last;
        setup_channel_r <= setup_channel_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wake) begin
      window_id_r    <= i_window_id;
      first_sample_r <= i_wake_sample;
      last_sample_r  <= i_length - 1'b1;
      sine_r         <= i_record.sine_tx;
      fnumber_r      <= i_record.fnumber;
      shape_r        <= i_record.shape;
      pitch_r        <= i_pitch;
      dead_r         <= i_dead;
    end
  end

  // ==========================================================================
  // Per-channel setup
  // ==========================================================================

  // |X|, F |X| and dY(w) = 2^19 (2 w + 1) - X sine, one channel per cycle.
  // The sine product is split in two byte products and F |X| in two nibble
  // products to keep each multiply short.
  logic                               element_valid_r;
  channel_index_t                     element_channel_r;
  logic                               element_negative_r;
  magnitude_t                         element_position_r;
  logic           [ELEMENT_WIDTH-1:0] element_scale;
  logic                               element_sign;

  always_comb begin
    element_scale = '0;
    element_sign  = 1'b0;
    for (int channel = 0; channel < CHANNELS_PER_SLICE; channel++) begin
      if (setup_channel_r == channel_index_t'(channel)) begin
        element_scale = element_magnitude(channel);
        element_sign  = element_negative(channel);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      element_valid_r <= 1'b0;
    end else begin
      element_valid_r <= setup_busy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup_busy_r) begin
      element_channel_r  <= setup_channel_r;
      element_negative_r <= element_sign;
      element_position_r <= magnitude_t'(element_scale * pitch_r);
    end
  end

  logic                                product_valid_r;
  channel_index_t                      product_channel_r;
  logic                                product_negative_r;
  logic           [APERTURE_WIDTH-1:0] product_aperture_high_r;
  logic           [APERTURE_WIDTH-1:0] product_aperture_low_r;
  logic signed    [ PRODUCT_WIDTH-1:0] product_high_r;
  logic           [ PRODUCT_WIDTH-1:0] product_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_valid_r <= 1'b0;
    end else begin
      product_valid_r <= element_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (element_valid_r) begin
      product_channel_r <= element_channel_r;
      product_negative_r <= element_negative_r;
      product_aperture_high_r <= APERTURE_WIDTH'(fnumber_r[FNUMBER_WIDTH-1:FNUMBER_HALF] *
                                                 element_position_r);
      product_aperture_low_r <= APERTURE_WIDTH'(fnumber_r[FNUMBER_HALF-1:0] * element_position_r);
      product_high_r <= product_t'($signed({1'b0, element_position_r}) * $signed(sine_r[15:8]));
      product_low_r <= PRODUCT_WIDTH'(element_position_r * sine_r[7:0]);
    end
  end

  logic                                sum_valid_r;
  channel_index_t                      sum_channel_r;
  logic                                sum_negative_r;
  logic           [APERTURE_WIDTH-1:0] sum_aperture_r;
  difference_t                         sum_product_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= product_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (product_valid_r) begin
      sum_channel_r <= product_channel_r;
      sum_negative_r <= product_negative_r;
      sum_aperture_r <= (product_aperture_high_r << FNUMBER_HALF) + product_aperture_low_r;
      sum_product_r <= (difference_t'(product_high_r) <<< 8) + difference_t'($signed(
          {1'b0, product_low_r}
      ));
    end
  end

  difference_t depth_difference;
  difference_t init_difference;

  assign depth_difference = difference_t'({first_sample_r, 1'b1}) <<< DEPTH_SHIFT;
  assign init_difference = sum_negative_r ? depth_difference + sum_product_r
                                          : depth_difference - sum_product_r;

  // ==========================================================================
  // Start at the wake sample
  // ==========================================================================

  // The slice's square-root engine returns the transmit root of every
  // channel at the wake sample, from which q(w) and E(w) follow.
  logic                                   root_valid;
  channel_index_t                         root_channel;
  logic           [ENGINE_ROOT_WIDTH-1:0] root;
  logic           [  ENGINE_ROOT_WIDTH:0] root_remainder;
  logic           [       FINE_SHIFT-1:0] root_fine;
  logic                                   depth_valid;
  channel_index_t                         depth_channel;
  logic           [       ROOT_WIDTH-1:0] depth_root;
  logic signed    [   DECISION_WIDTH-1:0] depth_residue;
  channel_index_t                         start_channel_r;
  logic                                   start_ready_r;
  logic                                   start;

  gmb_depth_start #(
      .ENGINE_ROOT_WIDTH(ENGINE_ROOT_WIDTH),
      .RESIDUE_WIDTH    (DECISION_WIDTH)
  ) u_depth_start (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (root_valid),
      .i_channel  (root_channel),
      .i_root     (root),
      .i_remainder(root_remainder),
      .i_fine     (root_fine),
      .o_valid    (depth_valid),
      .o_channel  (depth_channel),
      .o_root     (depth_root),
      .o_residue  (depth_residue)
  );

  // The roots arrive in channel order. The recursion runs from the first
  // tick after the last one, whose state is written in the next cycle and
  // first read at the following tick.
  assign start = i_tick && start_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_wake) begin
      start_channel_r <= '0;
      start_ready_r   <= 1'b0;
    end else begin
      if (depth_valid) begin
        start_channel_r <= start_channel_r + 1'b1;
      end

      if (start) begin
        start_ready_r <= 1'b0;
      end else if (depth_valid && start_channel_r == channel_index_t'(CHANNELS_PER_SLICE - 1)) begin
        start_ready_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Sample pacing
  // ==========================================================================

  // A sample enters in slots 0 to 7 of a period, channel c in slot c, only
  // when the queue has room for all eight results of it.
  logic          advance_r;
  sample_index_t sample_r;
  queue_count_t  reserved_r;
  logic          go;
  logic          enter;
  logic          enter_last;
  logic          pop;

  assign go = i_tick && running_r && reserved_r <= queue_count_t'(QUEUE_DEPTH - CHANNELS_PER_SLICE);
  assign enter = go || advance_r;
  assign enter_last = advance_r && i_slot == SLOT_WIDTH'(CHANNELS_PER_SLICE - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r  <= 1'b0;
      advance_r  <= 1'b0;
      reserved_r <= '0;
    end else begin
      if (i_wake) begin
        running_r <= 1'b0;
      end else if (start) begin
        running_r <= 1'b1;
      end else if (go && sample_r == last_sample_r) begin
        running_r <= 1'b0;
      end

      if (i_wake) begin
        advance_r <= 1'b0;
      end else if (go) begin
        advance_r <= 1'b1;
      end else if (enter_last) begin
        advance_r <= 1'b0;
      end

      if (go || pop) begin
        reserved_r <= reserved_r + (go ? queue_count_t'(CHANNELS_PER_SLICE) : '0) - queue_count_t'(pop);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      sample_r <= first_sample_r;
    end else if (enter_last) begin
      sample_r <= sample_r + 1'b1;
    end
  end

  // ==========================================================================
  // Recursion and weights
  // ==========================================================================

  // The entry is registered so that the state multiplexers start from flops
  // rather than from the slot counter of the ingress front.
  logic           entry_r;
  channel_index_t entry_channel_r;
  sample_index_t  entry_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= 1'b0;
    end else begin
      entry_r <= enter;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enter) begin
      entry_channel_r <= channel_index_t'(i_slot);
      entry_sample_r  <= sample_r;
    end
  end

  logic    delay_valid;
  delay_t  delay;
  logic    weight_valid;
  weight_t weight;

  gmb_tx_recursion #(
      .DIFFERENCE_WIDTH(DIFFERENCE_WIDTH)
  ) u_recursion (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_valid     (sum_valid_r),
      .i_init_channel   (sum_channel_r),
      .i_init_difference(init_difference),
      .i_start_valid    (depth_valid),
      .i_start_channel  (depth_channel),
      .i_start_root     (depth_root),
      .i_start_residue  (depth_residue),
      .i_enter          (entry_r),
      .i_channel        (entry_channel_r),
      .i_sample         (entry_sample_r),
      .o_valid          (delay_valid),
      .o_delay          (delay)
  );

  gmb_aperture_weight #(
      .APERTURE_WIDTH(APERTURE_WIDTH)
  ) u_weight (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_valid   (sum_valid_r),
      .i_init_channel (sum_channel_r),
      .i_init_aperture(sum_aperture_r),
      .i_init_live    (!dead_r[sum_channel_r]),
      .i_shape        (shape_r),
      .i_enter        (entry_r),
      .i_channel      (entry_channel_r),
      .i_sample       (entry_sample_r),
      .o_valid        (weight_valid),
      .o_weight       (weight)
  );

  // ==========================================================================
  // Output queue
  // ==========================================================================

  logic         queue_full;
  logic         queue_empty;
  queue_count_t queue_count;
  delay_t       queue_delay;
  weight_t      queue_weight;

  gmb_sync_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(DELAY_WIDTH + WEIGHT_WIDTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (delay_valid),
      .i_wdata({delay, weight}),
      .i_pop  (pop),
      .o_rdata({queue_delay, queue_weight}),
      .o_full (queue_full),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  // ==========================================================================
  // Line offsets
  // ==========================================================================

  logic                             offset_valid;
  logic                             offset_stop;
  tag_t                             offset_tag;
  channel_index_t                   offset_channel;
  logic signed    [DELAY_WIDTH-1:0] offset_delta   [NUM_LINES];

  // The generator holds four lines, so the offset generator is built for
  // four lines and takes every window as a four-line window
  gmb_offset_gen #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SLICE_INDEX (SLICE_INDEX)
  ) u_offset_gen (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tick           (i_tick),
      .i_slot           (i_slot),
      .i_period         (i_period),
      .i_wake           (i_wake),
      .i_wake_sample    (i_wake_sample),
      .i_window_id      (i_window_id),
      .i_record         (i_record),
      .i_line_mode      (LINE_MODE_WIDTH'(LINE_MODE_4)),
      .i_diverging      (1'b0),
      .i_source_x       ('0),
      .i_source_z       ('0),
      .i_line_sine      ('{default: '0}),
      .i_group_clk      ('0),
      .i_length         (i_length),
      .i_pitch          (i_pitch),
      .o_start_valid    (root_valid),
      .o_start_channel  (root_channel),
      .o_start_root     (root),
      .o_start_remainder(root_remainder),
      .o_start_fine     (root_fine),
      .o_off_valid      (offset_valid),
      .i_off_stop       (offset_stop),
      .o_off_tag        (offset_tag),
      .o_off_channel    (offset_channel),
      .o_off_delta      (offset_delta)
  );

  // ==========================================================================
  // Join and line delays
  // ==========================================================================

  // Both streams run sample by sample, channels 0 to 7, so the heads always
  // belong to the same channel sample and are taken together. The line add
  // sits behind the queue's read multiplexer, so its result is registered.
  // A register slice behind the join lets it decide from registers alone,
  // because the stop input would otherwise run through the join into every
  // stage of the offset generator.
  typedef struct packed {
    tag_t                   tag;
    channel_index_t         channel;
    weight_t                weight;
    delay_t [NUM_LINES-1:0] delay;
  } out_word_t;

  logic           out_valid;
  out_word_t      out_word;
  out_word_t      merge_word;
  sample_index_t  merge_sample_r;
  channel_index_t merge_channel_r;
  logic           merge_ready;
  logic           merge;

  assign merge       = merge_ready && !queue_empty && offset_valid;
  assign pop         = merge;
  assign offset_stop = !merge;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_sample_r  <= '0;
      merge_channel_r <= '0;
    end else if (i_wake) begin
      merge_sample_r  <= i_wake_sample;
      merge_channel_r <= '0;
    end else if (merge) begin
      merge_channel_r <= merge_channel_r + 1'b1;
      if (merge_channel_r == channel_index_t'(CHANNELS_PER_SLICE - 1)) begin
        merge_sample_r <= merge_sample_r + 1'b1;
      end
    end
  end

  always_comb begin
    merge_word.tag.window = window_id_r;
    merge_word.tag.sample = merge_sample_r;
    merge_word.tag.last   = merge_sample_r == last_sample_r;
    merge_word.channel    = merge_channel_r;
    merge_word.weight     = queue_weight;
    for (int line = 0; line < NUM_LINES; line++) begin
      merge_word.delay[line] = queue_delay + delay_t'(offset_delta[line]);
    end
  end

  gmb_skid_slice #(
      .WIDTH($bits(out_word_t))
  ) u_out_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(!queue_empty && offset_valid),
      .o_ready(merge_ready),
      .i_data (merge_word),
      .o_valid(out_valid),
      .i_ready(!i_dly_stop),
      .o_data (out_word)
  );

  assign o_dly_valid   = out_valid;
  assign o_dly_tag     = out_word.tag;
  assign o_dly_channel = out_word.channel;
  assign o_dly_weight  = out_word.weight;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    assign o_dly_int[line]   = out_word.delay[line][DELAY_WIDTH-1:PHASE_WIDTH];
    assign o_dly_phase[line] = out_word.delay[line][PHASE_WIDTH-1:0];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_results_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delay_valid == weight_valid);

  a_queue_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reserved_r <= queue_count_t'(QUEUE_DEPTH));

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delay_valid |-> !queue_full);

  a_queue_within_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count <= reserved_r);

  a_entry_in_channel_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enter |-> i_slot < SLOT_WIDTH'(CHANNELS_PER_SLICE));

  a_setup_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !setup_busy_r);

  a_drained_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> queue_empty && !out_valid);

  a_drained_at_wake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wake |-> queue_empty && !out_valid && merge_ready && !running_r && !advance_r);

  a_start_roots_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    depth_valid |-> depth_channel == start_channel_r && !setup_busy_r && !sum_valid_r);

  a_join_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    merge |-> offset_tag.window == window_id_r && offset_tag.sample == merge_sample_r
          && offset_tag.last == (merge_sample_r == last_sample_r)
          && offset_channel == merge_channel_r);

  // The edge that ends a one-cycle reset empties the queue while i_rst_n is
  // already high, so the antecedent takes the sampled reset.
  a_stable_while_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_dly_valid && i_dly_stop |=> o_dly_valid && $stable(
      o_dly_tag
  ) && $stable(
      o_dly_channel
  ) && $stable(
      out_word
  ) && $stable(
      o_dly_weight
  ));

  // Sample n of channel c is offered by slot c of period n + 270
  logic                              due_active_r;
  sample_index_t                     due_sample_r;
  channel_index_t                    due_channel_r;
  logic                              taken;
  logic                              past_due;
  logic           [PERIOD_WIDTH-1:0] due_period;

  assign taken = o_dly_valid && !i_dly_stop;
  assign due_period = PERIOD_WIDTH'(due_sample_r) + PERIOD_WIDTH'(DELAY_LAG);
  assign past_due = i_period > due_period || (i_period == due_period && i_slot >= SLOT_WIDTH'(due_channel_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_active_r <= 1'b0;
    end else if (i_wake) begin
      due_active_r <= 1'b1;
    end else if (taken && o_dly_tag.last && o_dly_channel == channel_index_t'(CHANNELS_PER_SLICE - 1)) begin
      due_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wake) begin
      due_sample_r  <= i_wake_sample;
      due_channel_r <= '0;
    end else if (taken) begin
      due_channel_r <= due_channel_r + 1'b1;
      if (due_channel_r == channel_index_t'(CHANNELS_PER_SLICE - 1)) begin
        due_sample_r <= due_sample_r + 1'b1;
      end
    end
  end

  a_delay_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due_active_r && past_due |-> o_dly_valid);
`endif

endmodule
