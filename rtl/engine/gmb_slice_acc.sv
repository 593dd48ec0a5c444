// ============================================================================
// gmb_slice_acc.sv  Per-line partial sums of one slice
// ============================================================================

module gmb_slice_acc
  import gmb_pkg::*;
#(
    localparam int ISSUE_COUNT_WIDTH = $clog2(NUM_LINES + 1)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Contributions of the four line engines, in lockstep
    input  logic                                  i_valid,
    output logic                                  o_stop,
    input  tag_t                                  i_tag,
    input  logic        [CHANNEL_INDEX_WIDTH-1:0] i_channel,
    input  logic                                  i_issued     [NUM_LINES],
    input  logic signed [      CONTRIB_WIDTH-1:0] i_z          [NUM_LINES],
    // Partials to the cascade node
    output logic                                  o_acc_valid,
    input  logic                                  i_acc_stop,
    output tag_t                                  o_acc_tag,
    output partial_t    [          NUM_LINES-1:0] o_acc_partial,
    // Issued channel-lines per cycle
    output logic        [  ISSUE_COUNT_WIDTH-1:0] o_issue_count
);

  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_WIDTH = $bits(tag_t) + NUM_LINES * PARTIAL_WIDTH;
  localparam logic [CHANNEL_INDEX_WIDTH-1:0] LAST_CHANNEL = CHANNEL_INDEX_WIDTH'(CHANNELS_PER_SLICE - 1);

  // ==========================================================================
  // Accumulation
  // ==========================================================================

  logic                       accept;
  logic                       sample_end;
  partial_t                   partial_r   [NUM_LINES];
  partial_t                   sum         [NUM_LINES];
  logic     [QUEUE_WIDTH-1:0] queue_wdata;
  logic     [QUEUE_WIDTH-1:0] queue_rdata;
  logic                       queue_full;
  logic                       queue_empty;

  // The stop is the registered queue state, so it does not depend on the
  // cascade in the same cycle.
  assign o_stop     = !i_rst_n || queue_full;
  assign accept     = i_valid && !o_stop;
  assign sample_end = accept && i_channel == LAST_CHANNEL;

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      sum[line] = (i_channel == '0) ? '0 : partial_r[line];
      if (i_issued[line]) begin
        sum[line] = sum[line] + PARTIAL_WIDTH'(i_z[line]);
      end
    end
  end

  // Lines that are not issued keep their partial except at channel 0
  always_ff @(posedge i_clk) begin
    for (int line = 0; line < NUM_LINES; line++) begin
      if (accept && (i_issued[line] || i_channel == '0)) begin
        partial_r[line] <= sum[line];
      end
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================

  always_comb begin
    queue_wdata = '0;
    queue_wdata[QUEUE_WIDTH-1-:$bits(tag_t)] = i_tag;
    for (int line = 0; line < NUM_LINES; line++) begin
      queue_wdata[line*PARTIAL_WIDTH+:PARTIAL_WIDTH] = sum[line];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Full and empty are enough here, the count is left open
  gmb_sync_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(QUEUE_WIDTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (sample_end),
      .i_wdata(queue_wdata),
      .i_pop  (o_acc_valid && !i_acc_stop),
      .o_rdata(queue_rdata),
      .o_full (queue_full),
      .o_empty(queue_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_acc_valid = i_rst_n && !queue_empty;
  assign o_acc_tag   = queue_rdata[QUEUE_WIDTH-1-:$bits(tag_t)];

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_partial
    assign o_acc_partial[line] = queue_rdata[line*PARTIAL_WIDTH+:PARTIAL_WIDTH];
  end

  // ==========================================================================
  // Issue count
  // ==========================================================================

  logic [ISSUE_COUNT_WIDTH-1:0] issue_count_r;
  logic [ISSUE_COUNT_WIDTH-1:0] issue_count;

  always_comb begin
    issue_count = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      issue_count = issue_count + ISSUE_COUNT_WIDTH'(accept && i_issued[line]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_count_r <= '0;
    end else begin
      issue_count_r <= issue_count;
    end
  end

  assign o_issue_count = issue_count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Channels arrive 0 to 7 per sample under one tag
  logic [CHANNEL_INDEX_WIDTH-1:0] expected_channel_r;
  tag_t                           sample_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_channel_r <= '0;
    end else if (accept) begin
      expected_channel_r <= i_channel + 1'b1;
    end
    if (accept) begin
      sample_tag_r <= i_tag;
    end
  end

  a_channel_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_channel == expected_channel_r);

  a_one_tag_per_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_channel != '0 |-> i_tag == sample_tag_r);

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acc_valid && i_acc_stop |=> o_acc_valid && $stable(
      queue_rdata
  ));
`endif

endmodule
