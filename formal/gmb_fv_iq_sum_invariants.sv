// ============================================================================
// gmb_fv_iq_sum_invariants.sv  Watched-term invariants of the IQ sum proof
// ============================================================================

// These tie the free choices of the proof harness to the record and slot
// references of the simulation checker, so they exist only in the proof.
module gmb_fv_iq_sum_invariants
  import gmb_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    // Harness records
    input logic          [   LINE_RECORDS-1:0] i_open,
    input logic          [   LINE_RECORDS-1:0] i_held,
    input logic          [   LINE_RECORDS-1:0] i_decim,
    input sample_index_t                       i_next           [LINE_RECORDS],
    input sample_index_t                       i_length         [LINE_RECORDS],
    input sample_index_t                       i_emitted        [LINE_RECORDS],
    // Watched sample
    input logic                                i_watch_used,
    input logic                                i_watch_active,
    input logic          [IQ_RECORD_WIDTH-1:0] i_watch_record,
    input logic                                i_watch_decim,
    input sample_index_t                       i_watch_length,
    input sample_index_t                       i_watch_sample,
    input logic signed   [  IQ_TERM_WIDTH-1:0] i_watch_term,
    input logic          [     IQ_LATENCY-3:0] i_watched,
    input logic          [    IQ_MAX_PUSH-1:0] i_watched_entry,
    input logic                                i_exit_last,
    // Checker records, stage tokens and reference slots
    input logic          [   LINE_RECORDS-1:0] i_check_open,
    input logic          [   LINE_RECORDS-1:0] i_check_iq,
    input logic          [   LINE_RECORDS-1:0] i_check_dropped,
    input logic          [   LINE_RECORDS-1:0] i_check_busy,
    input logic          [ IQ_DECIM_WIDTH-1:0] i_check_decim    [LINE_RECORDS],
    input sample_index_t                       i_check_length   [LINE_RECORDS],
    input sample_index_t                       i_check_next     [LINE_RECORDS],
    input logic signed   [SAMPLE_INDEX_WIDTH+5:0] i_check_low   [LINE_RECORDS],
    input logic signed   [SAMPLE_INDEX_WIDTH+5:0] i_check_ahead [LINE_RECORDS] [IQ_LATENCY+1],
    input logic          [ IQ_BRANCH_TAPS-1:0] i_check_held     [LINE_RECORDS],
    input logic signed   [   IQ_ACC_WIDTH-1:0] i_check_slot_i   [LINE_RECORDS] [IQ_BRANCH_TAPS],
    input logic signed   [   IQ_ACC_WIDTH-1:0] i_check_slot_q   [LINE_RECORDS] [IQ_BRANCH_TAPS],
    input logic          [     IQ_LATENCY-1:0] i_check_valid,
    input logic          [IQ_RECORD_WIDTH-1:0] i_check_record   [IQ_LATENCY],
    input sample_index_t                       i_check_sample   [IQ_LATENCY]
);

  localparam int TAPS = IQ_BRANCH_TAPS;
  localparam logic signed [IQ_ACC_WIDTH-1:0] ROUND_BIAS = IQ_ACC_WIDTH'(1 << (IQ_OUT_SHIFT - 1));

  typedef logic [IQ_RECORD_WIDTH-1:0] record_t;
  typedef logic signed [SAMPLE_INDEX_WIDTH+5:0] index_t;

  localparam index_t ZERO = '0;
  localparam index_t ONE = index_t'(1);
  localparam index_t LEAD = index_t'(IQ_LEAD);
  localparam index_t SLOT_MASK = index_t'(TAPS - 1);

  // ==========================================================================
  // Records
  // ==========================================================================

  for (genvar record = 0; record < LINE_RECORDS; record++) begin : g_record
    logic [IQ_DECIM_WIDTH-1:0] decim;
    index_t                    length;
    index_t                    exited;
    index_t                    ended;
    logic                      watched;

    assign decim   = i_check_decim[record];
    assign length  = index_t'(i_check_length[record]);
    assign exited  = index_t'(i_check_next[record]) - i_check_ahead[record][IQ_LATENCY];
    assign watched = i_watch_active && i_watch_record == record_t'(record) && i_watch_sample < i_watch_length;

    // Outputs whose last sample has left stage 8
    always_comb begin
      ended = exited >= length ? length >>> decim : ((exited - ONE - (LEAD <<< decim)) >>> decim) + ONE;
      if (ended < ZERO) begin
        ended = ZERO;
      end
    end

    inv_iq_harness_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_held[record] == i_check_busy[record] && i_open[record] == i_check_open[record] &&
        (!i_check_busy[record] || (!i_check_dropped[record] && i_next[record] == i_check_next[record] &&
        i_length[record] == i_check_length[record] && i_check_decim[record] == IQ_DECIM_WIDTH'(i_decim[record]) &&
        (i_length[record] == SAMPLE_INDEX_WIDTH'(IQ_BRANCH_TAPS << decim) ||
        i_length[record] == SAMPLE_INDEX_WIDTH'((IQ_BRANCH_TAPS + 1) << decim)))));

    inv_iq_harness_emitted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_check_busy[record] || !i_check_iq[record] || exited < ONE || index_t'(i_emitted[record]) == ended);

    for (genvar slot = 0; slot < TAPS; slot++) begin : g_slot
      index_t sample;
      index_t first_output;
      index_t index;
      index_t span_first;
      index_t span_last;
      logic   in_slot;

      assign sample       = index_t'(i_watch_sample);
      assign first_output = ((i_check_low[record] - ONE + (ONE <<< decim) - ONE) >>> decim) - LEAD;
      assign index        = first_output + ((index_t'(slot) - first_output) & SLOT_MASK);
      assign span_first   = ((index - LEAD) <<< decim) + ONE;
      assign span_last    = (index + LEAD) <<< decim;
      assign in_slot = watched && sample >= span_first && sample <= span_last && sample < i_check_low[record];

      inv_iq_slot_watched :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !i_check_held[record][slot] ||
          (i_check_slot_i[record][slot] == ROUND_BIAS + (in_slot ? IQ_ACC_WIDTH'(i_watch_term) : '0) &&
          i_check_slot_q[record][slot] == ROUND_BIAS - (in_slot ? IQ_ACC_WIDTH'(i_watch_term) : '0)));
    end
  end

  // ==========================================================================
  // Watched sample
  // ==========================================================================

  inv_iq_watch_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_watch_active || (i_watch_used && i_check_busy[i_watch_record] && i_check_iq[i_watch_record] &&
      i_watch_decim == i_decim[i_watch_record] && i_watch_length == i_length[i_watch_record]));

  for (genvar stage = 0; stage < IQ_LATENCY - 2; stage++) begin : g_watched
    inv_iq_watched_stage :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_check_valid[stage] || i_watched[stage] == (i_watch_active && i_check_record[stage] == i_watch_record &&
        i_check_sample[stage] == i_watch_sample));
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  // Record numbers that have been released once
  logic [LINE_RECORDS-1:0] held_r;
  logic [LINE_RECORDS-1:0] released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r     <= '0;
      released_r <= '0;
    end else begin
      held_r     <= i_held;
      released_r <= released_r | (held_r & ~i_held);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      c_watched_reopened : cover (|i_watched_entry && released_r[i_watch_record]);
      c_watched_longest : cover (|i_watched_entry && i_exit_last && i_watch_decim &&
                                 i_watch_length == SAMPLE_INDEX_WIDTH'((IQ_BRANCH_TAPS + 1) << 1));
    end
  end

endmodule

// The IQ sum harness
bind gmb_fv_iq_sum gmb_fv_iq_sum_invariants u_invariants (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n),
    .i_open         (open_r),
    .i_held         (held_r),
    .i_decim        (decim_r),
    .i_next         (next_r),
    .i_length       (length_r),
    .i_emitted      (emitted_r),
    .i_watch_used   (watch_used_r),
    .i_watch_active (watch_active_r),
    .i_watch_record (watch_record_r),
    .i_watch_decim  (watch_decim_r),
    .i_watch_length (watch_length_r),
    .i_watch_sample (watch_sample),
    .i_watch_term   (watch_term),
    .i_watched      (watched_r),
    .i_watched_entry(watched_entry),
    .i_exit_last    (exit_token.last),
    .i_check_open   (dut.u_fv_bind_iq.open_r),
    .i_check_iq     (dut.u_fv_bind_iq.iq_r),
    .i_check_dropped(dut.u_fv_bind_iq.dropped_r),
    .i_check_busy   (dut.u_fv_bind_iq.busy),
    .i_check_decim  (dut.u_fv_bind_iq.decim_r),
    .i_check_length (dut.u_fv_bind_iq.length_r),
    .i_check_next   (dut.u_fv_bind_iq.next_r),
    .i_check_low    (dut.u_fv_bind_iq.low_count),
    .i_check_ahead  (dut.u_fv_bind_iq.ahead),
    .i_check_held   (dut.u_fv_bind_iq.held_slot),
    .i_check_slot_i (dut.u_fv_bind_iq.slot_i_r),
    .i_check_slot_q (dut.u_fv_bind_iq.slot_q_r),
    .i_check_valid  (dut.u_fv_bind_iq.stage_valid),
    .i_check_record (dut.u_fv_bind_iq.stage_record),
    .i_check_sample (dut.u_fv_bind_iq.stage_sample)
);
