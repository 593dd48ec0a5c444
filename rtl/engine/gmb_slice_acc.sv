// ============================================================================
// gmb_slice_acc.sv  Per-line partial sums and group tokens of one slice
// ============================================================================

module gmb_slice_acc
  import gmb_pkg::*;
#(
    parameter  int MAX_LINES         = NUM_LINES,
    localparam int GROUP_LINES       = (MAX_LINES < LINES_PER_GROUP) ? MAX_LINES : LINES_PER_GROUP,
    localparam int NUM_GROUPS        = MAX_LINES / GROUP_LINES,
    localparam int ISSUE_COUNT_WIDTH = $clog2(MAX_LINES + 1)
) (
    input  logic                                  i_clk,
    input  logic        [         MAX_GROUPS-1:1] i_group_clk,
    input  logic                                  i_rst_n,
    // Line mode of the window
    input  logic                                  i_wake,
    input  logic        [    LINE_MODE_WIDTH-1:0] i_line_mode,
    // Contributions of the line engines, in lockstep
    input  logic                                  i_valid,
    output logic                                  o_stop,
    input  tag_t                                  i_tag,
    input  logic        [CHANNEL_INDEX_WIDTH-1:0] i_channel,
    input  logic                                  i_issued     [MAX_LINES],
    input  logic signed [      CONTRIB_WIDTH-1:0] i_z          [MAX_LINES],
    // Group tokens to the cascade node
    output logic                                  o_acc_valid,
    input  logic                                  i_acc_stop,
    output tag_t                                  o_acc_tag,
    output logic        [   LINE_GROUP_WIDTH-1:0] o_acc_group,
    output partial_t    [        GROUP_LINES-1:0] o_acc_partial,
    // Issued channel-lines per cycle
    output logic        [  ISSUE_COUNT_WIDTH-1:0] o_issue_count
);

  localparam int QUEUE_WIDTH = $bits(tag_t) + GROUP_LINES * PARTIAL_WIDTH;
  localparam int GROUP_COUNT_WIDTH = $clog2(MAX_GROUPS + 1);
  localparam logic [CHANNEL_INDEX_WIDTH-1:0] LAST_CHANNEL = CHANNEL_INDEX_WIDTH'(CHANNELS_PER_SLICE - 1);

  // Proofs at reduced sizes run one group of fewer lines
  if (NUM_GROUPS * GROUP_LINES != MAX_LINES || NUM_GROUPS > MAX_GROUPS) begin : g_bad_lines
    $error("gmb_slice_acc: MAX_LINES must be 4, 8 or 16, or below 4 at reduced sizes");
  end

  // ==========================================================================
  // Line groups of the window
  // ==========================================================================

  logic [GROUP_COUNT_WIDTH-1:0] groups;
  logic                         wide;
  logic                         group_on[NUM_GROUPS];

  if (NUM_GROUPS > 1) begin : g_line_mode
    logic [GROUP_COUNT_WIDTH-1:0] mode_groups;
    logic [GROUP_COUNT_WIDTH-1:0] groups_r;

    always_comb begin
      case (i_line_mode)
        LINE_MODE_WIDTH'(LINE_MODE_8):  mode_groups = GROUP_COUNT_WIDTH'(2);
        LINE_MODE_WIDTH'(LINE_MODE_16): mode_groups = GROUP_COUNT_WIDTH'(4);
        default:                        mode_groups = GROUP_COUNT_WIDTH'(1);
      endcase
      if (mode_groups > GROUP_COUNT_WIDTH'(NUM_GROUPS)) begin
        mode_groups = GROUP_COUNT_WIDTH'(NUM_GROUPS);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        groups_r <= GROUP_COUNT_WIDTH'(1);
      end else if (i_wake) begin
        groups_r <= mode_groups;
      end
    end

    assign groups = groups_r;
    assign wide   = (groups_r != GROUP_COUNT_WIDTH'(1));
  end else begin : g_four_lines
    // One group needs no line mode
    logic unused_line_mode;

    assign unused_line_mode = ^{i_wake, i_line_mode};
    assign groups           = GROUP_COUNT_WIDTH'(1);
    assign wide             = 1'b0;
  end

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group_on
    assign group_on[group] = (GROUP_COUNT_WIDTH'(group) < groups);
  end

  // ==========================================================================
  // Accumulation
  // ==========================================================================

  logic     accept;
  logic     sample_end;
  logic     group_full [ NUM_GROUPS];
  logic     any_full;
  partial_t partial_r  [GROUP_LINES];
  partial_t partial_now[  MAX_LINES];
  partial_t sum        [  MAX_LINES];

  // The stop is the registered queue state, so it does not depend on the
  // cascade in the same cycle.
  always_comb begin
    any_full = 1'b0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      any_full = any_full || (group_on[group] && group_full[group]);
    end
  end

  assign o_stop     = any_full;
  assign accept     = i_valid && !o_stop;
  assign sample_end = accept && i_channel == LAST_CHANNEL;

  always_comb begin
    for (int line = 0; line < MAX_LINES; line++) begin
      sum[line] = (i_channel == '0) ? '0 : partial_now[line];
      if (i_issued[line]) begin
        sum[line] = sum[line] + PARTIAL_WIDTH'(i_z[line]);
      end
    end
  end

  // Lines that are not issued keep their partial except at channel 0. Group
  // 0 runs on the compute clock and every other group on its own clock.
  logic partial_load[MAX_LINES];

  for (genvar line = 0; line < MAX_LINES; line++) begin : g_load
    assign partial_load[line] = accept && group_on[line/GROUP_LINES] &&
        (i_issued[line] || i_channel == '0);
  end

  always_ff @(posedge i_clk) begin
    for (int line = 0; line < GROUP_LINES; line++) begin
      if (partial_load[line]) begin
        partial_r[line] <= sum[line];
      end
    end
  end

  for (genvar group = 1; group < NUM_GROUPS; group++) begin : g_upper
    partial_t upper_r[GROUP_LINES];

    always_ff @(posedge i_group_clk[group]) begin
      for (int line = 0; line < GROUP_LINES; line++) begin
        if (partial_load[group*GROUP_LINES+line]) begin
          upper_r[line] <= sum[group*GROUP_LINES+line];
        end
      end
    end

    for (genvar line = 0; line < GROUP_LINES; line++) begin : g_line
      assign partial_now[group*GROUP_LINES+line] = upper_r[line];
    end
  end

  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_first
    assign partial_now[line] = partial_r[line];
  end

  if (NUM_GROUPS < MAX_GROUPS) begin : g_unused_clocks
    logic unused_group_clk;
    assign unused_group_clk = ^i_group_clk[MAX_GROUPS-1:NUM_GROUPS];
  end

  // ==========================================================================
  // Group queues
  // ==========================================================================

  // Each group keeps its own queue of finished samples on its own clock.
  // All of them are pushed at channel 7 and the node takes them in group
  // order, so the heads always belong to the same sample or the next.
  logic                        group_push  [NUM_GROUPS];
  logic                        group_pop   [NUM_GROUPS];
  logic                        group_empty [NUM_GROUPS];
  logic [     QUEUE_WIDTH-1:0] group_wdata [NUM_GROUPS];
  logic [     QUEUE_WIDTH-1:0] group_rdata [NUM_GROUPS];
  logic [     QUEUE_WIDTH-1:0] queue_rdata;
  logic [     QUEUE_WIDTH-1:0] queue_wdata;
  logic                        queue_full;
  logic                        queue_empty;
  logic [LINE_GROUP_WIDTH-1:0] next_group;

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      group_wdata[group] = '0;
      group_wdata[group][QUEUE_WIDTH-1-:$bits(tag_t)] = i_tag;
      for (int line = 0; line < GROUP_LINES; line++) begin
        group_wdata[group][line*PARTIAL_WIDTH+:PARTIAL_WIDTH] = sum[group*GROUP_LINES+line];
      end
      group_push[group] = sample_end && group_on[group];
      group_pop[group]  = o_acc_valid && !i_acc_stop && next_group == LINE_GROUP_WIDTH'(group);
    end
  end

  // Group 0 keeps the two-sample queue of a four-line bank. In 8- and
  // 16-line banks two more samples wait in a spill queue on the clock of
  // group 1, so that a four-line transmit clocks no register beyond those
  // of a four-line slice. The spill holds only samples newer than those of
  // the main queue and refills it whenever it has room.
  logic                   spill_push;
  logic                   spill_pop;
  logic                   spill_full;
  logic                   spill_empty;
  logic [QUEUE_WIDTH-1:0] spill_rdata;

  if (NUM_GROUPS > 1) begin : g_spill
    /* verilator lint_off PINCONNECTEMPTY */
    gmb_sync_fifo #(
        .DEPTH(GROUP_QUEUE_DEPTH - FIRST_QUEUE_DEPTH),
        .WIDTH(QUEUE_WIDTH)
    ) u_spill (
        .i_clk  (i_group_clk[1]),
        .i_rst_n(i_rst_n),
        .i_clear(1'b0),
        .i_push (spill_push),
        .i_wdata(group_wdata[0]),
        .i_pop  (spill_pop),
        .o_rdata(spill_rdata),
        .o_full (spill_full),
        .o_empty(spill_empty),
        .o_count()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end else begin : g_no_spill
    assign spill_full  = 1'b1;
    assign spill_empty = 1'b1;
    assign spill_rdata = '0;
  end

  always_comb begin
    spill_push = wide && group_push[0] && (!spill_empty || queue_full);
    spill_pop  = !spill_empty && !queue_full;
    if (spill_pop) begin
      queue_wdata = spill_rdata;
    end else begin
      queue_wdata = group_wdata[0];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Full and empty are enough here, the count is left open
  gmb_sync_fifo #(
      .DEPTH(FIRST_QUEUE_DEPTH),
      .WIDTH(QUEUE_WIDTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (spill_pop || (group_push[0] && !spill_push)),
      .i_wdata(queue_wdata),
      .i_pop  (group_pop[0]),
      .o_rdata(queue_rdata),
      .o_full (queue_full),
      .o_empty(queue_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign group_full[0]  = wide ? spill_full : queue_full;
  assign group_empty[0] = queue_empty;
  assign group_rdata[0] = queue_rdata;

  for (genvar group = 1; group < NUM_GROUPS; group++) begin : g_queue
    /* verilator lint_off PINCONNECTEMPTY */
    gmb_sync_fifo #(
        .DEPTH(GROUP_QUEUE_DEPTH),
        .WIDTH(QUEUE_WIDTH)
    ) u_group_queue (
        .i_clk  (i_group_clk[group]),
        .i_rst_n(i_rst_n),
        .i_clear(1'b0),
        .i_push (group_push[group]),
        .i_wdata(group_wdata[group]),
        .i_pop  (group_pop[group]),
        .o_rdata(group_rdata[group]),
        .o_full (group_full[group]),
        .o_empty(group_empty[group]),
        .o_count()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // ==========================================================================
  // Group tokens
  // ==========================================================================

  logic [QUEUE_WIDTH-1:0] head;
  logic                   head_empty;

  always_comb begin
    head       = group_rdata[0];
    head_empty = group_empty[0];
    for (int group = 1; group < NUM_GROUPS; group++) begin
      if (next_group == LINE_GROUP_WIDTH'(group)) begin
        head       = group_rdata[group];
        head_empty = group_empty[group];
      end
    end
  end

  assign o_acc_valid = !head_empty;
  assign o_acc_tag   = head[QUEUE_WIDTH-1-:$bits(tag_t)];
  assign o_acc_group = next_group;

  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_partial
    assign o_acc_partial[line] = head[line*PARTIAL_WIDTH+:PARTIAL_WIDTH];
  end

  if (NUM_GROUPS > 1) begin : g_next_group
    logic [LINE_GROUP_WIDTH-1:0] next_group_r;
    logic                        take;

    assign take = o_acc_valid && !i_acc_stop;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        next_group_r <= '0;
      end else if (take) begin
        next_group_r <= (GROUP_COUNT_WIDTH'(next_group_r) + 1'b1 == groups) ? '0 : next_group_r + 1'b1;
      end
    end

    assign next_group = next_group_r;
  end else begin : g_one_group
    assign next_group = '0;
  end

  // ==========================================================================
  // Issue count
  // ==========================================================================

  logic [ISSUE_COUNT_WIDTH-1:0] issue_count_r;
  logic [ISSUE_COUNT_WIDTH-1:0] issue_count;

  always_comb begin
    issue_count = '0;
    for (int line = 0; line < MAX_LINES; line++) begin
      issue_count = issue_count +
          ISSUE_COUNT_WIDTH'(accept && group_on[line/GROUP_LINES] && i_issued[line]);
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
  logic                           all_empty;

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

  always_comb begin
    all_empty = spill_empty;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      all_empty = all_empty && group_empty[group];
    end
  end

  a_channel_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_channel == expected_channel_r);

  a_one_tag_per_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_channel != '0 |-> i_tag == sample_tag_r);

  // Sampled reset in the antecedent, as in the line engine
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_acc_valid && i_acc_stop |=> o_acc_valid && $stable(
      head
  ) && $stable(
      o_acc_group
  ));

  a_wake_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wake |-> all_empty && !i_valid);

  a_groups_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acc_valid && next_group != '0 |-> head[QUEUE_WIDTH-1-:$bits(
      tag_t
  )] == $past(
      o_acc_tag
  ));
`endif

endmodule
