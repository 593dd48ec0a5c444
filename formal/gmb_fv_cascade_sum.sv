// ============================================================================
// gmb_fv_cascade_sum.sv  Proof harness, one contribution per channel-line
// ============================================================================

module gmb_fv_cascade_sum
  import gmb_pkg::*;
#(
    parameter int MAX_LENGTH = 4
) (
    input logic i_clk,

    // Free choices of the solver
    input logic                              i_tick,
    input logic                              i_record,
    input logic                              i_skip,
    input sample_index_t                     i_length,
    input sample_index_t                     i_wake         [2],
    input logic                              i_engine_go    [2],
    input logic                              i_issued       [2][NUM_LINES],
    input logic signed   [CONTRIB_WIDTH-1:0] i_z            [2][NUM_LINES],
    input logic                              i_tail_stop,
    input logic                              i_watch_pick,
    input sample_index_t                     i_watch_sample,
    input logic                              i_watch_slice,
    input logic          [              2:0] i_watch_channel
);

  localparam int NUM_NODES = 2;
  localparam int CHANNEL_INDEX_WIDTH = $clog2(CHANNELS_PER_SLICE);
  localparam logic [CHANNEL_INDEX_WIDTH-1:0] LAST_CHANNEL = CHANNEL_INDEX_WIDTH'(CHANNELS_PER_SLICE - 1);

  // Slice and chain signals
  logic                                    acc_stop        [NUM_NODES];
  logic                                    acc_valid       [NUM_NODES];
  logic                                    acc_out_stop    [NUM_NODES];
  tag_t                                    acc_tag         [NUM_NODES];
  logic          [   LINE_GROUP_WIDTH-1:0] acc_group       [NUM_NODES];
  partial_t      [          NUM_LINES-1:0] acc_partial     [NUM_NODES];
  logic                                    engine_valid_r  [NUM_NODES];
  logic                                    engine_armed_r  [NUM_NODES];
  sample_index_t                           engine_sample_r [NUM_NODES];
  logic          [CHANNEL_INDEX_WIDTH-1:0] engine_channel_r[NUM_NODES];
  tag_t                                    engine_tag      [NUM_NODES];
  logic                                    engine_issued_r [NUM_NODES] [NUM_LINES];
  logic signed   [      CONTRIB_WIDTH-1:0] engine_z_r      [NUM_NODES] [NUM_LINES];
  logic signed   [      CONTRIB_WIDTH-1:0] engine_z        [NUM_NODES] [NUM_LINES];
  logic                                    engine_watched  [NUM_NODES];
  logic                                    engine_fire     [NUM_NODES];
  logic                                    engine_load     [NUM_NODES];
  logic                                    engine_last     [NUM_NODES];
  window_id_t                              engine_window_r [NUM_NODES];
  sample_index_t                           engine_end_r    [NUM_NODES];

  logic                                    chain_valid     [NUM_NODES];
  logic                                    chain_stop      [NUM_NODES];
  tag_t                                    chain_tag       [NUM_NODES];
  logic          [   LINE_GROUP_WIDTH-1:0] chain_group     [NUM_NODES];
  sum_t          [          NUM_LINES-1:0] chain_value     [NUM_NODES];
  logic                                    tag_error_event [NUM_NODES];
  window_id_t                              tag_error_window[NUM_NODES];

  // ==========================================================================
  // Reset
  // ==========================================================================

  // The watched sample, slice and channel are taken in reset and held,
  // which makes them free constants of the run.
  logic                                    rst_n = 1'b0;
  sample_index_t                           watch_sample;
  logic                                    watch_slice;
  logic          [CHANNEL_INDEX_WIDTH-1:0] watch_channel;

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
    if (!rst_n) begin
      watch_sample  <= i_watch_sample;
      watch_slice   <= i_watch_slice;
      watch_channel <= i_watch_channel;
    end
  end

  // ==========================================================================
  // Window control
  // ==========================================================================

  // A new record comes only when both slices have delivered the last window,
  // at most one window still has tokens in the chain (the most that the head
  // holds pending) and its identifier is not in flight.
  localparam int NUM_WINDOWS = 2 ** WINDOW_ID_WIDTH;

  logic       [NUM_WINDOWS-1:0] in_chain_r;
  logic       [            1:0] outstanding;
  logic                         engine_busy     [NUM_NODES];
  logic                         record_valid;
  window_id_t                   window_id_r;
  logic                         tail_fire;
  logic                         tail_window_end;

  always_comb begin
    outstanding = '0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      outstanding = outstanding + 2'(in_chain_r[w]);
    end
  end

  assign record_valid = rst_n && i_record && !engine_busy[0] && !engine_busy[1] &&
      !engine_armed_r[0] && !engine_armed_r[1] && outstanding <= 2'd1 &&
      !in_chain_r[window_id_r] && (i_skip || i_length != '0);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      window_id_r <= '0;
      in_chain_r  <= '0;
    end else begin
      if (record_valid) begin
        window_id_r <= window_id_r + 1'b1;
      end
      if (tail_window_end) begin
        in_chain_r[chain_tag[1].window] <= 1'b0;
      end
      if (record_valid && !i_skip) begin
        in_chain_r[window_id_r] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Slice accumulators, fed as the line engines would
  // ==========================================================================

  for (genvar s = 0; s < NUM_NODES; s++) begin : g_slice

    // A window's partials start only after the previous window has left the
    // chain, because in the real timeline 272 periods separate them.
    logic start;

    assign start = engine_armed_r[s] && outstanding == 2'd1 && !engine_busy[s];
    assign engine_fire[s] = engine_valid_r[s] && !acc_stop[s];
    assign engine_load[s] = !engine_valid_r[s] || engine_fire[s];
    assign engine_last[s] = engine_sample_r[s] == engine_end_r[s] && engine_channel_r[s] == LAST_CHANNEL;

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        engine_busy[s]      <= 1'b0;
        engine_armed_r[s]   <= 1'b0;
        engine_valid_r[s]   <= 1'b0;
        engine_sample_r[s]  <= '0;
        engine_channel_r[s] <= '0;
        engine_window_r[s]  <= '0;
        engine_end_r[s]     <= '0;
      end else begin
        if (record_valid && !i_skip && i_wake[s] < i_length) begin
          engine_armed_r[s]  <= 1'b1;
          engine_window_r[s] <= window_id_r;
          engine_sample_r[s] <= i_wake[s];
          engine_end_r[s]    <= i_length - 1'b1;
        end

        if (start) begin
          engine_armed_r[s]   <= 1'b0;
          engine_busy[s]      <= 1'b1;
          engine_channel_r[s] <= '0;
        end

        if (engine_fire[s]) begin
          engine_channel_r[s] <= engine_channel_r[s] + 1'b1;
          if (engine_channel_r[s] == LAST_CHANNEL) begin
            engine_sample_r[s] <= engine_sample_r[s] + 1'b1;
          end
          if (engine_last[s]) begin
            engine_busy[s] <= 1'b0;
          end
        end

        if (engine_load[s]) begin
          engine_valid_r[s] <= engine_busy[s] && !(engine_fire[s] && engine_last[s]) && i_engine_go[s];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (engine_load[s]) begin
        engine_issued_r[s] <= i_issued[s];
        engine_z_r[s]      <= i_z[s];
      end
    end

    assign engine_tag[s] = '{
            window: engine_window_r[s],
            sample : engine_sample_r[s],
            last: engine_sample_r[s] == engine_end_r[s]
        };

    gmb_slice_acc u_acc (
        .i_clk        (i_clk),
        .i_group_clk  ('0),
        .i_rst_n      (rst_n),
        .i_wake       (1'b0),
        .i_line_mode  (LINE_MODE_WIDTH'(LINE_MODE_4)),
        .i_valid      (engine_valid_r[s]),
        .o_stop       (acc_stop[s]),
        .i_tag        (engine_tag[s]),
        .i_channel    (engine_channel_r[s]),
        .i_issued     (engine_issued_r[s]),
        .i_z          (engine_z[s]),
        .o_acc_valid  (acc_valid[s]),
        .i_acc_stop   (acc_out_stop[s]),
        .o_acc_tag    (acc_tag[s]),
        .o_acc_group  (acc_group[s]),
        .o_acc_partial(acc_partial[s]),
        .o_issue_count()
    );
  end

  // ==========================================================================
  // Cascade nodes
  // ==========================================================================

  gmb_cascade_node #(
      .SLICE_INDEX(0),
      .IS_HEAD    (1'b1)
  ) u_head (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_tick            (i_tick),
      .i_acc_valid       (acc_valid[0]),
      .o_acc_stop        (acc_out_stop[0]),
      .i_acc_tag         (acc_tag[0]),
      .i_acc_group       (acc_group[0]),
      .i_acc_partial     (acc_partial[0]),
      .i_chain_valid     (1'b0),
      .o_chain_stop      (),
      .i_chain_tag       ('0),
      .i_chain_group     ('0),
      .i_chain_value     ('0),
      .o_chain_valid     (chain_valid[0]),
      .i_chain_stop      (chain_stop[1]),
      .o_chain_tag       (chain_tag[0]),
      .o_chain_group     (chain_group[0]),
      .o_chain_value     (chain_value[0]),
      .i_window_id       (window_id_r),
      .i_record_valid    (record_valid),
      .i_line_mode       (LINE_MODE_WIDTH'(LINE_MODE_4)),
      .i_skip            (i_skip),
      .i_length          (i_length),
      .i_wake_valid      (record_valid),
      .i_wake_sample     (i_wake[0]),
      .i_abandon         (1'b0),
      .i_abandon_id      ('0),
      .o_tag_error_event (tag_error_event[0]),
      .o_tag_error_window(tag_error_window[0])
  );

  gmb_cascade_node #(
      .SLICE_INDEX(1),
      .IS_HEAD    (1'b0)
  ) u_tail (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_tick            (i_tick),
      .i_acc_valid       (acc_valid[1]),
      .o_acc_stop        (acc_out_stop[1]),
      .i_acc_tag         (acc_tag[1]),
      .i_acc_group       (acc_group[1]),
      .i_acc_partial     (acc_partial[1]),
      .i_chain_valid     (chain_valid[0]),
      .o_chain_stop      (chain_stop[1]),
      .i_chain_tag       (chain_tag[0]),
      .i_chain_group     (chain_group[0]),
      .i_chain_value     (chain_value[0]),
      .o_chain_valid     (chain_valid[1]),
      .i_chain_stop      (i_tail_stop),
      .o_chain_tag       (chain_tag[1]),
      .o_chain_group     (chain_group[1]),
      .o_chain_value     (chain_value[1]),
      .i_window_id       (window_id_r),
      .i_record_valid    (record_valid),
      .i_line_mode       (LINE_MODE_WIDTH'(LINE_MODE_4)),
      .i_skip            (i_skip),
      .i_length          (i_length),
      .i_wake_valid      (record_valid),
      .i_wake_sample     (i_wake[1]),
      .i_abandon         (1'b0),
      .i_abandon_id      ('0),
      .o_tag_error_event (tag_error_event[1]),
      .o_tag_error_window(tag_error_window[1])
  );

  assign chain_stop[0]   = 1'b0;
  assign tail_fire       = chain_valid[1] && !i_tail_stop;
  assign tail_window_end = tail_fire && chain_tag[1].last;

  // ==========================================================================
  // Watched contribution
  // ==========================================================================

  // Every issued contribution is zero except the one of the watched channel
  // of the watched slice and sample in a window picked by the solver, which
  // is one. Contributions that are not issued carry any value. Every output
  // of that window must then be one exactly where the watched contribution
  // was issued, and zero elsewhere, so a lost, repeated or misplaced
  // contribution shows.
  logic          watch_used_r;
  logic          watch_active_r;
  logic          watch_closed_r;
  window_id_t    watch_window_r;
  sample_index_t watch_length_r;
  sample_index_t watch_wake_r;
  logic          watch_fired_r;
  logic          watch_issued_r [NUM_LINES];
  logic          seen_r         [NUM_LINES];
  logic          watch_token;
  logic          window_token;
  logic          watch_owned;

  for (genvar s = 0; s < NUM_NODES; s++) begin : g_watch
    assign engine_watched[s] = watch_active_r && watch_slice == 1'(s) &&
        engine_window_r[s] == watch_window_r && engine_sample_r[s] == watch_sample &&
        engine_channel_r[s] == watch_channel;

    always_comb begin
      for (int l = 0; l < NUM_LINES; l++) begin
        engine_z[s][l] = engine_z_r[s][l];
        if (engine_issued_r[s][l]) begin
          engine_z[s][l] = engine_watched[s] ? CONTRIB_WIDTH'(1) : '0;
        end
      end
    end
  end

  assign window_token = tail_fire && watch_active_r && chain_tag[1].window == watch_window_r;
  assign watch_token  = window_token && chain_tag[1].sample == watch_sample;
  assign watch_owned  = watch_sample >= watch_wake_r && watch_sample < watch_length_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_used_r   <= 1'b0;
      watch_active_r <= 1'b0;
      watch_closed_r <= 1'b0;
      watch_window_r <= '0;
      watch_length_r <= '0;
      watch_wake_r   <= '0;
      watch_fired_r  <= 1'b0;
      for (int l = 0; l < NUM_LINES; l++) begin
        watch_issued_r[l] <= 1'b0;
        seen_r[l]         <= 1'b0;
      end
    end else begin
      watch_closed_r <= 1'b0;

      if (record_valid && !i_skip && !watch_used_r && i_watch_pick) begin
        watch_used_r   <= 1'b1;
        watch_active_r <= 1'b1;
        watch_window_r <= window_id_r;
        watch_length_r <= i_length;
        watch_wake_r   <= i_wake[watch_slice];
      end

      if (engine_fire[watch_slice] && engine_watched[watch_slice]) begin
        watch_fired_r <= 1'b1;
        for (int l = 0; l < NUM_LINES; l++) begin
          watch_issued_r[l] <= engine_issued_r[watch_slice][l];
        end
      end

      if (watch_token) begin
        for (int l = 0; l < NUM_LINES; l++) begin
          seen_r[l] <= 1'b1;
        end
      end

      if (tail_window_end && watch_active_r && chain_tag[1].window == watch_window_r) begin
        watch_active_r <= 1'b0;
        watch_closed_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Reduced sizes
  // ==========================================================================

  always_comb begin
    assume (i_length <= SAMPLE_INDEX_WIDTH'(MAX_LENGTH));
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  // Two windows of the longest length out of the chain, which sets the
  // depth of a bounded run
  sample_index_t       length_of_r[NUM_WINDOWS];
  logic          [1:0] full_out_r;

  always_ff @(posedge i_clk) begin
    if (record_valid) begin
      length_of_r[window_id_r] <= i_length;
    end
    if (!rst_n) begin
      full_out_r <= '0;
    end else if (tail_window_end && full_out_r != 2'd3 &&
                 length_of_r[chain_tag[1].window] == SAMPLE_INDEX_WIDTH'(MAX_LENGTH)) begin
      full_out_r <= full_out_r + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_two_full_windows : cover (full_out_r == 2'd2);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic watch_expected  [NUM_LINES];
  logic every_line_seen;

  always_comb begin
    every_line_seen = 1'b1;
    for (int l = 0; l < NUM_LINES; l++) begin
      every_line_seen = every_line_seen && seen_r[l];
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      watch_expected[l] = watch_token && watch_issued_r[l];
    end
  end

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_sum_line
    always_comb begin
      if (rst_n && window_token) begin
        a_sum_exact : assert (chain_value[1][l] == SUM_WIDTH'(watch_expected[l]));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (window_token) begin
        a_group_zero : assert (chain_group[1] == '0);
      end
      if (watch_token) begin
        a_token_once : assert (!seen_r[0]);
        a_contribution_first : assert (watch_fired_r || !watch_owned);
      end
      if (watch_closed_r && watch_sample < watch_length_r) begin
        a_every_line_out : assert (every_line_seen);
      end
      a_no_tag_error : assert (!tag_error_event[0] && !tag_error_event[1]);
      c_watched_head : cover (watch_expected[0] && !watch_slice);
      c_watched_body : cover (watch_expected[0] && watch_slice);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // Every partial and token in flight holds the value that the watched
  // contribution gives its tag, and partials and tokens meet in order.
  localparam int ACC_QUEUE_WIDTH = $bits(tag_t) + NUM_LINES * PARTIAL_WIDTH;

  window_id_t newest;
  window_id_t older;
  window_id_t last_window_r;

  // Last window that entered the chain
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      last_window_r <= '0;
    end else if (record_valid && !i_skip) begin
      last_window_r <= window_id_r;
    end
  end
  logic watch_on;

  assign newest   = window_id_r - 1'b1;
  assign older    = window_id_r;
  assign watch_on = watch_active_r && watch_fired_r;

  function automatic logic watched_tag(input tag_t tag, input logic on, input window_id_t window,
                                       input sample_index_t sample);
    return on && tag.window == window && tag.sample == sample;
  endfunction

  // Token b directly follows token a in the chain order of sample, then
  // window. A four-line bank has one group token per sample.
  function automatic logic follows(input tag_t a, input tag_t b);
    if (!a.last) begin
      return b.window == a.window && b.sample == a.sample + 1'b1;
    end else begin
      return b.window != a.window && b.window == last_window_r && b.sample == '0;
    end
  endfunction

  // Accumulator queue entries
  tag_t     acc_entry_tag    [NUM_NODES][2];
  partial_t acc_entry_partial[NUM_NODES][2] [NUM_LINES];
  logic     acc_entry_valid  [NUM_NODES][2];

  for (genvar k = 0; k < NUM_NODES; k++) begin : g_acc_entry
    for (genvar e = 0; e < 2; e++) begin : g_entry
      logic [ACC_QUEUE_WIDTH-1:0] raw;

      assign raw = g_slice[k].u_acc.u_queue.mem_r[g_slice[k].u_acc.u_queue.read_ptr_r^1'(e)];
      assign acc_entry_tag[k][e] = raw[ACC_QUEUE_WIDTH-1-:$bits(tag_t)];
      assign acc_entry_valid[k][e] = g_slice[k].u_acc.u_queue.count_r > 2'(e);
      for (genvar l = 0; l < NUM_LINES; l++) begin : g_line
        assign acc_entry_partial[k][e][l] = raw[l*PARTIAL_WIDTH+:PARTIAL_WIDTH];
      end
    end
  end

  // Node queue entries
  tag_t                            node_entry_tag    [NUM_NODES][2];
  partial_t                        node_entry_partial[NUM_NODES][2] [NUM_LINES];
  logic                            node_entry_valid  [NUM_NODES][2];
  logic     [LINE_GROUP_WIDTH-1:0] node_entry_group  [NUM_NODES][2];

  for (genvar e = 0; e < 2; e++) begin : g_node_entry
    assign node_entry_group[0][e] = u_head.queue_r[e].group;
    assign node_entry_group[1][e] = u_tail.queue_r[e].group;
    assign node_entry_tag[0][e]   = u_head.queue_r[e].tag;
    assign node_entry_valid[0][e] = u_head.queue_valid_r[e];
    assign node_entry_tag[1][e]   = u_tail.queue_r[e].tag;
    assign node_entry_valid[1][e] = u_tail.queue_valid_r[e];
    for (genvar l = 0; l < NUM_LINES; l++) begin : g_line
      assign node_entry_partial[0][e][l] = u_head.queue_r[e].partial[l];
      assign node_entry_partial[1][e][l] = u_tail.queue_r[e].partial[l];
    end
  end

  for (genvar k = 0; k < NUM_NODES; k++) begin : g_slice_inv
    always_comb begin
      if (rst_n) begin
        inv_engine_valid : assert (!engine_valid_r[k] || engine_busy[k]);
        inv_engine_state : assert (!(engine_busy[k] && engine_armed_r[k]));
        inv_engine_channel : assert (engine_busy[k] || engine_channel_r[k] == '0);
        if (engine_busy[k] || engine_armed_r[k]) begin
          inv_engine_window :
          assert (engine_window_r[k] == newest && newest == last_window_r && in_chain_r[newest] &&
              engine_end_r[k] == length_of_r[newest] - 1'b1 &&
              engine_sample_r[k] <= engine_end_r[k]);
        end
        if (engine_busy[k]) begin
          inv_engine_alone : assert (!in_chain_r[older]);
        end
      end
    end

    for (genvar l = 0; l < NUM_LINES; l++) begin : g_line_inv
      always_comb begin
        if (rst_n && engine_channel_r[k] != '0) begin
          inv_running :
          assert (g_slice[k].u_acc.partial_r[l] == PARTIAL_WIDTH'(watch_slice == 1'(k) &&
              watched_tag(
              engine_tag[k], watch_on, watch_window_r, watch_sample
          ) && watch_issued_r[l]));
        end
      end
    end

    for (genvar e = 0; e < 2; e++) begin : g_entry_inv
      always_comb begin
        if (rst_n && acc_entry_valid[k][e]) begin
          inv_acc_window : assert (in_chain_r[acc_entry_tag[k][e].window]);
        end
        if (rst_n && node_entry_valid[k][e]) begin
          inv_node_window : assert (in_chain_r[node_entry_tag[k][e].window]);
          inv_node_group : assert (node_entry_group[k][e] == '0);
        end
      end

      for (genvar l = 0; l < NUM_LINES; l++) begin : g_line_inv
        always_comb begin
          if (rst_n && acc_entry_valid[k][e]) begin
            inv_acc_value :
            assert (acc_entry_partial[k][e][l] == PARTIAL_WIDTH'(watch_slice == 1'(k) &&
                watched_tag(
                acc_entry_tag[k][e], watch_on, watch_window_r, watch_sample
            ) && watch_issued_r[l]));
          end
          if (rst_n && node_entry_valid[k][e]) begin
            inv_node_value :
            assert (node_entry_partial[k][e][l] == PARTIAL_WIDTH'(watch_slice == 1'(k) &&
                watched_tag(
                node_entry_tag[k][e], watch_on, watch_window_r, watch_sample
            ) && watch_issued_r[l]));
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        inv_node_order : assert (!node_entry_valid[k][1] || node_entry_valid[k][0]);
        inv_acc_count :
        assert (g_slice[k].u_acc.u_queue.count_r <= 2'd2 &&
            g_slice[k].u_acc.u_queue.write_ptr_r ==
            (g_slice[k].u_acc.u_queue.read_ptr_r ^ g_slice[k].u_acc.u_queue.count_r[0]));
        if (chain_valid[k]) begin
          inv_token_window : assert (in_chain_r[chain_tag[k].window]);
          inv_token_group : assert (chain_group[k] == '0);
        end
      end
    end

    for (genvar l = 0; l < NUM_LINES; l++) begin : g_token_line_inv
      always_comb begin
        if (rst_n && chain_valid[k]) begin
          inv_token_value :
          assert (chain_value[k][l] == SUM_WIDTH'(watch_slice <= 1'(k) && watched_tag(
              chain_tag[k], watch_on, watch_window_r, watch_sample
          ) && watch_issued_r[l]));
        end
      end
    end
  end

  // Token source and the skid register of the body node
  always_comb begin
    if (rst_n) begin
      if (u_head.g_head.active_r) begin
        inv_head_window :
        assert (in_chain_r[u_head.g_head.window_r] &&
            u_head.g_head.last_sample_r == length_of_r[u_head.g_head.window_r] - 1'b1 &&
            u_head.g_head.sample_r <= u_head.g_head.last_sample_r);
      end
      if (u_head.g_head.active_r && u_head.g_head.window_r != last_window_r) begin
        inv_head_older : assert (u_head.g_head.pending_r);
      end
      if (u_head.g_head.pending_r) begin
        inv_head_pending_last : assert (u_head.g_head.pending_window_r == last_window_r);
        inv_head_pending :
        assert (u_head.g_head.active_r && in_chain_r[u_head.g_head.pending_window_r] &&
            u_head.g_head.pending_window_r != u_head.g_head.window_r &&
            u_head.g_head.pending_last_r == length_of_r[u_head.g_head.pending_window_r] - 1'b1);
      end
      inv_head_group :
      assert (u_head.g_head.group_r == '0 && u_head.g_head.last_group_r == '0 &&
          u_head.g_head.pending_last_group_r == '0);
      if (u_tail.g_body.skid_valid_r) begin
        inv_skid_window : assert (in_chain_r[u_tail.g_body.skid_tag_r.window]);
        inv_skid_group : assert (u_tail.g_body.skid_group_r == '0);
      end
      if (watch_active_r) begin
        inv_watch_window :
        assert (in_chain_r[watch_window_r] && length_of_r[watch_window_r] == watch_length_r);
      end
    end
  end

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_skid_line_inv
    always_comb begin
      if (rst_n && u_tail.g_body.skid_valid_r) begin
        inv_skid_value :
        assert (u_tail.g_body.skid_value_r[l] == SUM_WIDTH'(watch_slice == 1'b0 && watched_tag(
            u_tail.g_body.skid_tag_r, watch_on, watch_window_r, watch_sample
        ) && watch_issued_r[l]));
      end
    end
  end

  // Tokens in the chain registers, from the tail output up to the source
  tag_t source_tag;
  tag_t skid_tag;
  logic skid_valid;
  logic source_valid;

  assign source_valid = u_head.g_head.active_r;
  assign source_tag = '{
          window: u_head.g_head.window_r,
          sample : u_head.g_head.sample_r,
          last: u_head.g_head.sample_r == u_head.g_head.last_sample_r
      };
  assign skid_valid = u_tail.g_body.skid_valid_r;
  assign skid_tag = u_tail.g_body.skid_tag_r;

  always_comb begin
    if (rst_n) begin
      if (skid_valid && chain_valid[0]) begin
        inv_follow_skid_head : assert (follows(skid_tag, chain_tag[0]));
      end
      if (chain_valid[0] && source_valid) begin
        inv_follow_head_source : assert (follows(chain_tag[0], source_tag));
      end
      if (skid_valid && !chain_valid[0] && source_valid) begin
        inv_follow_skid_source : assert (follows(skid_tag, source_tag));
      end
      if (chain_valid[1] && skid_valid) begin
        inv_follow_tail_skid : assert (follows(chain_tag[1], skid_tag));
      end
      if (chain_valid[1] && !skid_valid && chain_valid[0]) begin
        inv_follow_tail_head : assert (follows(chain_tag[1], chain_tag[0]));
      end
      if (chain_valid[1] && !skid_valid && !chain_valid[0] && source_valid) begin
        inv_follow_tail_source : assert (follows(chain_tag[1], source_tag));
      end
      if (!source_valid) begin
        inv_source_idle : assert (!u_head.g_head.pending_r);
        if (chain_valid[0]) begin
          inv_source_idle_head : assert (chain_tag[0].last);
        end
        if (skid_valid && !chain_valid[0]) begin
          inv_source_idle_skid : assert (skid_tag.last);
        end
        if (chain_valid[1] && !skid_valid && !chain_valid[0]) begin
          inv_source_idle_tail : assert (chain_tag[1].last);
        end
      end
      if (skid_valid) begin
        inv_skid_last :
        assert (skid_tag.last == (skid_tag.sample == length_of_r[skid_tag.window] - 1'b1) &&
            skid_tag.sample < length_of_r[skid_tag.window]);
      end
    end
  end

  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_window_inv
    always_comb begin
      if (rst_n && in_chain_r[w]) begin
        inv_length :
        assert (length_of_r[w] != '0 && length_of_r[w] <= SAMPLE_INDEX_WIDTH'(MAX_LENGTH));
      end
      if (rst_n && in_chain_r[w]) begin
        inv_in_chain :
        assert ((source_valid && u_head.g_head.window_r == window_id_t'(w)) ||
            (u_head.g_head.pending_r && u_head.g_head.pending_window_r == window_id_t'(w)) ||
            (chain_valid[0] && chain_tag[0].window == window_id_t'(w)) ||
            (skid_valid && skid_tag.window == window_id_t'(w)) ||
            (chain_valid[1] && chain_tag[1].window == window_id_t'(w)));
      end
    end
  end

  for (genvar k = 0; k < NUM_NODES; k++) begin : g_token_inv
    always_comb begin
      if (rst_n && chain_valid[k]) begin
        inv_token_last :
        assert (chain_tag[k].last ==
            (chain_tag[k].sample == length_of_r[chain_tag[k].window] - 1'b1) &&
            chain_tag[k].sample < length_of_r[chain_tag[k].window]);
      end
    end
  end

  // Oldest token still in the chain or still to be created
  tag_t oldest_tag;
  logic oldest_valid;

  always_comb begin
    oldest_valid = 1'b1;
    if (chain_valid[1]) begin
      oldest_tag = chain_tag[1];
    end else if (skid_valid) begin
      oldest_tag = skid_tag;
    end else if (chain_valid[0]) begin
      oldest_tag = chain_tag[0];
    end else begin
      oldest_tag   = source_tag;
      oldest_valid = source_valid;
    end
  end

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_seen_inv
    always_comb begin
      if (rst_n && !watch_used_r) begin
        inv_watch_unused : assert (!watch_active_r && !watch_fired_r && !seen_r[l]);
      end
      if (rst_n && !watch_fired_r) begin
        inv_watch_issued : assert (!watch_issued_r[l]);
      end
      if (rst_n && watch_active_r) begin
        inv_seen :
        assert (seen_r[l] == (oldest_valid && oldest_tag.window == watch_window_r &&
            oldest_tag.sample > watch_sample));
      end
    end
  end

  // Partials of each slice run from the first owned sample that has not
  // yet passed its node, in order, up to the sample being accumulated
  localparam int COUNT_WIDTH = SAMPLE_INDEX_WIDTH + 2;

  for (genvar k = 0; k < NUM_NODES; k++) begin : g_order_inv
    tag_t                            next_tag;
    logic                            next_valid;
    sample_index_t                   wake;
    logic          [COUNT_WIDTH-1:0] base;
    logic          [COUNT_WIDTH-1:0] queued;
    logic          [COUNT_WIDTH-1:0] length;
    logic          [COUNT_WIDTH-1:0] node_count;
    logic                            engine_current;

    sample_index_t                   engine_wake;
    sample_index_t                   last_wake;

    if (k == 0) begin : g_head
      assign next_tag    = source_tag;
      assign next_valid  = source_valid;
      assign wake        = u_head.wake_r[next_tag.window];
      assign engine_wake = u_head.wake_r[engine_window_r[k]];
      assign last_wake   = u_head.wake_r[last_window_r];
    end else begin : g_body
      assign next_tag    = skid_valid ? skid_tag : (chain_valid[0] ? chain_tag[0] : source_tag);
      assign next_valid  = skid_valid || chain_valid[0] || source_valid;
      assign wake        = u_tail.wake_r[next_tag.window];
      assign engine_wake = u_tail.wake_r[engine_window_r[k]];
      assign last_wake   = u_tail.wake_r[last_window_r];
    end

    assign node_count = COUNT_WIDTH'(node_entry_valid[k][0]) + COUNT_WIDTH'(node_entry_valid[k][1]);
    assign queued = node_count + COUNT_WIDTH'(g_slice[k].u_acc.u_queue.count_r);
    assign base = (next_tag.sample > wake) ? COUNT_WIDTH'(next_tag.sample) : COUNT_WIDTH'(wake);
    assign length = COUNT_WIDTH'(length_of_r[next_tag.window]);
    assign engine_current = next_tag.window == engine_window_r[k] &&
        (engine_busy[k] || engine_armed_r[k]);

    always_comb begin
      if (rst_n) begin
        if (queued != '0 || engine_busy[k] || engine_armed_r[k]) begin
          inv_next_valid : assert (next_valid);
        end
        if (next_valid && engine_current && engine_busy[k]) begin
          inv_count_busy : assert (base + queued == COUNT_WIDTH'(engine_sample_r[k]));
        end
        if (next_valid && engine_current && engine_armed_r[k]) begin
          inv_count_armed :
          assert (queued == '0 && COUNT_WIDTH'(next_tag.sample) <= COUNT_WIDTH'(wake));
        end
        if (engine_armed_r[k]) begin
          inv_armed_wake :
          assert (engine_sample_r[k] == engine_wake && engine_wake < length_of_r[engine_window_r[k]]);
        end
        if (engine_busy[k]) begin
          inv_busy_wake : assert (engine_sample_r[k] >= engine_wake);
        end
        if (in_chain_r[last_window_r] && last_wake < length_of_r[last_window_r]) begin
          inv_last_engine :
          assert (engine_window_r[k] == last_window_r && (engine_armed_r[k] || engine_busy[k] ||
              engine_sample_r[k] == length_of_r[last_window_r]));
          if (in_chain_r[~last_window_r]) begin
            inv_last_waits : assert (engine_armed_r[k]);
          end
        end
        if (next_valid && !engine_current) begin
          inv_count_done :
          assert (COUNT_WIDTH'(wake) >= length ? queued == '0 :
              (base >= length ? queued == '0 : base + queued == length));
        end
      end
    end

    for (genvar e = 0; e < 2; e++) begin : g_entry
      logic [COUNT_WIDTH-1:0] node_sample;
      logic [COUNT_WIDTH-1:0] acc_sample;

      assign node_sample = base + COUNT_WIDTH'(e);
      assign acc_sample  = base + node_count + COUNT_WIDTH'(e);

      always_comb begin
        if (rst_n && node_entry_valid[k][e]) begin
          inv_node_tag :
          assert (node_entry_tag[k][e].last == (COUNT_WIDTH'(node_entry_tag[k][e].sample) == length - 1'b1) &&
              node_entry_tag[k][e].window == next_tag.window &&
              COUNT_WIDTH'(node_entry_tag[k][e].sample) == node_sample);
        end
        if (rst_n && acc_entry_valid[k][e]) begin
          inv_acc_tag :
          assert (acc_entry_tag[k][e].last == (COUNT_WIDTH'(acc_entry_tag[k][e].sample) == length - 1'b1) &&
              acc_entry_tag[k][e].window == next_tag.window &&
              COUNT_WIDTH'(acc_entry_tag[k][e].sample) == acc_sample);
        end
      end
    end
  end

  // The watched contribution has been handed over exactly when its engine
  // has passed it
  logic          watch_passed;
  logic          watch_current;
  sample_index_t watch_node_wake;
  logic          watch_channel_valid;

  assign watch_channel_valid = watch_channel < 3'(CHANNELS_PER_SLICE);
  assign watch_node_wake = watch_slice ? u_tail.wake_r[watch_window_r] : u_head.wake_r[watch_window_r];
  assign watch_current = engine_window_r[watch_slice] == watch_window_r &&
      (engine_busy[watch_slice] || engine_armed_r[watch_slice]);

  always_comb begin
    if (watch_current) begin
      watch_passed = engine_busy[watch_slice] && watch_owned && watch_channel_valid &&
          (engine_sample_r[watch_slice] > watch_sample ||
           (engine_sample_r[watch_slice] == watch_sample &&
            3'(engine_channel_r[watch_slice]) > watch_channel));
    end else begin
      watch_passed = watch_owned && watch_channel_valid;
    end
  end

  always_comb begin
    if (rst_n && watch_active_r) begin
      inv_watch_wake : assert (watch_wake_r == watch_node_wake);
      inv_watch_fired : assert (watch_fired_r == watch_passed);
    end
  end

endmodule
