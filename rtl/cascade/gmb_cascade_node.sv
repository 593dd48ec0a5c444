// ============================================================================
// gmb_cascade_node.sv  Tag-aligned summation node of the chain
// ============================================================================

module gmb_cascade_node
  import gmb_pkg::*;
#(
    parameter  int SLICE_INDEX = 0,
    parameter  bit IS_HEAD     = 1'b0,
    localparam int GROUP_LINES = (NUM_LINES < LINES_PER_GROUP) ? NUM_LINES : LINES_PER_GROUP
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_tick,
    // Slice partials
    input  logic                                 i_acc_valid,
    output logic                                 o_acc_stop,
    input  tag_t                                 i_acc_tag,
    input  logic          [LINE_GROUP_WIDTH-1:0] i_acc_group,
    input  partial_t      [     GROUP_LINES-1:0] i_acc_partial,
    // Chain in
    input  logic                                 i_chain_valid,
    output logic                                 o_chain_stop,
    input  tag_t                                 i_chain_tag,
    input  logic          [LINE_GROUP_WIDTH-1:0] i_chain_group,
    input  sum_t          [     GROUP_LINES-1:0] i_chain_value,
    // Chain out
    output logic                                 o_chain_valid,
    input  logic                                 i_chain_stop,
    output tag_t                                 o_chain_tag,
    output logic          [LINE_GROUP_WIDTH-1:0] o_chain_group,
    output sum_t          [     GROUP_LINES-1:0] o_chain_value,
    // Window information
    input  window_id_t                           i_window_id,
    input  logic                                 i_record_valid,
    input  logic          [ LINE_MODE_WIDTH-1:0] i_line_mode,
    input  logic                                 i_skip,
    input  sample_index_t                        i_length,
    input  logic                                 i_wake_valid,
    input  sample_index_t                        i_wake_sample,
    input  logic                                 i_abandon,
    input  window_id_t                           i_abandon_id,
    // Errors
    output logic                                 o_tag_error_event,
    output window_id_t                           o_tag_error_window
);

  localparam int QUEUE_DEPTH = 2;
  localparam int NUM_WINDOWS = 2 ** WINDOW_ID_WIDTH;
  localparam int CASCADE_PACE = 2;

  typedef struct packed {
    tag_t                        tag;
    logic [LINE_GROUP_WIDTH-1:0] group;
    partial_t [GROUP_LINES-1:0]  partial;
  } queue_entry_t;

  // ==========================================================================
  // Wake sample per window
  // ==========================================================================

  // Tokens are judged by their own window's wake sample. An abandoned
  // window owns nothing more, so its later tokens pass unchanged.
  sample_index_t wake_r[NUM_WINDOWS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        wake_r[w] <= '0;
      end
    end else if (i_wake_valid) begin
      wake_r[i_window_id] <= i_wake_sample;
    end else if (i_abandon) begin
      wake_r[i_abandon_id] <= NEVER_WAKE;
    end
  end

  // ==========================================================================
  // Partial queue
  // ==========================================================================

  queue_entry_t queue_r          [QUEUE_DEPTH];
  logic         queue_valid_r    [QUEUE_DEPTH];
  logic         queue_pop;
  logic         queue_push;
  queue_entry_t queue_head;
  logic         queue_head_valid;

  assign o_acc_stop       = queue_valid_r[QUEUE_DEPTH-1];
  assign queue_push       = i_acc_valid && !o_acc_stop;
  assign queue_head       = queue_r[0];
  assign queue_head_valid = queue_valid_r[0];

  // Shift queue, entry 0 is the head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abandon) begin
      queue_valid_r[0] <= 1'b0;
      queue_valid_r[1] <= 1'b0;
    end else begin
      case ({
        queue_push, queue_pop
      })
        2'b10: begin
          if (!queue_valid_r[0]) begin
            queue_valid_r[0] <= 1'b1;
          end else begin
            queue_valid_r[1] <= 1'b1;
          end
        end
        2'b01: begin
          queue_valid_r[0] <= queue_valid_r[1];
          queue_valid_r[1] <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case ({
      queue_push, queue_pop
    })
      2'b10: begin
        if (!queue_valid_r[0]) begin
          queue_r[0] <= '{tag: i_acc_tag, group: i_acc_group, partial: i_acc_partial};
        end else begin
          queue_r[1] <= '{tag: i_acc_tag, group: i_acc_group, partial: i_acc_partial};
        end
      end
      2'b01: begin
        if (queue_valid_r[1]) begin
          queue_r[0] <= queue_r[1];
        end
      end
      2'b11: begin
        if (queue_valid_r[1]) begin
          queue_r[0] <= queue_r[1];
          queue_r[1] <= '{tag: i_acc_tag, group: i_acc_group, partial: i_acc_partial};
        end else begin
          queue_r[0] <= '{tag: i_acc_tag, group: i_acc_group, partial: i_acc_partial};
        end
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Ownership
  // ==========================================================================

  // Every window's wake sample is compared side by side and the tag's
  // window picks one result, so no wake sample is selected ahead of its
  // compare.
  function automatic logic owned_by(input window_id_t window, input sample_index_t sample,
                                    input sample_index_t [NUM_WINDOWS-1:0] wake);
    logic [NUM_WINDOWS-1:0] by_window;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      by_window[w] = (wake[w] != NEVER_WAKE) && (sample >= wake[w]);
    end
    return by_window[window];
  endfunction

  sample_index_t [NUM_WINDOWS-1:0] wake_now;
  sample_index_t [NUM_WINDOWS-1:0] wake_nxt;
  logic                            acc_owned;
  logic                            entry_owned  [QUEUE_DEPTH];
  logic                            queue_owned_r[QUEUE_DEPTH];
  logic                            head_owned;

  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      wake_now[w] = wake_r[w];
    end
    wake_nxt = wake_now;
    if (!i_rst_n) begin
      wake_nxt = '0;
    end else if (i_wake_valid) begin
      wake_nxt[i_window_id] = i_wake_sample;
    end else if (i_abandon) begin
      wake_nxt[i_abandon_id] = NEVER_WAKE;
    end
  end

  // Every entry keeps its ownership under the wake samples of the next
  // cycle and moves with it. The select of the add then starts from a
  // register, because synthesis places it ahead of a ripple adder.
  assign acc_owned = owned_by(i_acc_tag.window, i_acc_tag.sample, wake_nxt);

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      entry_owned[e] = owned_by(queue_r[e].tag.window, queue_r[e].tag.sample, wake_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    queue_owned_r[0] <= entry_owned[0];
    queue_owned_r[1] <= entry_owned[1];
    case ({
      queue_push, queue_pop
    })
      2'b10: begin
        if (!queue_valid_r[0]) begin
          queue_owned_r[0] <= acc_owned;
        end else begin
          queue_owned_r[1] <= acc_owned;
        end
      end
      2'b01: begin
        if (queue_valid_r[1]) begin
          queue_owned_r[0] <= entry_owned[1];
        end
      end
      2'b11: begin
        if (queue_valid_r[1]) begin
          queue_owned_r[0] <= entry_owned[1];
          queue_owned_r[1] <= acc_owned;
        end else begin
          queue_owned_r[0] <= acc_owned;
        end
      end
      default: ;
    endcase
  end

  assign head_owned = queue_owned_r[0];

  // ==========================================================================
  // Token source
  // ==========================================================================

  logic                        token_valid;
  tag_t                        token_tag;
  logic [LINE_GROUP_WIDTH-1:0] token_group;
  sum_t [     GROUP_LINES-1:0] token_value;
  logic                        token_take;
  logic                        owned;
  logic                        head_match;

  // Last group index of a bank's line mode
  function automatic logic [LINE_GROUP_WIDTH-1:0] last_group_of(
      input logic [LINE_MODE_WIDTH-1:0] line_mode);
    case (line_mode)
      LINE_MODE_WIDTH'(LINE_MODE_8):  return LINE_GROUP_WIDTH'(1);
      LINE_MODE_WIDTH'(LINE_MODE_16): return LINE_GROUP_WIDTH'(MAX_GROUPS - 1);
      default:                        return '0;
    endcase
  endfunction

  if (IS_HEAD) begin : g_head

    // Token generator
    logic                                 active_r;
    logic                                 current_r;
    logic                                 current_nxt;
    window_id_t                           window_r;
    sample_index_t                        sample_r;
    sample_index_t                        last_sample_r;
    logic          [LINE_GROUP_WIDTH-1:0] group_r;
    logic          [LINE_GROUP_WIDTH-1:0] last_group_r;
    logic                                 pending_r;
    logic                                 pending_current_r;
    window_id_t                           pending_window_r;
    sample_index_t                        pending_last_r;
    logic          [LINE_GROUP_WIDTH-1:0] pending_last_group_r;
    logic                                 start;
    logic                                 sample_done;
    logic                                 finish;
    logic                                 promote_pending;
    logic                                 promote_start;
    logic                                 paced;

    assign start = i_record_valid && !i_skip;
    assign sample_done = token_take && (group_r == last_group_r);
    assign finish = sample_done && (sample_r == last_sample_r);
    assign promote_pending = (finish || !active_r) && pending_r;
    assign promote_start = (finish || !active_r) && !pending_r && start;

    // Pace of the newest window. The limit is the last sample whose tokens
    // may leave in the current period, set for period RECORD_DEADLINE at
    // the record pulse and stepped at every tick. Any later record pulse
    // puts the window behind it past its pace, so only the newest waits.
    localparam int LIMIT_WIDTH = SAMPLE_INDEX_WIDTH + 2;
    localparam logic signed [LIMIT_WIDTH-1:0] LIMIT_START =
        LIMIT_WIDTH'(RECORD_DEADLINE - READ_LAG - CASCADE_PACE);
    localparam logic signed [LIMIT_WIDTH-1:0] LIMIT_MAX = {1'b0, {(LIMIT_WIDTH - 1) {1'b1}}};

    logic signed [LIMIT_WIDTH-1:0] limit_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_record_valid) begin
        limit_r <= LIMIT_START;
      end else if (i_tick && limit_r != LIMIT_MAX) begin
        limit_r <= limit_r + 1'b1;
      end
    end

    logic signed [LIMIT_WIDTH-1:0] sample_signed;

    assign sample_signed = $signed({2'b00, sample_r});
    assign paced = !current_r || (sample_signed <= limit_r);

    always_comb begin
      current_nxt = current_r && !i_record_valid;
      if (promote_pending) begin
        current_nxt = pending_current_r && !i_record_valid;
      end else if (promote_start) begin
        current_nxt = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r             <= 1'b0;
        current_r            <= 1'b0;
        window_r             <= '0;
        sample_r             <= '0;
        last_sample_r        <= '0;
        group_r              <= '0;
        last_group_r         <= '0;
        pending_r            <= 1'b0;
        pending_current_r    <= 1'b0;
        pending_window_r     <= '0;
        pending_last_r       <= '0;
        pending_last_group_r <= '0;
      end else begin
        current_r         <= current_nxt;
        pending_current_r <= start || (pending_current_r && !i_record_valid);

        if (sample_done) begin
          group_r  <= '0;
          sample_r <= sample_r + 1'b1;
        end else if (token_take) begin
          group_r <= group_r + 1'b1;
        end

        // A window that starts while the last one still has tokens to
        // create waits in the pending register with its own group count.
        if (promote_pending) begin
          active_r      <= 1'b1;
          window_r      <= pending_window_r;
          last_sample_r <= pending_last_r;
          last_group_r  <= pending_last_group_r;
          sample_r      <= '0;
          group_r       <= '0;
          pending_r     <= start;
        end else if (promote_start) begin
          active_r      <= 1'b1;
          window_r      <= i_window_id;
          last_sample_r <= i_length - 1'b1;
          last_group_r  <= last_group_of(i_line_mode);
          sample_r      <= '0;
          group_r       <= '0;
        end else if (finish) begin
          active_r <= 1'b0;
        end else if (start) begin
          pending_r <= 1'b1;
        end

        if (start) begin
          pending_window_r     <= i_window_id;
          pending_last_r       <= i_length - 1'b1;
          pending_last_group_r <= last_group_of(i_line_mode);
        end
      end
    end

    assign token_valid = active_r && paced;
    assign token_tag.window = window_r;
    assign token_tag.sample = sample_r;
    assign token_tag.last = (sample_r == last_sample_r);
    assign token_group = group_r;
    assign token_value = '0;
    assign o_chain_stop = 1'b0;

    assign owned = owned_by(token_tag.window, token_tag.sample, wake_now);
    assign head_match = queue_head_valid && (queue_head.tag == token_tag) &&
        (queue_head.group == token_group);

    // Chain input is not connected at the head
    logic unused_chain;
    assign unused_chain = ^{i_chain_valid, i_chain_tag, i_chain_group, i_chain_value};

`ifndef SYNTHESIS
    a_no_pending_overrun :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r && active_r && !finish |-> !start);

    a_paced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        token_take && current_r |-> sample_signed <= limit_r);

    a_group_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> group_r <= last_group_r);

    c_pace_wait :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) active_r && !paced);
`endif

  end else begin : g_body

    // Input skid register. A token is used straight from the upstream
    // register, so a node adds one cycle of latency, and only a token that
    // meets a busy node is parked. The stop is the registered park flag.
    logic                        skid_valid_r;
    tag_t                        skid_tag_r;
    logic [LINE_GROUP_WIDTH-1:0] skid_group_r;
    sum_t [     GROUP_LINES-1:0] skid_value_r;
    logic                        input_transfer;

    assign input_transfer = i_chain_valid && !skid_valid_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        skid_valid_r <= 1'b0;
      end else if (skid_valid_r) begin
        skid_valid_r <= !token_take;
      end else begin
        skid_valid_r <= input_transfer && !token_take;
      end
    end

    always_ff @(posedge i_clk) begin
      if (input_transfer && !token_take) begin
        skid_tag_r   <= i_chain_tag;
        skid_group_r <= i_chain_group;
        skid_value_r <= i_chain_value;
      end
    end

    assign o_chain_stop = skid_valid_r;
    assign token_valid  = skid_valid_r || i_chain_valid;
    assign token_tag    = skid_valid_r ? skid_tag_r : i_chain_tag;
    assign token_group  = skid_valid_r ? skid_group_r : i_chain_group;
    assign token_value  = skid_valid_r ? skid_value_r : i_chain_value;

    // Ownership and match per source, so that the skid flag selects single
    // bits rather than the tag ahead of the compares
    logic chain_owned;
    logic skid_owned;
    logic chain_match;
    logic skid_match;

    assign chain_owned = owned_by(i_chain_tag.window, i_chain_tag.sample, wake_now);
    assign skid_owned = owned_by(skid_tag_r.window, skid_tag_r.sample, wake_now);
    assign chain_match = queue_head_valid && (queue_head.tag == i_chain_tag) &&
        (queue_head.group == i_chain_group);
    assign skid_match  = queue_head_valid && (queue_head.tag == skid_tag_r) &&
        (queue_head.group == skid_group_r);
    assign owned = skid_valid_r ? skid_owned : chain_owned;
    assign head_match = skid_valid_r ? skid_match : chain_match;

    logic unused_window;
    assign unused_window = ^{i_tick, i_record_valid, i_skip, i_length, i_line_mode};

  end

  // ==========================================================================
  // Alignment and add
  // ==========================================================================

  logic                   output_free;
  logic                   head_stale;
  logic                   mismatch;
  logic                   add_partial;
  sum_t [GROUP_LINES-1:0] token_sum;

  assign output_free = !o_chain_valid || !i_chain_stop;
  assign mismatch = token_valid && owned && queue_head_valid && !head_match;

  // A head from another window, or from a sample and group at or before the
  // token's, can never match and is discarded. A later head lets the token
  // pass unchanged.
  assign head_stale = (queue_head.tag.window != token_tag.window) ||
      (queue_head.tag.sample < token_tag.sample) ||
      ((queue_head.tag.sample == token_tag.sample) && (queue_head.group <= token_group));

  // Four adds side by side, so a token still passes in one cycle. The
  // ownership of the head equals the token's whenever the tags match.
  always_comb begin
    for (int j = 0; j < GROUP_LINES; j++) begin
      token_sum[j] = token_value[j] + SUM_WIDTH'(queue_head.partial[j]);
    end
  end

  assign add_partial = head_match && head_owned;

  always_comb begin
    token_take = 1'b0;
    queue_pop  = 1'b0;

    if (token_valid && output_free) begin
      if (!owned) begin
        token_take = 1'b1;
      end else if (head_match) begin
        token_take = 1'b1;
        queue_pop  = 1'b1;
      end else if (mismatch) begin
        token_take = !head_stale;
        queue_pop  = head_stale;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_chain_valid <= 1'b0;
    end else if (output_free) begin
      o_chain_valid <= token_take;
    end
  end

  // The value register loads with every offered token while the output is
  // free, so that its enable does not wait for the tag compare. A token
  // that is not taken leaves the output invalid.
  always_ff @(posedge i_clk) begin
    if (token_take) begin
      o_chain_tag   <= token_tag;
      o_chain_group <= token_group;
    end
    if (token_valid && output_free) begin
      o_chain_value <= add_partial ? token_sum : token_value;
    end
  end

  // ==========================================================================
  // Tag error
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tag_error_event  <= 1'b0;
      o_tag_error_window <= '0;
    end else begin
      o_tag_error_event <= mismatch && output_free;
      if (mismatch && output_free) begin
        o_tag_error_window <= token_tag.window;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_chain_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chain_valid && i_chain_stop |=> o_chain_valid && $stable(
      o_chain_tag
  ) && $stable(
      o_chain_group
  ) && $stable(
      o_chain_value
  ));

  a_acc_no_push_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acc_stop |-> !queue_push);

  a_head_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_head_valid |-> head_owned == owned_by(
      queue_head.tag.window, queue_head.tag.sample, wake_now
  ));

  a_abandon_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abandon |-> !i_wake_valid && !i_acc_valid);

  a_abandon_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abandon && queue_head_valid |-> queue_head.tag.window == i_abandon_id);

  a_queue_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_valid_r[1] |-> queue_valid_r[0]);

  a_tag_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mismatch)
  else
    $error(
        "gmb_cascade_node %0d: token %p group %0d meets partial %p group %0d",
        SLICE_INDEX,
        token_tag,
        token_group,
        queue_head.tag,
        queue_head.group
    );
`endif

endmodule
