// ============================================================================
// gmb_regs_events.sv  Event counters, interrupt causes and sticky errors
// ============================================================================

module gmb_regs_events
  import gmb_pkg::*;
  import gmb_regs_pkg::*;
#(
    parameter  int NUM_STREAMS  = 4,
    localparam int NUM_SLICES   = NUM_STREAMS * SLICES_PER_STREAM,
    localparam int NUM_COUNTERS = 11 + 2 * NUM_STREAMS,
    localparam int ISSUE_WIDTH  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Events
    input logic                          i_accept,
    input logic                          i_overrun,
    input logic                          i_record_reject_event,
    input logic                          i_record_late_event,
    input logic                          i_record_bus_error_event,
    input logic [       NUM_STREAMS-1:0] i_missing_event,
    input logic [                   3:0] i_extra_count           [NUM_STREAMS],
    input logic [        NUM_SLICES-1:0] i_fault_event,
    input logic [        NUM_SLICES-1:0] i_tag_error_event,
    input logic [       ISSUE_WIDTH-1:0] i_issue_increment,
    input logic [REGS_IQ_STEP_WIDTH-1:0] i_iq_ops_increment,
    input logic [REGS_IQ_STEP_WIDTH-1:0] i_iq_sat_increment,
    input logic [  LOST_COUNT_WIDTH-1:0] i_lost_comp_count,
    input logic                          i_record_done,
    input logic                          i_line_drop_event,
    input logic                          i_bus_error_event,

    // Moderation settings
    input logic [15:0] i_mod_count,
    input logic [23:0] i_mod_holdoff,

    // Clearing writes and reads, decoded by the register port
    input logic [ CAUSE_COUNT-1:0] i_irq_clear,
    input logic [STICKY_COUNT-1:0] i_sticky_clear,
    input logic [NUM_COUNTERS-1:0] i_counter_clear,
    input logic                    i_issued_clear,
    input logic                    i_issued_latch,
    input logic                    i_iq_ops_clear,
    input logic                    i_iq_ops_latch,

    // Register values
    output logic [ CAUSE_COUNT-1:0] o_irq_status,
    output logic [STICKY_COUNT-1:0] o_sticky,
    output logic [            31:0] o_counter     [NUM_COUNTERS],
    output logic [            31:0] o_issued_lo,
    output logic [            15:0] o_issued_latch,
    output logic [            31:0] o_iq_ops_lo,
    output logic [            31:0] o_iq_ops_latch
);

  // Counters in register order, then the stream counters, CNT_IQ_SAT and
  // CNT_LOST_COMP
  localparam int C_TRIG_OVERRUN = 0;
  localparam int C_REC_REJECT = 1;
  localparam int C_REC_LATE = 2;
  localparam int C_REC_BUS_ERR = 3;
  localparam int C_LINE_DROP = 4;
  localparam int C_BUS_ERR = 5;
  localparam int C_WIN_FAULT = 6;
  localparam int C_TRANSMITS = 7;
  localparam int C_RECORDS = 8;
  localparam int C_MISSING = 9;
  localparam int C_EXTRA = C_MISSING + NUM_STREAMS;
  localparam int C_IQ_SAT = C_EXTRA + NUM_STREAMS;
  localparam int C_LOST_COMP = C_IQ_SAT + 1;
  localparam int INC_WIDTH = 6;
  localparam int FAULT_SUM_WIDTH = $clog2(NUM_SLICES + 1);

  // ==========================================================================
  // Event stage
  // ==========================================================================

  // Every event is registered at the port before it reaches a counter, a
  // cause or a sticky bit, because the events start at registers of other
  // units and a counter add does not fit behind the port budget. Events
  // therefore take effect one cycle after their pulse. The window faults of
  // all slices are summed on the way in.
  logic                          accept_r;
  logic                          overrun_r;
  logic                          record_reject_r;
  logic                          record_late_r;
  logic                          record_bus_error_r;
  logic [       NUM_STREAMS-1:0] missing_r;
  logic [                   3:0] extra_count_r      [NUM_STREAMS];
  logic                          fault_r;
  logic [   FAULT_SUM_WIDTH-1:0] fault_sum_r;
  logic                          tag_error_r;
  logic [       ISSUE_WIDTH-1:0] issue_increment_r;
  logic [REGS_IQ_STEP_WIDTH-1:0] iq_ops_increment_r;
  logic [REGS_IQ_STEP_WIDTH-1:0] iq_sat_increment_r;
  logic [  LOST_COUNT_WIDTH-1:0] lost_comp_r;
  logic                          record_done_r;
  logic                          line_drop_r;
  logic                          bus_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_r           <= 1'b0;
      overrun_r          <= 1'b0;
      record_reject_r    <= 1'b0;
      record_late_r      <= 1'b0;
      record_bus_error_r <= 1'b0;
      missing_r          <= '0;
      fault_r            <= 1'b0;
      tag_error_r        <= 1'b0;
      issue_increment_r  <= '0;
      iq_ops_increment_r <= '0;
      iq_sat_increment_r <= '0;
      lost_comp_r        <= '0;
      record_done_r      <= 1'b0;
      line_drop_r        <= 1'b0;
      bus_error_r        <= 1'b0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        extra_count_r[s] <= '0;
      end
    end else begin
      accept_r           <= i_accept;
      overrun_r          <= i_overrun;
      record_reject_r    <= i_record_reject_event;
      record_late_r      <= i_record_late_event;
      record_bus_error_r <= i_record_bus_error_event;
      missing_r          <= i_missing_event;
      fault_r            <= |i_fault_event;
      tag_error_r        <= |i_tag_error_event;
      issue_increment_r  <= i_issue_increment;
      iq_ops_increment_r <= i_iq_ops_increment;
      iq_sat_increment_r <= i_iq_sat_increment;
      lost_comp_r        <= i_lost_comp_count;
      record_done_r      <= i_record_done;
      line_drop_r        <= i_line_drop_event;
      bus_error_r        <= i_bus_error_event;
      extra_count_r      <= i_extra_count;
    end
  end

  // Held at zero between faults so that it toggles only with them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_sum_r <= '0;
    end else if ((|i_fault_event) || fault_sum_r != '0) begin
      fault_sum_r <= FAULT_SUM_WIDTH'($countones(i_fault_event));
    end
  end

  // ==========================================================================
  // Moderation
  // ==========================================================================

  logic [15:0] unsignalled_r;
  logic [23:0] holdoff_elapsed_r;
  logic        holdoff_run_r;
  logic [16:0] unsignalled_next;
  logic [15:0] mod_count_effective;
  logic        moderated_set;

  assign mod_count_effective = (i_mod_count == '0) ? 16'd1 : i_mod_count;
  assign unsignalled_next = 17'(unsignalled_r) + 17'(record_done_r);
  assign moderated_set = (record_done_r && unsignalled_next >= 17'(mod_count_effective)) ||
      (holdoff_run_r && i_mod_holdoff != '0 && holdoff_elapsed_r == i_mod_holdoff);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unsignalled_r     <= '0;
      holdoff_elapsed_r <= '0;
      holdoff_run_r     <= 1'b0;
    end else if (moderated_set) begin
      unsignalled_r     <= '0;
      holdoff_elapsed_r <= '0;
      holdoff_run_r     <= 1'b0;
    end else begin
      if (record_done_r) begin
        unsignalled_r <= unsignalled_next[15:0];
      end
      if (record_done_r && !holdoff_run_r) begin
        holdoff_run_r     <= 1'b1;
        holdoff_elapsed_r <= 24'd1;
      end else if (holdoff_run_r) begin
        holdoff_elapsed_r <= holdoff_elapsed_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Interrupt causes and sticky errors
  // ==========================================================================

  logic [ CAUSE_COUNT-1:0] cause_set;
  logic                    extra_any;
  logic [ CAUSE_COUNT-1:0] irq_status_r;
  logic [STICKY_COUNT-1:0] sticky_r;

  always_comb begin
    extra_any = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      extra_any |= (extra_count_r[s] != '0);
    end
  end

  assign cause_set[IRQ_RECORD_DONE] = moderated_set;
  assign cause_set[IRQ_TRIG_OVERRUN] = overrun_r;
  assign cause_set[IRQ_RECORD_ERROR] = record_reject_r || record_late_r || record_bus_error_r;
  assign cause_set[IRQ_LINE_DROP] = line_drop_r;
  // The DMA pulses its bus-error event for header errors too
  assign cause_set[IRQ_BUS_ERROR] = bus_error_r;
  assign cause_set[IRQ_STREAM_ERROR] = (|missing_r) || extra_any;
  assign cause_set[IRQ_FAULT] = fault_r || tag_error_r;
  assign cause_set[IRQ_COMPOUND_LOSS] = (lost_comp_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      sticky_r     <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~i_irq_clear) | cause_set;
      sticky_r[0]  <= (sticky_r[0] && !i_sticky_clear[0]) || fault_r;
      sticky_r[1]  <= (sticky_r[1] && !i_sticky_clear[1]) || tag_error_r;
      sticky_r[2]  <= (sticky_r[2] && !i_sticky_clear[2]) || (lost_comp_r != '0);
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [INC_WIDTH-1:0] increment[NUM_COUNTERS];
  logic [         31:0] counter_r[NUM_COUNTERS];

  always_comb begin
    increment[C_TRIG_OVERRUN] = INC_WIDTH'(overrun_r);
    increment[C_REC_REJECT]   = INC_WIDTH'(record_reject_r);
    increment[C_REC_LATE]     = INC_WIDTH'(record_late_r);
    increment[C_REC_BUS_ERR]  = INC_WIDTH'(record_bus_error_r);
    increment[C_LINE_DROP]    = INC_WIDTH'(line_drop_r);
    increment[C_BUS_ERR]      = INC_WIDTH'(bus_error_r);
    increment[C_WIN_FAULT]    = INC_WIDTH'(fault_sum_r);
    increment[C_TRANSMITS]    = INC_WIDTH'(accept_r);
    increment[C_RECORDS]      = INC_WIDTH'(record_done_r);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      increment[C_MISSING+s] = INC_WIDTH'(missing_r[s]);
      increment[C_EXTRA+s]   = INC_WIDTH'(extra_count_r[s]);
    end
    increment[C_IQ_SAT] = INC_WIDTH'(iq_sat_increment_r);
    increment[C_LOST_COMP] = INC_WIDTH'(lost_comp_r);
  end

  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter
    logic [32:0] sum;

    assign sum = 33'(counter_r[k]) + 33'(increment[k]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        counter_r[k] <= '0;
      end else if (i_counter_clear[k]) begin
        counter_r[k] <= 32'(increment[k]);
      end else if (increment[k] != '0) begin
        counter_r[k] <= sum[32] ? '1 : sum[31:0];
      end
    end
  end

  // ==========================================================================
  // Issued and IQ operations
  // ==========================================================================

  gmb_regs_split_counter #(
      .STEP_WIDTH(ISSUE_WIDTH),
      .HIGH_WIDTH(16)
  ) u_issued (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_increment (issue_increment_r),
      .i_clear     (i_issued_clear),
      .i_latch     (i_issued_latch),
      .o_low       (o_issued_lo),
      .o_high_latch(o_issued_latch)
  );

  gmb_regs_split_counter #(
      .STEP_WIDTH(REGS_IQ_STEP_WIDTH),
      .HIGH_WIDTH(32)
  ) u_iq_ops (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_increment (iq_ops_increment_r),
      .i_clear     (i_iq_ops_clear),
      .i_latch     (i_iq_ops_latch),
      .o_low       (o_iq_ops_lo),
      .o_high_latch(o_iq_ops_latch)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_irq_status = irq_status_r;
  assign o_sticky     = sticky_r;
  assign o_counter    = counter_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Checks of the inputs start at the first reset, because the simulator
  // starts from a random state and can show a clock edge before the reset.
  /* verilator lint_off PROCASSINIT */
  logic checking_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b1;
    end
  end

  a_iq_ops_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      i_iq_ops_increment <= REGS_IQ_STEP_WIDTH'(NUM_LANES * IQ_BRANCH_TAPS));

  a_iq_sat_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      i_iq_sat_increment <= REGS_IQ_STEP_WIDTH'(NUM_LANES * 2 * IQ_MAX_PUSH));

  a_lost_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      i_lost_comp_count <= LOST_COUNT_WIDTH'(MAX_RECORD_LINES));

  a_moderation_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      moderated_set |=> unsignalled_r == '0 && !holdoff_run_r);
`endif

endmodule
