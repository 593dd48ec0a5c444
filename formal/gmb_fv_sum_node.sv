// ============================================================================
// gmb_fv_sum_node.sv  Token and sum checks of a cascade node
// ============================================================================

// Every token that leaves a node is the token that entered it, in order,
// with the partial of its sample added exactly once where the slice owns
// the sample, and unchanged elsewhere. The head node creates every token of
// a window once, samples in order and the four lines of each sample in turn.
module gmb_fv_sum_node
  import gmb_pkg::*;
#(
    parameter bit IS_HEAD = 1'b0
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_acc_valid,
    input logic                          i_acc_stop,
    input tag_t                          i_acc_tag,
    input partial_t      [NUM_LINES-1:0] i_acc_partial,
    input logic                          i_in_valid,
    input logic                          i_in_stop,
    input line_tag_t                     i_in_tag,
    input sum_t                          i_in_value,
    input logic                          i_out_valid,
    input logic                          i_out_stop,
    input line_tag_t                     i_out_tag,
    input sum_t                          i_out_value,
    input window_id_t                    i_window_id,
    input logic                          i_record_valid,
    input logic                          i_skip,
    input sample_index_t                 i_length,
    input logic                          i_wake_valid,
    input sample_index_t                 i_wake_sample,
    input logic                          i_abandon,
    input window_id_t                    i_abandon_id
);

  localparam int NUM_WINDOWS = 2 ** WINDOW_ID_WIDTH;
  localparam logic [LINE_WIDTH-1:0] LAST_LINE = LINE_WIDTH'(NUM_LINES - 1);

  typedef struct packed {
    tag_t                     tag;
    partial_t [NUM_LINES-1:0] partial;
  } partial_entry_t;

  typedef struct packed {
    line_tag_t tag;
    sum_t      value;
  } token_t;

  typedef struct packed {
    window_id_t    window;
    sample_index_t last;
  } window_t;

  logic                            partial_in;
  logic                            token_in;
  logic                            token_out;
  sample_index_t                   wake_r       [NUM_WINDOWS];
  partial_entry_t                  partial_q    [          $];
  token_t                          token_q      [          $];
  window_t                         window_q     [          $];
  sample_index_t                   sample_r;
  logic           [LINE_WIDTH-1:0] line_r;
  logic                            abandon_r;
  window_id_t                      abandon_id_r;

  assign partial_in = i_rst_n && i_acc_valid && !i_acc_stop;
  assign token_in   = i_rst_n && !IS_HEAD && i_in_valid && !i_in_stop;
  assign token_out  = i_rst_n && i_out_valid && !i_out_stop;

  // Expected token
  token_t         expected_in;
  logic           expected_any;
  partial_entry_t partial_head;
  logic           partial_any;
  logic           owned;
  sum_t           expected_value;

  always_comb begin
    expected_in  = '0;
    expected_any = 1'b0;
    if (IS_HEAD) begin
      if (window_q.size() != 0) begin
        expected_any               = 1'b1;
        expected_in.tag.tag.window = window_q[0].window;
        expected_in.tag.tag.sample = sample_r;
        expected_in.tag.tag.last   = sample_r == window_q[0].last;
        expected_in.tag.line       = line_r;
      end
    end else if (token_q.size() != 0) begin
      expected_any = 1'b1;
      expected_in  = token_q[0];
    end

    partial_any = partial_q.size() != 0;
    partial_head = partial_any ? partial_q[0] : '0;
    owned = wake_r[expected_in.tag.tag.window] != NEVER_WAKE &&
        expected_in.tag.tag.sample >= wake_r[expected_in.tag.tag.window];
    expected_value = expected_in.value;
    if (owned) begin
      expected_value = expected_in.value + SUM_WIDTH'(partial_head.partial[expected_in.tag.line]);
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
      line_r   <= '0;
    end else begin
      if (i_wake_valid) begin
        wake_r[i_window_id] <= i_wake_sample;
      end

      // An abandonment reaches the output one cycle late, with the tokens
      if (abandon_r) begin
        wake_r[abandon_id_r] <= NEVER_WAKE;
      end

      if (token_out && owned && expected_in.tag.line == LAST_LINE && partial_any) begin
        void'(partial_q.pop_front());
      end
      if (partial_in) begin
        partial_q.push_back('{tag: i_acc_tag, partial: i_acc_partial});
      end
      if (abandon_r) begin
        partial_q.delete();
      end

      if (token_out && token_q.size() != 0) begin
        void'(token_q.pop_front());
      end
      if (token_in) begin
        token_q.push_back('{tag: i_in_tag, value: i_in_value});
      end

      if (IS_HEAD && token_out && expected_any) begin
        line_r <= line_r + 1'b1;
        if (line_r == LAST_LINE) begin
          sample_r <= sample_r + 1'b1;
          if (sample_r == window_q[0].last) begin
            sample_r <= '0;
            void'(window_q.pop_front());
          end
        end
      end
      if (IS_HEAD && i_record_valid && !i_skip) begin
        window_q.push_back('{window: i_window_id, last: i_length - 1'b1});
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_out |-> i_out_tag == expected_in.tag);

  a_partial_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_out && owned |-> partial_any && partial_head.tag == expected_in.tag.tag);

  a_sum_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_out |-> i_out_value == expected_value);

endmodule
