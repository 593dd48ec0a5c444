// ============================================================================
// gmb_fv_cascade_abandon.sv  Proof harness, cascade with abandonment free
// ============================================================================

module gmb_fv_cascade_abandon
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
    input window_id_t                        i_abandon_id,
    input logic                              i_watch_pick,
    input sample_index_t                     i_watch_sample,
    input logic                              i_watch_slice,
    input logic          [              2:0] i_watch_channel
);

  localparam int NUM_NODES = 2;
  localparam int NUM_WINDOWS = 2 ** WINDOW_ID_WIDTH;
  localparam logic [CHANNEL_INDEX_WIDTH-1:0] LAST_CHANNEL = CHANNEL_INDEX_WIDTH'(CHANNELS_PER_SLICE - 1);

  // Slice and chain signals
  logic                                    acc_rst_n       [NUM_NODES];
  logic                                    acc_stop        [NUM_NODES];
  logic                                    acc_valid       [NUM_NODES];
  logic                                    acc_head_valid  [NUM_NODES];
  logic                                    acc_out_stop    [NUM_NODES];
  logic                                    acc_push        [NUM_NODES];
  tag_t                                    acc_tag         [NUM_NODES];
  logic          [   LINE_GROUP_WIDTH-1:0] acc_group       [NUM_NODES];
  partial_t      [          NUM_LINES-1:0] acc_partial     [NUM_NODES];
  logic                                    engine_valid_r  [NUM_NODES];
  logic                                    engine_busy_r   [NUM_NODES];
  sample_index_t                           engine_sample_r [NUM_NODES];
  sample_index_t                           engine_end_r    [NUM_NODES];
  logic          [CHANNEL_INDEX_WIDTH-1:0] engine_channel_r[NUM_NODES];
  window_id_t                              engine_window_r [NUM_NODES];
  tag_t                                    engine_tag      [NUM_NODES];
  logic signed   [      CONTRIB_WIDTH-1:0] engine_z        [NUM_NODES] [NUM_LINES];
  logic                                    engine_watched  [NUM_NODES];
  logic                                    engine_fire     [NUM_NODES];
  logic                                    engine_load     [NUM_NODES];
  logic                                    engine_last     [NUM_NODES];
  logic                                    arm             [NUM_NODES];
  logic                                    open_r          [NUM_NODES];
  logic                                    abandon         [NUM_NODES];
  window_id_t                              abandon_id;

  logic                                    chain_valid     [NUM_NODES];
  logic                                    chain_stop      [NUM_NODES];
  logic                                    chain_fire      [NUM_NODES];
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
  // Window control and publish
  // ==========================================================================

  // The record and the wake samples of a window are published together,
  // one cycle after the publish is decided. A slice that still holds its
  // window open abandons it in the decision cycle, which is the cycle
  // before wake_valid. At most one window waits at the head, and an
  // identifier is not reused while its window is in the chain.
  logic       [NUM_WINDOWS-1:0] in_chain_r;
  logic       [            1:0] outstanding;
  logic                         publish;
  logic                         publish_r;
  logic                         record_valid;
  window_id_t                   window_id_r;
  logic                         tail_window_end;

  always_comb begin
    outstanding = '0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      outstanding = outstanding + 2'(in_chain_r[w]);
    end
  end

  assign publish      = rst_n && i_record && !publish_r && outstanding <= 2'd1 && !in_chain_r[window_id_r];
  assign record_valid = publish_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      publish_r   <= 1'b0;
      window_id_r <= '0;
      in_chain_r  <= '0;
    end else begin
      publish_r <= publish;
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

  // Every open slice is open for the window published last, so the
  // identifier is shared. It is free when no slice abandons.
  always_comb begin
    abandon_id = i_abandon_id;
    for (int s = NUM_NODES - 1; s >= 0; s--) begin
      abandon[s] = publish && open_r[s];
      if (open_r[s]) begin
        abandon_id = engine_window_r[s];
      end
    end
  end

  // ==========================================================================
  // Slice accumulators, fed as the line engines would
  // ==========================================================================

  // An abandonment clears the engines and the accumulator like a reset, and
  // the slice offers no partial in its cycle. A slice is open from the
  // publish of its window until its last partial is handed over.
  for (genvar s = 0; s < NUM_NODES; s++) begin : g_slice
    assign arm[s] = record_valid && !i_skip && i_wake[s] < i_length;
    assign acc_rst_n[s] = rst_n && !abandon[s];
    assign acc_valid[s] = acc_head_valid[s] && !abandon[s];
    assign acc_push[s] = acc_valid[s] && !acc_out_stop[s];
    assign engine_fire[s] = engine_valid_r[s] && !acc_stop[s];
    assign engine_load[s] = !engine_valid_r[s] || engine_fire[s];
    assign engine_last[s] = engine_sample_r[s] == engine_end_r[s] && engine_channel_r[s] == LAST_CHANNEL;

    always_ff @(posedge i_clk) begin
      if (!rst_n || abandon[s]) begin
        open_r[s] <= 1'b0;
      end else if (arm[s]) begin
        open_r[s] <= 1'b1;
      end else if (acc_push[s] && acc_tag[s].last) begin
        open_r[s] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!acc_rst_n[s]) begin
        engine_busy_r[s]    <= 1'b0;
        engine_valid_r[s]   <= 1'b0;
        engine_channel_r[s] <= '0;
      end else begin
        if (arm[s]) begin
          engine_busy_r[s]    <= 1'b1;
          engine_channel_r[s] <= '0;
        end

        if (engine_fire[s]) begin
          engine_channel_r[s] <= engine_channel_r[s] + 1'b1;
          if (engine_last[s]) begin
            engine_busy_r[s] <= 1'b0;
          end
        end

        if (engine_load[s]) begin
          engine_valid_r[s] <= engine_busy_r[s] && !(engine_fire[s] && engine_last[s]) && i_engine_go[s];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        engine_sample_r[s] <= '0;
        engine_end_r[s]    <= '0;
        engine_window_r[s] <= '0;
      end else if (arm[s]) begin
        engine_sample_r[s] <= i_wake[s];
        engine_end_r[s]    <= i_length - 1'b1;
        engine_window_r[s] <= window_id_r;
      end else if (engine_fire[s] && engine_channel_r[s] == LAST_CHANNEL) begin
        engine_sample_r[s] <= engine_sample_r[s] + 1'b1;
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
        .i_rst_n      (acc_rst_n[s]),
        .i_wake       (1'b0),
        .i_line_mode  (LINE_MODE_WIDTH'(LINE_MODE_4)),
        .i_valid      (engine_valid_r[s]),
        .o_stop       (acc_stop[s]),
        .i_tag        (engine_tag[s]),
        .i_channel    (engine_channel_r[s]),
        .i_issued     (i_issued[s]),
        .i_z          (engine_z[s]),
        .o_acc_valid  (acc_head_valid[s]),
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
      .i_abandon         (abandon[0]),
      .i_abandon_id      (abandon_id),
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
      .i_abandon         (abandon[1]),
      .i_abandon_id      (abandon_id),
      .o_tag_error_event (tag_error_event[1]),
      .o_tag_error_window(tag_error_window[1])
  );

  assign chain_stop[0]   = 1'b0;
  assign chain_fire[0]   = chain_valid[0] && !chain_stop[1];
  assign chain_fire[1]   = chain_valid[1] && !i_tail_stop;
  assign tail_window_end = chain_fire[1] && chain_tag[1].last;

  // ==========================================================================
  // Watched contribution
  // ==========================================================================

  // Every issued contribution is zero except the one of the watched channel
  // of the watched slice and sample in a window picked by the solver, which
  // is one. Contributions that are not issued carry any value. Every output
  // of that window must then be one exactly where the watched contribution
  // was issued, and zero elsewhere, so a lost, repeated or misplaced
  // contribution shows. Every output of another window must be zero.
  logic          watch_used_r;
  logic          watch_active_r;
  logic          watch_closed_r;
  logic          watch_abandoned_r;
  window_id_t    watch_window_r;
  sample_index_t watch_length_r;
  sample_index_t watch_wake_r;
  logic          watch_fired_r;
  logic          watch_issued_r    [NUM_LINES];
  logic          seen_r            [NUM_LINES];
  logic          watch_token;
  logic          window_token;
  logic          watch_owned;

  for (genvar s = 0; s < NUM_NODES; s++) begin : g_watch
    assign engine_watched[s] = watch_active_r && watch_slice == 1'(s) &&
        engine_window_r[s] == watch_window_r && engine_sample_r[s] == watch_sample &&
        engine_channel_r[s] == watch_channel;

    always_comb begin
      for (int l = 0; l < NUM_LINES; l++) begin
        engine_z[s][l] = i_z[s][l];
        if (i_issued[s][l]) begin
          engine_z[s][l] = engine_watched[s] ? CONTRIB_WIDTH'(1) : '0;
        end
      end
    end
  end

  assign window_token = chain_fire[1] && watch_active_r && chain_tag[1].window == watch_window_r;
  assign watch_token  = window_token && chain_tag[1].sample == watch_sample;
  assign watch_owned  = watch_sample >= watch_wake_r && watch_sample < watch_length_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_used_r      <= 1'b0;
      watch_active_r    <= 1'b0;
      watch_closed_r    <= 1'b0;
      watch_abandoned_r <= 1'b0;
      watch_window_r    <= '0;
      watch_length_r    <= '0;
      watch_wake_r      <= '0;
      watch_fired_r     <= 1'b0;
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

      if (abandon[watch_slice] && watch_active_r && abandon_id == watch_window_r) begin
        watch_abandoned_r <= 1'b1;
      end

      if (engine_fire[watch_slice] && engine_watched[watch_slice]) begin
        watch_fired_r <= 1'b1;
        for (int l = 0; l < NUM_LINES; l++) begin
          watch_issued_r[l] <= i_issued[watch_slice][l];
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
  // Abandoned windows
  // ==========================================================================

  // A window counts as abandoned from the first abandonment by any slice
  // until its identifier is published again. Per node, the harness notes
  // the abandoned window until its last token has left the node, and
  // whether a partial of a later window has entered the node meanwhile.
  logic [NUM_WINDOWS-1:0] abandoned_r;
  logic [NUM_WINDOWS-1:0] node_abandoned_r[NUM_NODES];
  logic                   later_queued_r  [NUM_NODES];
  logic                   later_push      [NUM_NODES];
  logic                   abandoned_pass  [NUM_NODES];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      abandoned_r <= '0;
    end else begin
      if (abandon[0] || abandon[1]) begin
        abandoned_r[abandon_id] <= 1'b1;
      end
      if (record_valid) begin
        abandoned_r[window_id_r] <= 1'b0;
      end
    end
  end

  for (genvar k = 0; k < NUM_NODES; k++) begin : g_abandoned
    logic node_window_end;

    assign node_window_end = chain_fire[k] && chain_tag[k].last;
    assign later_push[k] = acc_push[k] &&
        (node_abandoned_r[k] & ~(NUM_WINDOWS'(1) << acc_tag[k].window)) != '0;
    assign abandoned_pass[k] = chain_fire[k] && node_abandoned_r[k][chain_tag[k].window] && later_queued_r[k];

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        node_abandoned_r[k] <= '0;
        later_queued_r[k]   <= 1'b0;
      end else begin
        if (abandon[k]) begin
          node_abandoned_r[k][abandon_id] <= 1'b1;
        end
        if (record_valid) begin
          node_abandoned_r[k][window_id_r] <= 1'b0;
        end
        if (node_window_end) begin
          node_abandoned_r[k][chain_tag[k].window] <= 1'b0;
          later_queued_r[k] <= 1'b0;
        end
        if (later_push[k]) begin
          later_queued_r[k] <= 1'b1;
        end
      end
    end
  end

  // An abandoned window's token that the body node finds with its input
  // register empty and its output free must leave in the next cycle. From
  // the cycle after the next record pulse the abandoned window is past its
  // pace, so the head must then send one of its tokens in every cycle in
  // which its output is free, up to the last one.
  logic                   body_due_r;
  tag_t                   body_due_tag_r;
  logic                   head_due_r;
  logic [NUM_WINDOWS-1:0] head_abandoned_r;
  logic                   head_last_out;

  assign head_last_out = chain_fire[0] && chain_tag[0].last &&
      node_abandoned_r[0][chain_tag[0].window];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      body_due_r       <= 1'b0;
      head_due_r       <= 1'b0;
      head_abandoned_r <= '0;
    end else begin
      body_due_r <= chain_valid[0] && !chain_stop[1] && (!chain_valid[1] || !i_tail_stop) &&
          node_abandoned_r[1][chain_tag[0].window];
      head_abandoned_r <= node_abandoned_r[0];
      head_due_r <= (node_abandoned_r[0] & head_abandoned_r) != '0 &&
          (!chain_valid[0] || !chain_stop[1]) && !head_last_out;
    end
    body_due_tag_r <= chain_tag[0];
  end

  // ==========================================================================
  // Reduced sizes
  // ==========================================================================

  always_comb begin
    assume (i_length <= SAMPLE_INDEX_WIDTH'(MAX_LENGTH));
    if (record_valid) begin
      assume (i_skip || i_length != '0);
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
      if (rst_n) begin
        if (window_token && !watch_abandoned_r) begin
          a_sum_exact : assert (chain_value[1][l] == SUM_WIDTH'(watch_expected[l]));
        end
        if (window_token && watch_abandoned_r) begin
          a_abandoned_at_most_once :
          assert (chain_value[1][l] == '0 || chain_value[1][l] == SUM_WIDTH'(watch_expected[l]));
        end
        if (chain_fire[1] && !window_token && abandoned_r[chain_tag[1].window]) begin
          a_no_later_partial : assert (chain_value[1][l] == '0);
        end
        if (chain_fire[1] && !window_token && !abandoned_r[chain_tag[1].window]) begin
          a_other_window_zero : assert (chain_value[1][l] == '0);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (chain_fire[1]) begin
        a_group_zero : assert (chain_group[1] == '0);
      end
      if (watch_token) begin
        a_token_once : assert (!seen_r[0]);
        a_contribution_first : assert (watch_fired_r || !watch_owned || watch_abandoned_r);
      end
      if (watch_closed_r && watch_sample < watch_length_r) begin
        a_every_line_out : assert (every_line_seen);
      end
      a_no_tag_error : assert (!tag_error_event[0] && !tag_error_event[1]);
      if (body_due_r) begin
        a_body_passes_abandoned : assert (chain_valid[1] && chain_tag[1] == body_due_tag_r);
      end
      if (head_due_r) begin
        a_head_sends_abandoned : assert (chain_valid[0]);
      end

      c_watched_head : cover (watch_expected[0] && !watch_slice);
      c_watched_body : cover (watch_expected[0] && watch_slice);
      c_abandon_head : cover (abandon[0]);
      c_abandon_body : cover (abandon[1]);
      c_abandon_later_queued_head : cover (abandoned_pass[0]);
      c_abandon_later_queued_body : cover (abandoned_pass[1]);
      c_watched_after_abandon :
      cover (watch_expected[0] && (abandoned_r & ~(NUM_WINDOWS'(1) << watch_window_r)) != '0);
    end
  end

endmodule
