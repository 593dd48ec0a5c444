// ============================================================================
// gmb_fv_sum_slice.sv  Partial sum checks of a slice accumulator
// ============================================================================

// Every partial that leaves a slice accumulator holds each issued
// contribution of its sample exactly once, channels 0 to 7 under one tag.
module gmb_fv_sum_slice
  import gmb_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_valid,
    input logic                                  i_stop,
    input tag_t                                  i_tag,
    input logic        [CHANNEL_INDEX_WIDTH-1:0] i_channel,
    input logic                                  i_issued     [NUM_LINES],
    input logic signed [      CONTRIB_WIDTH-1:0] i_z          [NUM_LINES],
    input logic                                  i_acc_valid,
    input logic                                  i_acc_stop,
    input tag_t                                  i_acc_tag,
    input partial_t    [          NUM_LINES-1:0] i_acc_partial
);

  localparam logic [CHANNEL_INDEX_WIDTH-1:0] LAST_CHANNEL = CHANNEL_INDEX_WIDTH'(CHANNELS_PER_SLICE - 1);

  typedef struct packed {
    tag_t                     tag;
    partial_t [NUM_LINES-1:0] partial;
  } entry_t;

  logic                     accept;
  logic                     leave;
  partial_t [NUM_LINES-1:0] running_r;
  partial_t [NUM_LINES-1:0] running;
  entry_t                   expected_q    [$];
  entry_t                   expected_head;
  logic                     expected_any;

  assign accept = i_rst_n && i_valid && !i_stop;
  assign leave  = i_rst_n && i_acc_valid && !i_acc_stop;

  // Reference sum
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      running[line] = (i_channel == '0) ? '0 : running_r[line];
      if (i_issued[line]) begin
        running[line] = running[line] + PARTIAL_WIDTH'(i_z[line]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_q.delete();
    end else begin
      if (leave && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
      end
      if (accept && i_channel == LAST_CHANNEL) begin
        expected_q.push_back('{tag: i_tag, partial: running});
      end
    end
    if (accept) begin
      running_r <= running;
    end
  end

  always_comb begin
    expected_any  = expected_q.size() != 0;
    expected_head = expected_any ? expected_q[0] : '0;
  end

  // Assertions
  a_partial_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave |-> expected_any);

  a_partial_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      leave |-> i_acc_tag == expected_head.tag && i_acc_partial == expected_head.partial);

endmodule
