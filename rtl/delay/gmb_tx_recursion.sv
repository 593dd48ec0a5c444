// ============================================================================
// gmb_tx_recursion.sv  Transmit-axis root recursion, one channel per slot
// ============================================================================

module gmb_tx_recursion
  import gmb_pkg::*;
#(
    parameter  int DECISION_WIDTH   = 40,
    parameter  int DIFFERENCE_WIDTH = 37,
    localparam int STATE_SUM_WIDTH  = DIFFERENCE_WIDTH + 1
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // First difference at the wake sample
    input  logic                                    i_init_valid,
    input  logic          [CHANNEL_INDEX_WIDTH-1:0] i_init_channel,
    input  logic signed   [   DIFFERENCE_WIDTH-1:0] i_init_difference,
    // Root and decision variable at the wake sample
    input  logic                                    i_start_valid,
    input  logic          [CHANNEL_INDEX_WIDTH-1:0] i_start_channel,
    input  logic          [         ROOT_WIDTH-1:0] i_start_root,
    input  logic signed   [     DECISION_WIDTH-1:0] i_start_residue,
    // Sample entry
    input  logic                                    i_enter,
    input  logic          [CHANNEL_INDEX_WIDTH-1:0] i_channel,
    input  sample_index_t                           i_sample,
    // Delay of the entered sample, eight cycles after entry
    output logic                                    o_valid,
    output delay_t                                  o_delay
);

  localparam int STEPS = 6;
  localparam int LOWEST_STEP = -31;
  localparam int SEARCH_WIDTH = ROOT_WIDTH + 2;
  localparam int SECOND_DIFFERENCE = 2 ** 20;

  typedef logic signed [DECISION_WIDTH-1:0] decision_t;
  typedef logic signed [SEARCH_WIDTH-1:0] search_t;
  typedef logic signed [STATE_SUM_WIDTH-1:0] state_sum_t;
  typedef logic signed [DIFFERENCE_WIDTH-1:0] difference_t;
  typedef logic [ROOT_WIDTH-1:0] root_t;
  typedef logic [STEPS-1:0] step_t;

  // E(-31) = E + dY + 512 * 31 * (2q - 32), split as 31744 q - 507904.
  // The odd term of the lowest candidate is 2 (q - 31) - 1.
  localparam decision_t LOW_CORNER = decision_t'(512 * 31 * 32);
  localparam search_t LOWEST_ODD = search_t'(2 * LOWEST_STEP - 1);

  // ==========================================================================
  // Per-channel state
  // ==========================================================================

  // A channel keeps q, S = E + dY and dY. S is formed when the state is
  // written, so that the entry stage reads it without an add behind the
  // channel multiplexer.
  root_t                                 q_r             [CHANNELS_PER_SLICE];
  state_sum_t                            sum_r           [CHANNELS_PER_SLICE];
  difference_t                           difference_r    [CHANNELS_PER_SLICE];

  root_t                                 q_read;
  state_sum_t                            sum_read;
  difference_t                           difference_read;
  difference_t                           difference_next;

  logic                                  write_valid;
  logic        [CHANNEL_INDEX_WIDTH-1:0] write_channel;
  root_t                                 write_root;
  decision_t                             write_residue;
  state_sum_t                            write_sum;

  assign q_read          = q_r[i_channel];
  assign sum_read        = sum_r[i_channel];
  assign difference_read = difference_r[i_channel];
  assign difference_next = difference_read + difference_t'(SECOND_DIFFERENCE);

  // The start state is written in the cycle after its arrival, when the
  // channel's first difference has been read, as S = E + dY.
  logic                                  start_valid_r;
  logic        [CHANNEL_INDEX_WIDTH-1:0] start_channel_r;
  root_t                                 start_root_r;
  decision_t                             start_residue_r;
  difference_t                           start_difference_r;
  state_sum_t                            start_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_valid_r <= 1'b0;
    end else begin
      start_valid_r <= i_start_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start_valid) begin
      start_channel_r    <= i_start_channel;
      start_root_r       <= i_start_root;
      start_residue_r    <= i_start_residue;
      start_difference_r <= difference_r[i_start_channel];
    end
  end

  assign start_sum = state_sum_t'(start_residue_r + decision_t'(start_difference_r));

  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < CHANNELS_PER_SLICE; channel++) begin
      if (start_valid_r && start_channel_r == CHANNEL_INDEX_WIDTH'(channel)) begin
        q_r[channel]   <= start_root_r;
        sum_r[channel] <= start_sum;
      end else if (write_valid && write_channel == CHANNEL_INDEX_WIDTH'(channel)) begin
        q_r[channel]   <= write_root;
        sum_r[channel] <= write_sum;
      end

      if (i_init_valid && i_init_channel == CHANNEL_INDEX_WIDTH'(channel)) begin
        difference_r[channel] <= i_init_difference;
      end else if (i_enter && i_channel == CHANNEL_INDEX_WIDTH'(channel)) begin
        difference_r[channel] <= difference_next;
      end
    end
  end

  // ==========================================================================
  // Entry stage
  // ==========================================================================

  logic                                  entry_valid_r;
  logic        [CHANNEL_INDEX_WIDTH-1:0] entry_channel_r;
  state_sum_t                            entry_sum_r;
  decision_t                             entry_slope_r;
  search_t                               entry_odd_r;
  root_t                                 entry_floor_r;
  difference_t                           entry_difference_r;
  delay_t                                entry_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= 1'b0;
    end else begin
      entry_valid_r <= i_enter;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enter) begin
      entry_channel_r    <= i_channel;
      entry_sum_r        <= sum_read;
      entry_slope_r      <= (decision_t'(q_read) <<< 15) - (decision_t'(q_read) <<< 10);
      entry_odd_r        <= (search_t'(q_read) <<< 1) + LOWEST_ODD;
      entry_floor_r      <= q_read + root_t'(LOWEST_STEP);
      entry_difference_r <= difference_next;
      entry_delay_r      <= (delay_t'(i_sample) << 5) + delay_t'(q_read);
    end
  end

  // ==========================================================================
  // Lowest candidate
  // ==========================================================================

  logic                                  base_valid_r;
  logic        [CHANNEL_INDEX_WIDTH-1:0] base_channel_r;
  decision_t                             base_residue_r;
  search_t                               base_odd_r;
  root_t                                 base_floor_r;
  difference_t                           base_difference_r;
  delay_t                                base_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_valid_r <= 1'b0;
    end else begin
      base_valid_r <= entry_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (entry_valid_r) begin
      base_channel_r    <= entry_channel_r;
      base_residue_r    <= decision_t'(entry_sum_r) + entry_slope_r - LOW_CORNER;
      base_odd_r        <= entry_odd_r;
      base_floor_r      <= entry_floor_r;
      base_difference_r <= entry_difference_r;
      base_delay_r      <= entry_delay_r;
    end
  end

  // ==========================================================================
  // Binary refinement
  // ==========================================================================

  // Step s tests the step d + 2^k with k = 5 - s, where d holds the steps
  // accepted so far above -31. The trial residue is
  // E - 2^(9+k) (2q - 63) - 2^(9+k) (2d + 2^k), and 2d + 2^k is a plain bit
  // pattern because d has no bit at k or below. An accepted step only sets
  // bit k of d, so no add follows the decision.
  logic                                  step_valid_r     [STEPS];
  logic        [CHANNEL_INDEX_WIDTH-1:0] step_channel_r   [STEPS];
  decision_t                             step_residue_r   [STEPS];
  search_t                               step_odd_r       [STEPS];
  root_t                                 step_floor_r     [STEPS];
  step_t                                 step_accepted_r  [STEPS];
  difference_t                           step_difference_r[STEPS];
  delay_t                                step_delay_r     [STEPS];

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    localparam int K = STEPS - 1 - step;

    logic                                  in_valid;
    logic        [CHANNEL_INDEX_WIDTH-1:0] in_channel;
    decision_t                             in_residue;
    search_t                               in_odd;
    root_t                                 in_floor;
    step_t                                 in_accepted;
    difference_t                           in_difference;
    delay_t                                in_delay;
    logic        [                STEPS:0] pattern;
    decision_t                             trial;
    logic                                  accept;

    if (step == 0) begin : g_first
      assign in_valid      = base_valid_r;
      assign in_channel    = base_channel_r;
      assign in_residue    = base_residue_r;
      assign in_odd        = base_odd_r;
      assign in_floor      = base_floor_r;
      assign in_accepted   = '0;
      assign in_difference = base_difference_r;
      assign in_delay      = base_delay_r;
    end else begin : g_next
      assign in_valid      = step_valid_r[step-1];
      assign in_channel    = step_channel_r[step-1];
      assign in_residue    = step_residue_r[step-1];
      assign in_odd        = step_odd_r[step-1];
      assign in_floor      = step_floor_r[step-1];
      assign in_accepted   = step_accepted_r[step-1];
      assign in_difference = step_difference_r[step-1];
      assign in_delay      = step_delay_r[step-1];
    end

    assign pattern = {in_accepted, 1'b0} | (STEPS + 1)'(2 ** K);
    assign trial = in_residue - (decision_t'(in_odd) <<< (9 + K)) - (decision_t'(pattern) << (9 + K));
    assign accept = !trial[DECISION_WIDTH-1];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        step_valid_r[step] <= 1'b0;
      end else begin
        step_valid_r[step] <= in_valid;
      end
    end

    always_ff @(posedge i_clk) begin
      if (in_valid) begin
        step_channel_r[step]    <= in_channel;
        step_residue_r[step]    <= accept ? trial : in_residue;
        step_odd_r[step]        <= in_odd;
        step_floor_r[step]      <= in_floor;
        step_accepted_r[step]   <= in_accepted | (step_t'(accept) << K);
        step_difference_r[step] <= in_difference;
        step_delay_r[step]      <= in_delay;
      end
    end
  end

  // ==========================================================================
  // State write
  // ==========================================================================

  // The write takes the ninth cycle of the loop. The new root is the lowest
  // candidate plus the accepted steps, and the new sum is E(n+1) + dY(n+1).
  assign write_valid   = step_valid_r[STEPS-1];
  assign write_channel = step_channel_r[STEPS-1];
  assign write_root    = step_floor_r[STEPS-1] + root_t'(step_accepted_r[STEPS-1]);
  assign write_residue = step_residue_r[STEPS-1];
  assign write_sum     = state_sum_t'(write_residue + decision_t'(step_difference_r[STEPS-1]));

  // ==========================================================================
  // Output
  // ==========================================================================

  assign o_valid       = step_valid_r[STEPS-1];
  assign o_delay       = step_delay_r[STEPS-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The decision variable of the new root lies in [0, 1024 q)
  a_residue_bracket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_valid |-> !write_residue[DECISION_WIDTH-1]
                 && write_residue < (decision_t'(write_root) <<< 10));

  a_root_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_valid |-> write_root != '0);

  a_no_init_during_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_valid || i_start_valid || start_valid_r |->
      !i_enter && !entry_valid_r && !base_valid_r && !write_valid);

  a_start_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> !i_init_valid);

  // A channel may enter again only after its new state is written, which is
  // in the cycle after the last step
  logic reentry;

  always_comb begin
    reentry = entry_valid_r && entry_channel_r == i_channel;
    reentry |= base_valid_r && base_channel_r == i_channel;
    for (int step = 0; step < STEPS; step++) begin
      reentry |= step_valid_r[step] && step_channel_r[step] == i_channel;
    end
  end

  a_channel_reentry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enter |-> !reentry);
`endif

endmodule
