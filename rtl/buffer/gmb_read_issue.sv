// ============================================================================
// gmb_read_issue.sv  Issue metadata and backlog of the read scheduler
// ============================================================================

module gmb_read_issue
  import gmb_pkg::*;
#(
    parameter  int MAX_LINES     = NUM_LINES,
    localparam int CHANNEL_WIDTH = $clog2(CHANNELS_PER_SLICE)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [SLOT_WIDTH-1:0] i_slot,
    input logic                  i_abandon,

    // Accepted delay request
    input logic                        i_accept,
    input logic                        i_weighted,
    input logic    [CHANNEL_WIDTH-1:0] i_channel,
    input tag_t                        i_tag,
    input phase_t                      i_phase   [MAX_LINES],
    input weight_t                     i_weight,

    // Tap offsets and fault of each channel sample
    input logic                        i_meta_valid,
    input logic [   CHANNEL_WIDTH-1:0] i_meta_channel,
    input logic                        i_meta_fault,
    input logic [TAP_OFFSET_WIDTH-1:0] i_meta_tap_offset[MAX_LINES],

    // Issue into the engine stage, one cycle before the channel slot
    output logic                           o_issue_valid,
    input  logic                           i_issue_stop,
    output logic    [   CHANNEL_WIDTH-1:0] o_issue_channel,
    output tag_t                           o_issue_tag,
    output logic    [TAP_OFFSET_WIDTH-1:0] o_issue_tap_offset[MAX_LINES],
    output phase_t                         o_issue_phase     [MAX_LINES],
    output weight_t                        o_issue_weight,
    output logic                           o_issue_fault,

    // Error event
    output logic o_fault_event
);

  localparam int BACKLOG_DEPTH = 8;
  localparam logic [SLOT_WIDTH-1:0] LAST_SLOT = SLOT_WIDTH'(CYCLES_PER_PERIOD - 1);
  localparam logic [SLOT_WIDTH-1:0] LAST_READ_SLOT = SLOT_WIDTH'(CHANNELS_PER_SLICE - 1);

  typedef logic [TAP_OFFSET_WIDTH-1:0] tap_offset_t;

  // ==========================================================================
  // Request fields
  // ==========================================================================

  // Kept per channel until the issue metadata is formed
  tag_t    request_tag_r   [CHANNELS_PER_SLICE];
  phase_t  request_phase_r [CHANNELS_PER_SLICE] [MAX_LINES];
  weight_t request_weight_r[CHANNELS_PER_SLICE];

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      request_tag_r[i_channel]    <= i_tag;
      request_weight_r[i_channel] <= i_weight;
      if (i_weighted) begin
        request_phase_r[i_channel] <= i_phase;
      end
    end
  end

  // ==========================================================================
  // Issue metadata
  // ==========================================================================

  // Issue metadata per channel, armed until the channel's issue slot
  tag_t                            meta_tag_r       [CHANNELS_PER_SLICE];
  weight_t                         meta_weight_r    [CHANNELS_PER_SLICE];
  logic                            meta_fault_r     [CHANNELS_PER_SLICE];
  phase_t                          meta_phase_r     [CHANNELS_PER_SLICE] [MAX_LINES];
  tap_offset_t                     meta_tap_offset_r[CHANNELS_PER_SLICE] [MAX_LINES];
  logic                            armed_r          [CHANNELS_PER_SLICE];
  logic        [CHANNEL_WIDTH-1:0] issue_channel;
  logic                            issue_slot;

  always_comb begin
    issue_slot = (i_slot != LAST_READ_SLOT);
    issue_channel = (i_slot == LAST_SLOT) ? '0 : CHANNEL_WIDTH'(i_slot + 1'b1);
  end

  for (genvar c = 0; c < CHANNELS_PER_SLICE; c++) begin : g_meta
    logic write;

    assign write = i_meta_valid && i_meta_channel == CHANNEL_WIDTH'(c);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        armed_r[c] <= 1'b0;
      end else if (write) begin
        armed_r[c] <= 1'b1;
      end else if (issue_slot && issue_channel == CHANNEL_WIDTH'(c)) begin
        armed_r[c] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (write) begin
        meta_tag_r[c]    <= request_tag_r[c];
        meta_weight_r[c] <= request_weight_r[c];
        meta_fault_r[c]  <= i_meta_fault;
        if (request_weight_r[c] != '0) begin
          meta_phase_r[c]      <= request_phase_r[c];
          meta_tap_offset_r[c] <= i_meta_tap_offset;
        end
      end
    end
  end

  // ==========================================================================
  // Issue backlog
  // ==========================================================================

  // A due issue that meets a held engine stage waits in the backlog and
  // leaves late, so it is a fault when weighted. A due issue that finds the
  // backlog full is lost and is a fault of its own.
  typedef struct packed {
    logic [CHANNEL_WIDTH-1:0]    channel;
    tag_t                        tag;
    tap_offset_t [MAX_LINES-1:0] tap_offset;
    phase_t [MAX_LINES-1:0]      phase;
    weight_t                     weight;
    logic                        fault;
  } issue_t;

  localparam int ISSUE_WIDTH = $bits(issue_t);
  localparam int BACKLOG_COUNT_WIDTH = $clog2(BACKLOG_DEPTH + 1);

  issue_t                           due_issue;
  issue_t                           backlog_head;
  issue_t                           lost_issue;
  issue_t                           next_issue;
  logic                             issue_due;
  logic                             direct;
  logic                             backlog_push;
  logic                             backlog_pop;
  logic                             backlog_full;
  logic                             backlog_empty;
  logic                             lose;
  logic                             lost_pending;
  logic                             lost_pop;
  logic                             next_fault;
  logic   [BACKLOG_COUNT_WIDTH-1:0] backlog_count;

  always_comb begin
    due_issue.channel = issue_channel;
    due_issue.tag     = meta_tag_r[issue_channel];
    due_issue.weight  = meta_weight_r[issue_channel];
    due_issue.fault   = meta_fault_r[issue_channel];
    for (int l = 0; l < MAX_LINES; l++) begin
      due_issue.tap_offset[l] = meta_tap_offset_r[issue_channel][l];
      due_issue.phase[l]      = meta_phase_r[issue_channel][l];
    end
  end

  // Once an issue is lost, every later one is lost too until the lost ones
  // have left, so that they keep their place behind the backlog.
  assign issue_due    = issue_slot && armed_r[issue_channel];
  assign direct       = issue_due && backlog_empty && !lost_pending && !i_issue_stop;
  assign backlog_push = issue_due && !direct && !backlog_full && !lost_pending;
  assign lose         = issue_due && !direct && !backlog_push;
  assign backlog_pop  = !backlog_empty && !i_issue_stop;
  assign lost_pop     = backlog_empty && lost_pending && !i_issue_stop;

  // An abandoned window leaves nothing behind in the slice
  gmb_sync_fifo #(
      .DEPTH(BACKLOG_DEPTH),
      .WIDTH(ISSUE_WIDTH)
  ) u_backlog (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_abandon),
      .i_push (backlog_push),
      .i_wdata(due_issue),
      .i_pop  (backlog_pop),
      .o_rdata(backlog_head),
      .o_full (backlog_full),
      .o_empty(backlog_empty),
      .o_count(backlog_count)
  );

  // ==========================================================================
  // Lost issues
  // ==========================================================================

  // Lost issues form one run of consecutive channel samples of one window,
  // kept as the oldest not yet handed on and the newest. Each leaves with
  // weight zero, so the accumulator still closes every sample. A window is
  // abandoned before the next one issues, so a second run never opens.
  typedef struct packed {
    logic                     valid;
    window_id_t               window;
    sample_index_t sample;
    logic [CHANNEL_WIDTH-1:0] channel;
    sample_index_t            newest_sample;
    logic [CHANNEL_WIDTH-1:0] newest_channel;
    logic                     newest_last;
  } lost_run_t;

  lost_run_t lost_r;
  lost_run_t lost_nxt;
  logic      run_end;

  assign lost_pending = lost_r.valid;
  assign run_end = lost_r.sample == lost_r.newest_sample && lost_r.channel == lost_r.newest_channel;

  always_comb begin
    lost_nxt = lost_r;

    // Oldest handed on
    if (lost_pop) begin
      {lost_nxt.sample, lost_nxt.channel} = {lost_r.sample, lost_r.channel} + 1'b1;
      lost_nxt.valid = !run_end;
    end

    // Run extended or opened
    if (lose) begin
      lost_nxt.valid          = 1'b1;
      lost_nxt.newest_sample  = due_issue.tag.sample;
      lost_nxt.newest_channel = due_issue.channel;
      lost_nxt.newest_last    = due_issue.tag.last;
      if (!lost_r.valid) begin
        lost_nxt.window  = due_issue.tag.window;
        lost_nxt.sample  = due_issue.tag.sample;
        lost_nxt.channel = due_issue.channel;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abandon) begin
      lost_r.valid <= 1'b0;
    end else if (lost_nxt.valid) begin
      lost_r <= lost_nxt;
    end else begin
      lost_r.valid <= 1'b0;
    end
  end

  // Every channel of the newest sample carries its last flag
  always_comb begin
    lost_issue            = '0;
    lost_issue.channel    = lost_r.channel;
    lost_issue.tag.window = lost_r.window;
    lost_issue.tag.sample = lost_r.sample;
    lost_issue.tag.last   = lost_r.newest_last && lost_r.sample == lost_r.newest_sample;
    lost_issue.fault      = 1'b1;
  end

  // ==========================================================================
  // Issue and fault event
  // ==========================================================================

  always_comb begin
    if (backlog_pop) begin
      next_issue = backlog_head;
    end else if (lost_pop) begin
      next_issue = lost_issue;
    end else begin
      next_issue = due_issue;
    end
  end

  assign next_fault = next_issue.fault || (backlog_pop && next_issue.weight != '0);

  // Faults of the backlog are counted when the issue is due, so at most one
  // event falls in a cycle and it belongs to the recording window.
  logic fault_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abandon) begin
      fault_event_r <= 1'b0;
    end else begin
      fault_event_r <= (direct && due_issue.fault) || lose ||
          (backlog_push && (due_issue.fault || due_issue.weight != '0));
    end
  end

  assign o_issue_valid = direct || backlog_pop || lost_pop;
  assign o_issue_channel = next_issue.channel;
  assign o_issue_tag = next_issue.tag;
  assign o_issue_weight = next_issue.weight;
  assign o_issue_fault = next_fault;
  assign o_fault_event = fault_event_r;

  for (genvar l = 0; l < MAX_LINES; l++) begin : g_issue_line
    assign o_issue_tap_offset[l] = next_issue.tap_offset[l];
    assign o_issue_phase[l]      = next_issue.phase[l];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_issue_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_stop |-> !o_issue_valid);

  c_backlog_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) backlog_push);

  c_backlog_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lose && !lost_pending);

  a_lost_one_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lose && lost_pending |-> due_issue.tag.window == lost_r.window);

  a_lost_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lose && lost_pending |->
      {due_issue.tag.sample, due_issue.channel} == {lost_r.newest_sample, lost_r.newest_channel} + 1'b1);

  a_abandon_between_issues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abandon |-> !issue_due);

  a_backlog_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      backlog_count <= BACKLOG_COUNT_WIDTH'(BACKLOG_DEPTH));

  a_metadata_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meta_valid |-> !armed_r[i_meta_channel] ||
      (issue_slot && issue_channel == i_meta_channel));
`endif

endmodule
