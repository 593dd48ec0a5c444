// ============================================================================
// gmb_window_ctrl.sv  Trigger acceptance, window timeline and descriptors
// ============================================================================

module gmb_window_ctrl
  import gmb_pkg::*;
#(
    parameter int NUM_SLICES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Time base
    input logic                  i_tick,
    input logic [SLOT_WIDTH-1:0] i_slot,

    // Trigger
    input logic                      i_trig_valid,
    input logic [TX_INDEX_WIDTH-1:0] i_trig_tx_index,
    input logic                      i_trig_frame_start,

    // Registers
    input  logic                          i_enable,
    input  logic                          i_commit_pending,
    input  logic                          i_active_bank,
    input  logic [SAMPLE_INDEX_WIDTH-1:0] i_window_len    [2],
    output logic                          o_accept,
    output logic                          o_swap,
    output logic                          o_overrun,
    output logic                          o_recording,
    output logic [       FRAME_WIDTH-1:0] o_frame,
    output logic [    TX_INDEX_WIDTH-1:0] o_last_tx,
    output logic [                   1:0] o_bank_busy,

    // Sequencer
    output logic                                      o_deadline,
    input  logic                                      i_bind_valid,
    input  logic                                      i_bind_ready,
    input  logic                                      i_bind_reject,
    input  logic                                      i_bind_bus_error,
    input  logic              [RECORD_SLOT_WIDTH-1:0] i_bind_slot,
    input  record_t                                   i_bind_record,
    input  record_extension_t                         i_bind_extension,
    output logic                                      o_release,
    output logic              [RECORD_SLOT_WIDTH-1:0] o_release_slot,
    output logic                                      o_record_reject_event,
    output logic                                      o_record_late_event,
    output logic                                      o_record_bus_error_event,

    // Current window
    output logic                 o_window_start,
    output window_id_t           o_window_id,
    output logic          [15:0] o_period,
    output logic                 o_record_valid,
    output logic                 o_skip,
    output record_t              o_record,
    output wide_record_t         o_wide_record,
    output sample_index_t        o_length,

    // Per-window tables
    output descriptor_t                         o_desc             [NUM_RECORD_SLOTS],
    output record_t                             o_record_table     [NUM_RECORD_SLOTS],
    output wide_record_t                        o_wide_record_table[NUM_RECORD_SLOTS],
    output status_t                             o_status           [NUM_RECORD_SLOTS],
    output logic         [NUM_RECORD_SLOTS-1:0] o_status_final,

    // Status events
    input logic                        i_missing_event,
    input logic                        i_fault_event,
    input logic       [NUM_SLICES-1:0] i_tag_error_event,
    input window_id_t                  i_tag_error_window[NUM_SLICES],
    input logic                        i_abandon_event,
    input window_id_t                  i_abandon_id,

    // Corrector
    input logic       i_window_done,
    input window_id_t i_window_done_id
);

  localparam int NUM_WINDOWS = 2 ** WINDOW_ID_WIDTH;
  localparam logic [PERIOD_WIDTH-1:0] DEADLINE_PERIOD = PERIOD_WIDTH'(RECORD_DEADLINE);
  localparam logic [PERIOD_WIDTH-1:0] LAG = PERIOD_WIDTH'(READ_LAG);
  localparam logic [SAMPLE_INDEX_WIDTH-1:0] LENGTH_MASK = ~SAMPLE_INDEX_WIDTH'(SAMPLES_PER_WORD - 1);

  // ==========================================================================
  // Trigger acceptance
  // ==========================================================================

  logic                               recording_r;
  logic                               start_pending_r;
  logic                               started_r;
  logic          [  PERIOD_WIDTH-1:0] period_r;
  logic          [  PERIOD_WIDTH-1:0] end_period_r;
  logic                               held_frame_start_r;
  logic          [   FRAME_WIDTH-1:0] frame_r;
  logic          [   FRAME_WIDTH-1:0] frame_next_r;
  logic          [TX_INDEX_WIDTH-1:0] last_tx_r;
  window_id_t                         newest_id_r;
  window_id_t                         recording_id_r;
  sample_index_t                      length_r;

  logic                               end_tick;
  logic                               deadline_tick;
  logic                               accept;
  logic                               frame_start;
  logic                               swap;
  logic                               new_bank;
  window_id_t                         new_id;
  sample_index_t                      new_length;
  sample_index_t                      bank_length        [2];
  logic          [  PERIOD_WIDTH-1:0] bank_end_period    [2];
  logic          [   FRAME_WIDTH-1:0] next_frame;

  assign end_tick = started_r && i_tick && (period_r == end_period_r);
  assign deadline_tick = started_r && i_tick && (period_r == DEADLINE_PERIOD);
  assign accept = i_trig_valid && i_enable && (!recording_r || end_tick);
  assign frame_start = i_trig_frame_start || held_frame_start_r;
  assign swap = accept && frame_start && i_commit_pending;
  assign new_bank = i_active_bank ^ swap;
  assign new_id = newest_id_r + 1'b1;

  // The trigger port only selects among values formed from registers, so
  // no adder sits behind it.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_length[b]     = i_window_len[b] & LENGTH_MASK;
      bank_end_period[b] = PERIOD_WIDTH'(bank_length[b]) + LAG;
    end
  end

  assign new_length = bank_length[new_bank];
  assign next_frame = frame_start ? frame_next_r : frame_r;

  // One more than the frame number, a cycle behind it. The frame changes
  // only at an accepted trigger and the next one comes a window later, so
  // the sum is ready, and the frame-start port selects between two
  // registers rather than driving an incrementer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_next_r <= '0;
    end else begin
      frame_next_r <= frame_r + 1'b1;
    end
  end

  assign o_accept = accept;
  assign o_swap = swap;
  assign o_overrun = i_trig_valid && i_enable && recording_r && !end_tick;
  assign o_recording = recording_r && !end_tick;
  assign o_frame = frame_r;
  assign o_last_tx = last_tx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_frame_start_r <= 1'b0;
      frame_r            <= '1;
      last_tx_r          <= '0;
      newest_id_r        <= '1;
      length_r           <= '0;
      end_period_r       <= '0;
    end else if (accept) begin
      held_frame_start_r <= 1'b0;
      frame_r            <= next_frame;
      last_tx_r          <= i_trig_tx_index;
      newest_id_r        <= new_id;
      length_r           <= new_length;
      end_period_r       <= bank_end_period[new_bank];
    end else if (o_overrun && i_trig_frame_start) begin
      held_frame_start_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Timeline
  // ==========================================================================

  // The period index moves in slot 8, so it already reads p in the tick
  // cycle that starts period p.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recording_r     <= 1'b0;
      start_pending_r <= 1'b0;
      started_r       <= 1'b0;
      period_r        <= '0;
      recording_id_r  <= '0;
    end else begin
      if (accept) begin
        recording_r     <= 1'b1;
        start_pending_r <= 1'b1;
        period_r        <= '0;
      end else if (end_tick) begin
        recording_r <= 1'b0;
      end

      if (start_pending_r && i_tick) begin
        start_pending_r <= 1'b0;
        started_r       <= 1'b1;
        recording_id_r  <= newest_id_r;
      end else if (end_tick) begin
        started_r <= 1'b0;
      end

      if (started_r && !accept && i_slot == SLOT_WIDTH'(CYCLES_PER_PERIOD - 1)) begin
        period_r <= period_r + 1'b1;
      end
    end
  end

  assign o_window_start = start_pending_r && i_tick;
  assign o_window_id = newest_id_r;
  assign o_period = period_r;
  assign o_length = length_r;
  assign o_deadline = deadline_tick;

  // ==========================================================================
  // Record deadline
  // ==========================================================================

  logic              record_valid_r;
  logic              skip_r;
  record_t           record_r;
  record_extension_t extension_r;
  logic              reject_event_r;
  logic              late_event_r;
  logic              bus_error_event_r;
  logic              armed;

  assign armed = i_bind_valid && i_bind_ready && !i_bind_reject && !i_bind_bus_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_valid_r    <= 1'b0;
      skip_r            <= 1'b1;
      reject_event_r    <= 1'b0;
      late_event_r      <= 1'b0;
      bus_error_event_r <= 1'b0;
    end else begin
      record_valid_r    <= deadline_tick;
      reject_event_r    <= deadline_tick && i_bind_valid && i_bind_ready && i_bind_reject;
      late_event_r      <= deadline_tick && !(i_bind_valid && i_bind_ready);
      bus_error_event_r <= deadline_tick && i_bind_valid && i_bind_ready && i_bind_bus_error;
      if (deadline_tick) begin
        skip_r <= !armed;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (deadline_tick) begin
      record_r    <= i_bind_record;
      extension_r <= i_bind_extension;
    end
  end

  assign o_record_valid = record_valid_r;
  assign o_skip = skip_r;
  assign o_record = record_r;
  assign o_wide_record = extend_record(record_r, extension_r);
  assign o_record_reject_event = reject_event_r;
  assign o_record_late_event = late_event_r;
  assign o_record_bus_error_event = bus_error_event_r;

  // ==========================================================================
  // Descriptors, records and status per window
  // ==========================================================================

  descriptor_t                         desc_r      [NUM_WINDOWS];
  record_t                             records_r   [NUM_WINDOWS];
  record_extension_t                   extensions_r[NUM_WINDOWS];
  status_t                             status_r    [NUM_WINDOWS];
  logic              [NUM_WINDOWS-1:0] in_flight_r;
  logic              [NUM_WINDOWS-1:0] done_seen_r;
  logic              [NUM_WINDOWS-1:0] final_r;

  // Window faults and missing beats belong to the window that records, an
  // abandonment to the window that it names
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        desc_r[w]   <= '0;
        status_r[w] <= '0;
      end
    end else begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (i_window_done && i_window_done_id == window_id_t'(w)) begin
          in_flight_r[w] <= 1'b0;
        end

        for (int k = 0; k < NUM_SLICES; k++) begin
          if (i_tag_error_event[k] && i_tag_error_window[k] == window_id_t'(w)) begin
            status_r[w][ST_TAG_ERROR] <= 1'b1;
          end
        end

        if (recording_id_r == window_id_t'(w) && recording_r) begin
          if (i_missing_event) begin
            status_r[w][ST_MISSING_SAMPLE] <= 1'b1;
          end
          if (i_fault_event) begin
            status_r[w][ST_WINDOW_FAULT] <= 1'b1;
          end
        end

        if (i_abandon_event && i_abandon_id == window_id_t'(w)) begin
          status_r[w][ST_WINDOW_FAULT] <= 1'b1;
        end
      end

      if (deadline_tick) begin
        desc_r[recording_id_r].slot <= i_bind_slot;
        desc_r[recording_id_r].skip <= !armed;
        if (!armed) begin
          in_flight_r[recording_id_r] <= 1'b0;
        end
      end

      if (accept) begin
        in_flight_r[new_id]     <= 1'b1;
        status_r[new_id]        <= '0;
        desc_r[new_id].slot     <= '0;
        desc_r[new_id].bank     <= new_bank;
        desc_r[new_id].frame    <= next_frame;
        desc_r[new_id].tx_index <= i_trig_tx_index;
        desc_r[new_id].length   <= new_length;
        desc_r[new_id].skip     <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (deadline_tick && armed) begin
      records_r[recording_id_r]    <= i_bind_record;
      extensions_r[recording_id_r] <= i_bind_extension;
    end
  end

  // Final status
  // A window's status is final once its last token has left the corrector
  // and it records no more. It then holds until the identifier is reused,
  // so the DMA takes it from here and never sees a newer window's status.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_seen_r <= '0;
      final_r     <= '0;
    end else begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (accept && new_id == window_id_t'(w)) begin
          done_seen_r[w] <= 1'b0;
          final_r[w]     <= 1'b0;
        end else begin
          if (i_window_done && i_window_done_id == window_id_t'(w)) begin
            done_seen_r[w] <= 1'b1;
          end
          if (done_seen_r[w] && !(recording_r && newest_id_r == window_id_t'(w))) begin
            final_r[w] <= 1'b1;
          end
        end
      end
    end
  end

  assign o_status_final = final_r;

  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      o_desc[w] = desc_r[w];
      o_record_table[w] = records_r[w];
      o_wide_record_table[w] = extend_record(records_r[w], extensions_r[w]);
      o_status[w] = status_r[w];
    end
  end

  // Bank lock
  always_comb begin
    o_bank_busy = '0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (in_flight_r[w]) begin
        o_bank_busy[desc_r[w].bank] = 1'b1;
      end
    end
  end

  // Slot release
  logic                         release_r;
  logic [RECORD_SLOT_WIDTH-1:0] release_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r      <= 1'b0;
      release_slot_r <= '0;
    end else begin
      release_r <= i_window_done && in_flight_r[i_window_done_id];
      if (i_window_done) begin
        release_slot_r <= desc_r[i_window_done_id].slot;
      end
    end
  end

  assign o_release = release_r;
  assign o_release_slot = release_slot_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_trigger_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_trig_valid));

  a_window_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !in_flight_r[new_id]);

  a_frame_next_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> frame_next_r == frame_r + 1'b1);

  a_done_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_window_done |-> in_flight_r[i_window_done_id] || desc_r[i_window_done_id].skip);

  a_start_needs_recording :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_window_start |-> recording_r);

  a_deadline_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_tick |-> !start_pending_r);

  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_final
    a_final_after_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !final_r[w] ##1 final_r[w] |-> $past(
        done_seen_r[w]
    ) && !$past(
        recording_r && newest_id_r == window_id_t'(w)
    ));
  end

  a_overrun_not_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_overrun && accept));

  a_abandon_before_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abandon_event |-> !final_r[i_abandon_id]);
`endif

endmodule
