// ============================================================================
// gmb_aperture_weight.sv  Dynamic aperture window index and weight
// ============================================================================

module gmb_aperture_weight
  import gmb_pkg::*;
#(
    parameter int APERTURE_WIDTH = FNUMBER_WIDTH + POSITION_WIDTH - 1
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Per-window setup
    input  logic                                    i_init_valid,
    input  logic          [CHANNEL_INDEX_WIDTH-1:0] i_init_channel,
    input  logic          [     APERTURE_WIDTH-1:0] i_init_aperture,
    input  logic                                    i_init_live,
    input  logic          [        SHAPE_WIDTH-1:0] i_shape,
    // Sample entry
    input  logic                                    i_enter,
    input  logic          [CHANNEL_INDEX_WIDTH-1:0] i_channel,
    input  sample_index_t                           i_sample,
    // Weight of the entered sample, eight cycles after entry
    output logic                                    o_valid,
    output weight_t                                 o_weight
);

  localparam int QUOTIENT_BITS = WEIGHT_INDEX_WIDTH;
  localparam int DIVISOR_WIDTH = SAMPLE_INDEX_WIDTH + 1;
  localparam int REMAINDER_WIDTH = DIVISOR_WIDTH + QUOTIENT_BITS;
  localparam int EDGE_SHIFT = 8;

  typedef logic [REMAINDER_WIDTH-1:0] remainder_t;
  typedef logic [DIVISOR_WIDTH-1:0] divisor_t;
  typedef logic [QUOTIENT_BITS-1:0] quotient_t;

  // ==========================================================================
  // Per-channel aperture
  // ==========================================================================

  logic [APERTURE_WIDTH-1:0] aperture_r[CHANNELS_PER_SLICE];
  logic                      live_r    [CHANNELS_PER_SLICE];

  always_ff @(posedge i_clk) begin
    if (i_init_valid) begin
      aperture_r[i_init_channel] <= i_init_aperture;
      live_r[i_init_channel]     <= i_init_live;
    end
  end

  // ==========================================================================
  // Aperture test
  // ==========================================================================

  logic [APERTURE_WIDTH-1:0] aperture;
  logic                      below_floor;
  logic                      in_aperture;

  assign aperture = aperture_r[i_channel];
  assign below_floor = i_sample < sample_index_t'(FOUR_LINE_APERTURE_DEPTH);
  assign in_aperture = live_r[i_channel] && !below_floor &&
      aperture < (APERTURE_WIDTH'(i_sample) << EDGE_SHIFT);

  // The divider stages load only for a channel inside the aperture, so an
  // idle channel leaves them still. Their quotient is then ignored.
  logic       test_valid_r;
  logic       test_in_aperture_r;
  remainder_t test_remainder_r;
  divisor_t   test_divisor_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_valid_r <= 1'b0;
    end else begin
      test_valid_r <= i_enter;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enter) begin
      test_in_aperture_r <= in_aperture;
    end
    if (i_enter && in_aperture) begin
      test_remainder_r <= remainder_t'(aperture);
      test_divisor_r   <= divisor_t'(i_sample) << 1;
    end
  end

  // ==========================================================================
  // Restoring divider
  // ==========================================================================

  logic       step_valid_r      [QUOTIENT_BITS];
  logic       step_in_aperture_r[QUOTIENT_BITS];
  remainder_t step_remainder_r  [QUOTIENT_BITS];
  divisor_t   step_divisor_r    [QUOTIENT_BITS];
  quotient_t  step_quotient_r   [QUOTIENT_BITS];

  for (genvar step = 0; step < QUOTIENT_BITS; step++) begin : g_step
    localparam int K = QUOTIENT_BITS - 1 - step;

    logic       in_valid;
    logic       in_in_aperture;
    remainder_t in_remainder;
    divisor_t   in_divisor;
    quotient_t  in_quotient;
    remainder_t shifted;
    logic       fits;

    if (step == 0) begin : g_first
      assign in_valid       = test_valid_r;
      assign in_in_aperture = test_in_aperture_r;
      assign in_remainder   = test_remainder_r;
      assign in_divisor     = test_divisor_r;
      assign in_quotient    = '0;
    end else begin : g_next
      assign in_valid       = step_valid_r[step-1];
      assign in_in_aperture = step_in_aperture_r[step-1];
      assign in_remainder   = step_remainder_r[step-1];
      assign in_divisor     = step_divisor_r[step-1];
      assign in_quotient    = step_quotient_r[step-1];
    end

    assign shifted = remainder_t'(in_divisor) << K;
    assign fits    = in_remainder >= shifted;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        step_valid_r[step] <= 1'b0;
      end else begin
        step_valid_r[step] <= in_valid;
      end
    end

    always_ff @(posedge i_clk) begin
      if (in_valid) begin
        step_in_aperture_r[step] <= in_in_aperture;
      end
      if (in_valid && in_in_aperture) begin
        step_remainder_r[step] <= fits ? in_remainder - shifted : in_remainder;
        step_divisor_r[step]   <= in_divisor;
        step_quotient_r[step]  <= in_quotient | (quotient_t'(fits) << K);
      end
    end
  end

  // ==========================================================================
  // Window lookup
  // ==========================================================================

  weight_t table_weight;

  gmb_window_table u_window_table (
      .i_shape (i_shape),
      .i_index (step_quotient_r[QUOTIENT_BITS-1]),
      .o_weight(table_weight)
  );

  assign o_valid  = step_valid_r[QUOTIENT_BITS-1];
  assign o_weight = step_in_aperture_r[QUOTIENT_BITS-1] ? table_weight : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Inside the aperture the first remainder is below 128 times the divisor
  a_quotient_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    test_valid_r && test_in_aperture_r
      |-> test_remainder_r < (remainder_t'(test_divisor_r) << QUOTIENT_BITS));

  a_inside_above_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    test_valid_r && test_in_aperture_r
      |-> test_divisor_r >= divisor_t'(2 * FOUR_LINE_APERTURE_DEPTH));

  a_inside_weight_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && step_in_aperture_r[QUOTIENT_BITS-1] |-> o_weight != '0);
`endif

endmodule
