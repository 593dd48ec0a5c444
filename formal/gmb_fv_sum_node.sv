// ============================================================================
// gmb_fv_sum_node.sv  Token and sum checks of a cascade node
// ============================================================================

// Every group token that leaves a node is the token that entered it, in
// order, with the partials of its sample and group added exactly once where
// the slice owns the sample, and unchanged elsewhere. The head node creates
// every group token of a window once, in the order of sample, then group.
module gmb_fv_sum_node
  import gmb_pkg::*;
#(
    parameter  bit IS_HEAD     = 1'b0,
    localparam int GROUP_LINES = (NUM_LINES < LINES_PER_GROUP) ? NUM_LINES : LINES_PER_GROUP
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_acc_valid,
    input logic                                 i_acc_stop,
    input tag_t                                 i_acc_tag,
    input logic          [LINE_GROUP_WIDTH-1:0] i_acc_group,
    input partial_t      [     GROUP_LINES-1:0] i_acc_partial,
    input logic                                 i_in_valid,
    input logic                                 i_in_stop,
    input tag_t                                 i_in_tag,
    input logic          [LINE_GROUP_WIDTH-1:0] i_in_group,
    input sum_t          [     GROUP_LINES-1:0] i_in_value,
    input logic                                 i_out_valid,
    input logic                                 i_out_stop,
    input tag_t                                 i_out_tag,
    input logic          [LINE_GROUP_WIDTH-1:0] i_out_group,
    input sum_t          [     GROUP_LINES-1:0] i_out_value,
    input window_id_t                           i_window_id,
    input logic                                 i_record_valid,
    input logic          [ LINE_MODE_WIDTH-1:0] i_line_mode,
    input logic                                 i_skip,
    input sample_index_t                        i_length,
    input logic                                 i_wake_valid,
    input sample_index_t                        i_wake_sample,
    input logic                                 i_abandon,
    input window_id_t                           i_abandon_id
);

  localparam int NUM_WINDOWS = 2 ** WINDOW_ID_WIDTH;

  typedef struct packed {
    tag_t                        tag;
    logic [LINE_GROUP_WIDTH-1:0] group;
    partial_t [GROUP_LINES-1:0]  partial;
  } partial_entry_t;

  typedef struct packed {
    tag_t                        tag;
    logic [LINE_GROUP_WIDTH-1:0] group;
    sum_t [GROUP_LINES-1:0]      value;
  } token_t;

  typedef struct packed {
    window_id_t                  window;
    sample_index_t               last;
    logic [LINE_GROUP_WIDTH-1:0] last_group;
  } window_t;

  logic                                  partial_in;
  logic                                  token_in;
  logic                                  token_out;
  sample_index_t                         wake_r          [NUM_WINDOWS];
  partial_entry_t                        partial_q       [          $];
  token_t                                token_q         [          $];
  window_t                               window_q        [          $];
  sample_index_t                         sample_r;
  logic           [LINE_GROUP_WIDTH-1:0] group_r;
  logic                                  abandon_r;
  window_id_t                            abandon_id_r;
  logic           [LINE_GROUP_WIDTH-1:0] mode_last_group;

  assign partial_in = i_rst_n && i_acc_valid && !i_acc_stop;
  assign token_in   = i_rst_n && !IS_HEAD && i_in_valid && !i_in_stop;
  assign token_out  = i_rst_n && i_out_valid && !i_out_stop;

  always_comb begin
    case (i_line_mode)
      LINE_MODE_WIDTH'(LINE_MODE_8):  mode_last_group = LINE_GROUP_WIDTH'(1);
      LINE_MODE_WIDTH'(LINE_MODE_16): mode_last_group = LINE_GROUP_WIDTH'(MAX_GROUPS - 1);
      default:                        mode_last_group = '0;
    endcase
  end

  // Expected token
  token_t                           expected_in;
  logic                             expected_any;
  partial_entry_t                   partial_head;
  logic                             partial_any;
  logic                             owned;
  sum_t           [GROUP_LINES-1:0] expected_value;

  always_comb begin
    expected_in  = '0;
    expected_any = 1'b0;
    if (IS_HEAD) begin
      if (window_q.size() != 0) begin
        expected_any           = 1'b1;
        expected_in.tag.window = window_q[0].window;
        expected_in.tag.sample = sample_r;
        expected_in.tag.last   = sample_r == window_q[0].last;
        expected_in.group      = group_r;
      end
    end else if (token_q.size() != 0) begin
      expected_any = 1'b1;
      expected_in  = token_q[0];
    end

    partial_any = partial_q.size() != 0;
    partial_head = partial_any ? partial_q[0] : '0;
    owned = wake_r[expected_in.tag.window] != NEVER_WAKE &&
        expected_in.tag.sample >= wake_r[expected_in.tag.window];
    for (int j = 0; j < GROUP_LINES; j++) begin
      expected_value[j] = expected_in.value[j];
      if (owned) begin
        expected_value[j] = expected_in.value[j] + SUM_WIDTH'(partial_head.partial[j]);
      end
    end
  end

  // Reference queues
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        wake_r[w] <= '0;
      end
      partial_q.delete();
      token_q.delete();
      window_q.delete();
      sample_r <= '0;
      group_r  <= '0;
    end else begin
      if (i_wake_valid) begin
        wake_r[i_window_id] <= i_wake_sample;
      end

      // An abandonment reaches the output one cycle late, with the tokens
      if (abandon_r) begin
        wake_r[abandon_id_r] <= NEVER_WAKE;
      end

      if (token_out && owned && partial_any) begin
        void'(partial_q.pop_front());
      end
      if (partial_in) begin
        partial_q.push_back('{tag: i_acc_tag, group: i_acc_group, partial: i_acc_partial});
      end
      if (abandon_r) begin
        partial_q.delete();
      end

      if (token_out && token_q.size() != 0) begin
        void'(token_q.pop_front());
      end
      if (token_in) begin
        token_q.push_back('{tag: i_in_tag, group: i_in_group, value: i_in_value});
      end

      if (IS_HEAD && token_out && expected_any) begin
        group_r <= group_r + 1'b1;
        if (group_r == window_q[0].last_group) begin
          group_r  <= '0;
          sample_r <= sample_r + 1'b1;
          if (sample_r == window_q[0].last) begin
            sample_r <= '0;
            void'(window_q.pop_front());
          end
        end
      end
      if (IS_HEAD && i_record_valid && !i_skip) begin
        window_q.push_back('{window: i_window_id, last: i_length - 1'b1,
                           last_group: mode_last_group});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abandon_r <= 1'b0;
    end else begin
      abandon_r <= i_abandon;
    end
    abandon_id_r <= i_abandon_id;
  end

  // Assertions
  a_token_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_out |-> expected_any);

  a_token_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_out |-> i_out_tag == expected_in.tag && i_out_group == expected_in.group);

  a_partial_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_out && owned |-> partial_any && partial_head.tag == expected_in.tag &&
      partial_head.group == expected_in.group);

  a_sum_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_out |-> i_out_value == expected_value);

endmodule
