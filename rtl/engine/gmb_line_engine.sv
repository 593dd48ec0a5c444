// ============================================================================
// gmb_line_engine.sv  Fractional-delay filter and weight for one line
// ============================================================================

module gmb_line_engine
  import gmb_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Channel sample from the read scheduler
    input  logic                                  i_valid,
    output logic                                  o_stop,
    input  tag_t                                  i_tag,
    input  logic        [CHANNEL_INDEX_WIDTH-1:0] i_channel,
    input  window_t                               i_window,
    input  logic        [   TAP_OFFSET_WIDTH-1:0] i_tap_offset,
    input  phase_t                                i_phase,
    input  weight_t                               i_weight,
    // Contribution to the slice accumulator
    output logic                                  o_valid,
    input  logic                                  i_stop,
    output logic                                  o_issued,
    output tag_t                                  o_tag,
    output logic        [CHANNEL_INDEX_WIDTH-1:0] o_channel,
    output logic signed [      CONTRIB_WIDTH-1:0] o_z
);

  localparam int STAGES = 6;
  localparam int MAX_TAP_OFFSET = WINDOW_SAMPLES - NUM_TAPS;
  localparam int PRODUCT_WIDTH = SAMPLE_WIDTH + COEFF_WIDTH;
  localparam int PAIR_WIDTH = PRODUCT_WIDTH + 1;
  localparam int ACC_WIDTH = PRODUCT_WIDTH + 2;
  localparam int SCALED_WIDTH = FILTER_WIDTH + WEIGHT_WIDTH;
  localparam int WEIGHT_LOW_WIDTH = WEIGHT_WIDTH / 2;
  localparam int SCALE_PART_WIDTH = FILTER_WIDTH + WEIGHT_WIDTH - WEIGHT_LOW_WIDTH + 1;
  localparam int FILTER_ROUND = 2 ** (COEFF_FRAC - 1);
  localparam int PRODUCT_ROUND = 2 ** (PRODUCT_SHIFT - 1);

  // Stage numbers of the data path
  localparam int S_SELECT = 0;
  localparam int S_MULTIPLY = 1;
  localparam int S_PAIR = 2;
  localparam int S_FILTER = 3;
  localparam int S_SCALE = 4;
  localparam int S_ROUND = 5;

  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [PAIR_WIDTH-1:0] pair_t;
  typedef logic signed [ACC_WIDTH-1:0] acc_t;
  typedef logic signed [FILTER_WIDTH-1:0] filter_t;
  typedef logic signed [SCALED_WIDTH-1:0] scaled_t;
  typedef logic signed [SCALE_PART_WIDTH-1:0] scale_part_t;

  // ==========================================================================
  // Token pipeline
  // ==========================================================================

  // Tokens carry every channel sample, issued or not, so that the
  // accumulator sees each sample end. Data registers load only for issued
  // tokens.
  logic                           advance;
  logic                           token_valid_r  [STAGES];
  logic                           token_issued_r [STAGES];
  tag_t                           token_tag_r    [STAGES];
  logic [CHANNEL_INDEX_WIDTH-1:0] token_channel_r[STAGES];
  logic                           load           [STAGES];
  logic                           issue;

  // No reset term, because the stop fans out into the buffer's issue logic
  assign o_valid = token_valid_r[STAGES-1];
  assign o_stop  = o_valid && i_stop;
  assign advance = !o_stop;
  assign issue   = i_valid && i_weight != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        token_valid_r[stage]  <= 1'b0;
        token_issued_r[stage] <= 1'b0;
      end
    end else if (advance) begin
      token_valid_r[0]  <= i_valid;
      token_issued_r[0] <= issue;
      for (int stage = 1; stage < STAGES; stage++) begin
        token_valid_r[stage]  <= token_valid_r[stage-1];
        token_issued_r[stage] <= token_issued_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && i_valid) begin
      token_tag_r[0]     <= i_tag;
      token_channel_r[0] <= i_channel;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (advance && token_valid_r[stage-1]) begin
        token_tag_r[stage]     <= token_tag_r[stage-1];
        token_channel_r[stage] <= token_channel_r[stage-1];
      end
    end
  end

  always_comb begin
    load[0] = advance && issue;
    for (int stage = 1; stage < STAGES; stage++) begin
      load[stage] = advance && token_issued_r[stage-1];
    end
  end

  // ==========================================================================
  // Tap select and coefficients
  // ==========================================================================

  logic    [NUM_TAPS*SAMPLE_WIDTH-1:0] tap_window;
  coeff_t                              coeff           [NUM_TAPS];
  sample_t                             select_tap_r    [NUM_TAPS];
  coeff_t                              select_coeff_r  [NUM_TAPS];
  weight_t                             select_weight_r;

  // Offsets past 20 belong to a faulted sample and read zeros
  always_comb begin
    tap_window = '0;
    for (int offset = 0; offset <= MAX_TAP_OFFSET; offset++) begin
      if (i_tap_offset == TAP_OFFSET_WIDTH'(offset)) begin
        tap_window = i_window[SAMPLE_WIDTH*offset+:NUM_TAPS*SAMPLE_WIDTH];
      end
    end
  end

  gmb_coeff_table u_coeff_table (
      .i_phase(i_phase),
      .o_coeff(coeff)
  );

  always_ff @(posedge i_clk) begin
    if (load[S_SELECT]) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        select_tap_r[tap]   <= tap_window[SAMPLE_WIDTH*tap+:SAMPLE_WIDTH];
        select_coeff_r[tap] <= coeff[tap];
      end
      select_weight_r <= i_weight;
    end
  end

  // ==========================================================================
  // Tap products
  // ==========================================================================

  product_t multiply_product_r[NUM_TAPS];
  weight_t  multiply_weight_r;

  always_ff @(posedge i_clk) begin
    if (load[S_MULTIPLY]) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        multiply_product_r[tap] <= select_tap_r[tap] * select_coeff_r[tap];
      end
      multiply_weight_r <= select_weight_r;
    end
  end

  // ==========================================================================
  // Filter sum and rounding
  // ==========================================================================

  pair_t   pair_low_r;
  pair_t   pair_high_r;
  weight_t pair_weight_r;

  always_ff @(posedge i_clk) begin
    if (load[S_PAIR]) begin
      pair_low_r    <= pair_t'(multiply_product_r[0]) + pair_t'(multiply_product_r[1])
                     + pair_t'(FILTER_ROUND);
      pair_high_r <= pair_t'(multiply_product_r[2]) + pair_t'(multiply_product_r[3]);
      pair_weight_r <= multiply_weight_r;
    end
  end

  acc_t    filter_sum;
  filter_t filter_y_r;
  weight_t filter_weight_r;

  assign filter_sum = acc_t'(pair_low_r) + acc_t'(pair_high_r);

  always_ff @(posedge i_clk) begin
    if (load[S_FILTER]) begin
      filter_y_r      <= filter_t'(filter_sum >>> COEFF_FRAC);
      filter_weight_r <= pair_weight_r;
    end
  end

  // ==========================================================================
  // Weight product and rounding
  // ==========================================================================

  // The weight product is taken as two partial products on the weight
  // halves and summed with the rounding constant in the next stage, because
  // the whole 16 x 15 multiply filled its stage.
  scale_part_t scale_low_r;
  scale_part_t scale_high_r;

  always_ff @(posedge i_clk) begin
    if (load[S_SCALE]) begin
      scale_low_r <= filter_y_r * $signed({1'b0, filter_weight_r[WEIGHT_LOW_WIDTH-1:0]});
      scale_high_r <= filter_y_r * $signed(
          {1'b0, filter_weight_r[WEIGHT_WIDTH-1:WEIGHT_LOW_WIDTH]}
      );
    end
  end

  scaled_t                         scale_rounded;
  logic signed [CONTRIB_WIDTH-1:0] round_z_r;

  assign scale_rounded = (scaled_t'(scale_high_r) <<< WEIGHT_LOW_WIDTH) + scaled_t'(scale_low_r) +
      scaled_t'(PRODUCT_ROUND);

  always_ff @(posedge i_clk) begin
    if (load[S_ROUND]) begin
      round_z_r <= CONTRIB_WIDTH'(scale_rounded >>> PRODUCT_SHIFT);
    end
  end

  assign o_issued  = token_issued_r[STAGES-1];
  assign o_tag     = token_tag_r[STAGES-1];
  assign o_channel = token_channel_r[STAGES-1];
  assign o_z       = round_z_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The antecedent takes the sampled reset, because a reset or abandonment
  // of one cycle ends at an edge that empties the pipeline while i_rst_n is
  // already high, and an attempt started there is not disabled. The result
  // register loads only for issued tokens, so it is compared only when the
  // held token was issued.
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_valid && i_stop |=> o_valid && $stable(
      o_tag
  ) && $stable(
      o_channel
  ) && $stable(
      o_issued
  ) && (!o_issued || $stable(
      o_z
  )));

  // A zero weight leaves the multiplier operands untouched
  logic [NUM_TAPS*(SAMPLE_WIDTH+COEFF_WIDTH)-1:0] operands;

  always_comb begin
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      operands[tap*(SAMPLE_WIDTH+COEFF_WIDTH)+:SAMPLE_WIDTH+COEFF_WIDTH] = {
        select_tap_r[tap], select_coeff_r[tap]
      };
    end
  end

  a_idle_operands_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_valid && advance && i_weight != '0) |=> $stable(
      operands
  ) && $stable(
      select_weight_r
  ));

  a_filter_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load[S_FILTER] |-> filter_sum < acc_t'(10241 * 2 ** COEFF_FRAC)
                    && filter_sum >= -acc_t'(10240 * 2 ** COEFF_FRAC));

  a_issue_is_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issued |-> o_valid);
`endif

endmodule
