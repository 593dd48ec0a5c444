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
  localparam logic [LINE_WIDTH-1:0] LAST_LINE = LINE_WIDTH'(NUM_LINES - 1);

  // Slice and chain signals
  logic                                    acc_stop        [NUM_NODES];
  logic                                    acc_valid       [NUM_NODES];
  logic                                    acc_out_stop    [NUM_NODES];
  tag_t                                    acc_tag         [NUM_NODES];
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
  line_tag_t                               chain_tag       [NUM_NODES];
  sum_t                                    chain_value     [NUM_NODES];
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
        in_chain_r[chain_tag[1].tag.window] <= 1'b0;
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
        .i_rst_n      (rst_n),
        .i_valid      (engine_valid_r[s]),
        .o_stop       (acc_stop[s]),
        .i_tag        (engine_tag[s]),
        .i_channel    (engine_channel_r[s]),
        .i_issued     (engine_issued_r[s]),
        .i_z          (engine_z[s]),
        .o_acc_valid  (acc_valid[s]),
        .i_acc_stop   (acc_out_stop[s]),
        .o_acc_tag    (acc_tag[s]),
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
      .i_acc_partial     (acc_partial[0]),
      .i_chain_valid     (1'b0),
      .o_chain_stop      (),
      .i_chain_tag       ('0),
      .i_chain_value     ('0),
      .o_chain_valid     (chain_valid[0]),
      .i_chain_stop      (chain_stop[1]),
      .o_chain_tag       (chain_tag[0]),
      .o_chain_value     (chain_value[0]),
      .i_window_id       (window_id_r),
      .i_record_valid    (record_valid),
      .i_skip            (i_skip),
      .i_length          (i_length),
      .i_wake_valid      (record_valid),
      .i_wake_sample     (i_wake[0]),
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
      .i_acc_partial     (acc_partial[1]),
      .i_chain_valid     (chain_valid[0]),
      .o_chain_stop      (chain_stop[1]),
      .i_chain_tag       (chain_tag[0]),
      .i_chain_value     (chain_value[0]),
      .o_chain_valid     (chain_valid[1]),
      .i_chain_stop      (i_tail_stop),
      .o_chain_tag       (chain_tag[1]),
      .o_chain_value     (chain_value[1]),
      .i_window_id       (window_id_r),
      .i_record_valid    (record_valid),
      .i_skip            (i_skip),
      .i_length          (i_length),
      .i_wake_valid      (record_valid),
      .i_wake_sample     (i_wake[1]),
      .o_tag_error_event (tag_error_event[1]),
      .o_tag_error_window(tag_error_window[1])
  );

  assign chain_stop[0]   = 1'b0;
  assign tail_fire       = chain_valid[1] && !i_tail_stop;
  assign tail_window_end = tail_fire && chain_tag[1].tag.last && chain_tag[1].line == LAST_LINE;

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

  assign window_token = tail_fire && watch_active_r && chain_tag[1].tag.window == watch_window_r;
  assign watch_token  = window_token && chain_tag[1].tag.sample == watch_sample;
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
        seen_r[chain_tag[1].line] <= 1'b1;
      end

      if (tail_window_end && watch_active_r && chain_tag[1].tag.window == watch_window_r) begin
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
                 length_of_r[chain_tag[1].tag.window] == SAMPLE_INDEX_WIDTH'(MAX_LENGTH)) begin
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

  logic watch_expected;
  logic every_line_seen;

  always_comb begin
    every_line_seen = 1'b1;
    for (int l = 0; l < NUM_LINES; l++) begin
      every_line_seen = every_line_seen && seen_r[l];
    end
  end

  assign watch_expected = watch_token && watch_issued_r[chain_tag[1].line];

  always_comb begin
    if (rst_n) begin
      if (window_token) begin
        a_sum_exact : assert (chain_value[1] == SUM_WIDTH'(watch_expected));
      end
      if (watch_token) begin
        a_token_once : assert (!seen_r[chain_tag[1].line]);
        a_contribution_first : assert (watch_fired_r || !watch_owned);
      end
      if (watch_closed_r && watch_sample < watch_length_r) begin
        a_every_line_out : assert (every_line_seen);
      end
      a_no_tag_error : assert (!tag_error_event[0] && !tag_error_event[1]);
    end
  end

endmodule
