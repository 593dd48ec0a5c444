// ============================================================================
// gmb_read_base.sv  Tap positions and window base of each request
// ============================================================================

module gmb_read_base
  import gmb_pkg::*;
#(
    localparam int CHANNEL_WIDTH      = $clog2(CHANNELS_PER_SLICE),
    localparam int TAP_POSITION_WIDTH = DELAY_INT_WIDTH + 2,
    localparam int BASE_WIDTH         = TAP_POSITION_WIDTH - $clog2(SAMPLES_PER_WORD)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Accepted delay request
    input logic                              i_accept,
    input logic                              i_weighted,
    input logic                              i_late,
    input logic          [CHANNEL_WIDTH-1:0] i_channel,
    input sample_index_t                     i_sample,
    input delay_int_t                        i_int     [NUM_LINES],

    // Stage D, four cycles after the accept
    output logic                                 o_valid,
    output logic                                 o_weighted,
    output logic                                 o_late,
    output logic        [     CHANNEL_WIDTH-1:0] o_channel,
    output logic        [  SAMPLE_INDEX_WIDTH:0] o_sample_channel,
    output logic signed [TAP_POSITION_WIDTH-1:0] o_position      [NUM_LINES],
    output logic signed [        BASE_WIDTH-1:0] o_base
);

  localparam int WORD_SHIFT = $clog2(SAMPLES_PER_WORD);

  typedef logic signed [TAP_POSITION_WIDTH-1:0] position_t;
  typedef logic signed [BASE_WIDTH-1:0] base_t;

  // ==========================================================================
  // Stage A: accepted delays
  // ==========================================================================

  logic                              a_valid_r;
  logic                              a_weighted_r;
  logic                              a_late_r;
  logic          [CHANNEL_WIDTH-1:0] a_channel_r;
  sample_index_t                     a_sample_r;
  delay_int_t                        a_int_r      [NUM_LINES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= i_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      a_weighted_r <= i_weighted;
      a_late_r     <= i_late;
      a_channel_r  <= i_channel;
      if (i_weighted) begin
        a_sample_r <= i_sample;
        a_int_r    <= i_int;
      end
    end
  end

  // ==========================================================================
  // Stage B: first tap positions
  // ==========================================================================

  // Position of the first tap of line l, counted from sample -c, which is
  // where the channel's word 0 begins.
  logic                             b_valid_r;
  logic                             b_weighted_r;
  logic                             b_late_r;
  logic      [   CHANNEL_WIDTH-1:0] b_channel_r;
  logic      [SAMPLE_INDEX_WIDTH:0] b_sample_channel_r;
  position_t                        b_position_r       [NUM_LINES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      b_weighted_r <= a_weighted_r;
      b_late_r <= a_late_r;
      b_channel_r <= a_channel_r;
      if (a_weighted_r) begin
        b_sample_channel_r <= (SAMPLE_INDEX_WIDTH + 1)'(a_sample_r) + (SAMPLE_INDEX_WIDTH + 1)'(a_channel_r);
        for (int l = 0; l < NUM_LINES; l++) begin
          b_position_r[l] <= position_t'(a_int_r[l]) + position_t'(a_channel_r) - position_t'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Stage C: pairwise minimum
  // ==========================================================================

  logic                             c_valid_r;
  logic                             c_weighted_r;
  logic                             c_late_r;
  logic      [   CHANNEL_WIDTH-1:0] c_channel_r;
  logic      [SAMPLE_INDEX_WIDTH:0] c_sample_channel_r;
  position_t                        c_position_r       [NUM_LINES];
  position_t                        c_low_r            [        2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_weighted_r <= b_weighted_r;
      c_late_r     <= b_late_r;
      c_channel_r  <= b_channel_r;
      if (b_weighted_r) begin
        c_sample_channel_r <= b_sample_channel_r;
        c_position_r <= b_position_r;
        c_low_r[0] <= (b_position_r[1] < b_position_r[0]) ? b_position_r[1] : b_position_r[0];
        c_low_r[1] <= (b_position_r[3] < b_position_r[2]) ? b_position_r[3] : b_position_r[2];
      end
    end
  end

  // ==========================================================================
  // Stage D: window base
  // ==========================================================================

  logic                             d_valid_r;
  logic                             d_weighted_r;
  logic                             d_late_r;
  logic      [   CHANNEL_WIDTH-1:0] d_channel_r;
  logic      [SAMPLE_INDEX_WIDTH:0] d_sample_channel_r;
  position_t                        d_position_r       [NUM_LINES];
  base_t                            d_base_r;
  position_t                        lowest;

  assign lowest = (c_low_r[1] < c_low_r[0]) ? c_low_r[1] : c_low_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      d_weighted_r <= c_weighted_r;
      d_late_r     <= c_late_r;
      d_channel_r  <= c_channel_r;
      if (c_weighted_r) begin
        d_sample_channel_r <= c_sample_channel_r;
        d_position_r       <= c_position_r;
        d_base_r           <= base_t'(lowest >>> WORD_SHIFT);
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_valid          = d_valid_r;
  assign o_weighted       = d_weighted_r;
  assign o_late           = d_late_r;
  assign o_channel        = d_channel_r;
  assign o_sample_channel = d_sample_channel_r;
  assign o_position       = d_position_r;
  assign o_base           = d_base_r;

endmodule
