// ============================================================================
// gmb_ingress_front.sv  Period tick, stream capture and beat checks
// ============================================================================

module gmb_ingress_front
  import gmb_pkg::*;
#(
    parameter  int NUM_STREAMS = 8,
    localparam int COUNT_WIDTH = 4
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // AFE streams
    input  logic                      i_afe_tvalid   [NUM_STREAMS],
    input  logic [AFE_DATA_WIDTH-1:0] i_afe_tdata    [NUM_STREAMS],
    output logic                      o_afe_tready   [NUM_STREAMS],
    // Control
    input  logic                      i_enable,
    input  logic                      i_recording,
    // Time base
    output logic                      o_tick,
    output logic [    SLOT_WIDTH-1:0] o_slot,
    output logic                      o_tick_locked,
    // Captured beats
    output logic                      o_beat_valid,
    output logic [AFE_DATA_WIDTH-1:0] o_beat         [NUM_STREAMS],
    output logic                      o_missing      [NUM_STREAMS],
    // Stream errors
    output logic                      o_missing_event[NUM_STREAMS],
    output logic [   COUNT_WIDTH-1:0] o_extra_count  [NUM_STREAMS]
);

  localparam int HISTORY_CYCLES = TICK_SKEW;
  localparam logic [SLOT_WIDTH-1:0] LAST_SLOT = SLOT_WIDTH'(CYCLES_PER_PERIOD - 1);
  localparam logic [SLOT_WIDTH-1:0] ALIGN_SLOT = SLOT_WIDTH'(CYCLES_PER_PERIOD - TICK_LEAD + 1);
  localparam logic [COUNT_WIDTH-1:0] COUNT_MAX = '1;

  // ==========================================================================
  // Tick alignment
  // ==========================================================================

  logic [SLOT_WIDTH-1:0] slot_r;
  logic [SLOT_WIDTH-1:0] slot_nxt;
  logic                  enable_r;
  logic                  locked_r;
  logic                  locked_nxt;
  logic                  enable_rise;
  logic                  capture_enable;
  logic                  any_beat;
  logic                  realign;
  logic                  tick;

  always_comb begin
    any_beat = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      any_beat = any_beat || i_afe_tvalid[s];
    end
  end

  assign enable_rise = i_enable && !enable_r;
  assign capture_enable = i_enable || i_recording;
  assign realign = (!locked_r || enable_rise) && any_beat && !i_recording;
  assign tick = (slot_r == '0);

  // A realigned slot counter reaches slot 0 exactly TICK_LEAD cycles after
  // the arrival cycle.
  always_comb begin
    if (realign) begin
      slot_nxt = ALIGN_SLOT;
    end else if (slot_r == LAST_SLOT) begin
      slot_nxt = '0;
    end else begin
      slot_nxt = slot_r + 1'b1;
    end

    if (realign) begin
      locked_nxt = 1'b1;
    end else if (enable_rise) begin
      locked_nxt = 1'b0;
    end else begin
      locked_nxt = locked_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r   <= '0;
      enable_r <= 1'b0;
      locked_r <= 1'b0;
    end else begin
      slot_r   <= slot_nxt;
      enable_r <= i_enable;
      locked_r <= locked_nxt;
    end
  end

  assign o_tick = tick;
  assign o_slot = slot_r;
  assign o_tick_locked = locked_r;

  // ==========================================================================
  // Per-stream capture
  // ==========================================================================

  // A tick in the cycle of a realignment starts a short period, so its
  // beat is not passed on.
  logic beat_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= tick && !realign;
    end
  end

  assign o_beat_valid = beat_valid_r;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    logic [AFE_DATA_WIDTH-1:0] hold_r;
    logic [   COUNT_WIDTH-1:0] count_r;
    logic [   COUNT_WIDTH-1:0] count_nxt;
    logic [HISTORY_CYCLES-1:0] history_r;
    logic [   COUNT_WIDTH-1:0] history_base;
    logic [   COUNT_WIDTH-1:0] history_count;
    logic [   COUNT_WIDTH-1:0] count_step;
    logic                      arrival;
    logic [AFE_DATA_WIDTH-1:0] beat_r;
    logic                      missing_r;
    logic                      missing_event_r;
    logic [   COUNT_WIDTH-1:0] extra_r;

    assign arrival = i_afe_tvalid[s];
    assign o_afe_tready[s] = i_rst_n;

    // Sums are formed from registers and the arrival only selects, so no
    // adder sits behind the stream port.
    always_comb begin
      history_base = '0;
      for (int i = 0; i < HISTORY_CYCLES; i++) begin
        history_base = history_base + COUNT_WIDTH'(history_r[i]);
      end
    end

    assign history_count = arrival ? history_base + 1'b1 : history_base;
    assign count_step = (count_r != COUNT_MAX) ? count_r + 1'b1 : count_r;

    // A realignment restarts the count with the beats of the last
    // TICK_SKEW cycles, which fall inside the new capture window.
    always_comb begin
      if (realign) begin
        count_nxt = history_count;
      end else if (tick) begin
        count_nxt = COUNT_WIDTH'(arrival);
      end else if (arrival) begin
        count_nxt = count_step;
      end else begin
        count_nxt = count_r;
      end
    end

    // The beat that a trigger makes sample 0 can arrive before the trigger
    // is accepted, so the count and the hold register also load while the
    // block is enabled and idle. A frozen count is replaced at the first
    // tick or realignment after the block is enabled again.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r   <= '0;
        history_r <= '0;
      end else begin
        if (capture_enable) begin
          count_r <= count_nxt;
        end
        history_r <= {history_r[HISTORY_CYCLES-2:0], arrival};
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rst_n && arrival && capture_enable) begin
        hold_r <= i_afe_tdata[s];
      end
    end

    // Capture at the tick
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        missing_r       <= 1'b0;
        missing_event_r <= 1'b0;
        extra_r         <= '0;
      end else if (tick) begin
        missing_r       <= (count_r == '0);
        missing_event_r <= (count_r == '0) && i_recording;
        extra_r         <= (i_recording && count_r > 1) ? count_r - 1'b1 : '0;
      end else begin
        missing_event_r <= 1'b0;
        extra_r         <= '0;
      end
    end

    // Beat data is loaded only for recording ticks
    always_ff @(posedge i_clk) begin
      if (i_rst_n && tick && i_recording) begin
        beat_r <= (count_r == '0) ? '0 : hold_r;
      end
    end

    assign o_beat[s] = beat_r;
    assign o_missing[s] = missing_r;
    assign o_missing_event[s] = missing_event_r;
    assign o_extra_count[s] = extra_r;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_r <= LAST_SLOT);

  a_tick_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_r == LAST_SLOT && !realign |=> slot_r == '0);

  a_beat_in_slot_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_valid |-> slot_r == 1);

  a_realign_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) realign |-> !i_recording);

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_checks
    a_event_with_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_missing_event[s] |-> o_beat_valid && o_missing[s]);

    a_extra_with_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_extra_count[s] != '0 |-> o_beat_valid && !o_missing[s]);
  end
`endif

endmodule
