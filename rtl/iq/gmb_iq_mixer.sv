// ============================================================================
// gmb_iq_mixer.sv  Phase, quarter-wave lookup and baseband mixer
// ============================================================================

module gmb_iq_mixer
  import gmb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // IQ token in stages 0 to 4
    input  logic          [IQ_MIX_STAGES-1:0] i_active,
    // Token in the input register
    input  sample_index_t             i_sample,
    input  iq_phase_t                 i_phase_inc,
    input  out_t                      i_value,
    // Mixed sample in stage 5
    output out_t                      o_mixed_i,
    output out_t                      o_mixed_q
);

  localparam int PHASE_SAMPLE_WIDTH = 14;
  localparam int ANGLE_WIDTH = IQ_TABLE_PHASE_WIDTH - 2;
  localparam int OPERAND_WIDTH = OUT_WIDTH + 1;
  localparam int PRODUCT_WIDTH = OPERAND_WIDTH + IQ_TRIG_WIDTH;
  localparam int ROUND_SHIFT = IQ_MIX_SHIFT - 1;
  localparam int HALF_WIDTH = PRODUCT_WIDTH - 2 - ROUND_SHIFT;

  typedef logic [IQ_TABLE_INDEX_WIDTH-1:0] table_index_t;
  typedef logic [IQ_MAGNITUDE_WIDTH-1:0] magnitude_t;
  typedef logic signed [OPERAND_WIDTH-1:0] operand_t;
  typedef logic signed [HALF_WIDTH-1:0] half_t;

  // ==========================================================================
  // Phase product
  // ==========================================================================

  // Only the low 16 bits of n P are kept, and n stays below 2^14 because
  // the window is at most 16,384 samples.
  iq_phase_t s1_theta_r;
  out_t      s1_value_r;

  always_ff @(posedge i_clk) begin
    if (i_active[0]) begin
      s1_theta_r <= IQ_PHASE_WIDTH'(i_sample[PHASE_SAMPLE_WIDTH-1:0]) * i_phase_inc;
      s1_value_r <= i_value;
    end
  end

  // ==========================================================================
  // Table phase and quadrant
  // ==========================================================================

  iq_phase_t                         rounded_theta;
  logic      [IQ_TABLE_PHASE_WIDTH-1:0] table_phase;
  logic      [        ANGLE_WIDTH-1:0] offset;

  table_index_t                      s2_index_a_r;
  table_index_t                      s2_index_b_r;
  logic      [                   1:0] s2_quadrant_r;
  out_t                              s2_value_r;

  assign rounded_theta = s1_theta_r + IQ_PHASE_WIDTH'(IQ_TABLE_ROUND);
  assign table_phase   = rounded_theta[IQ_PHASE_WIDTH-1-:IQ_TABLE_PHASE_WIDTH];
  assign offset        = table_phase[ANGLE_WIDTH-1:0];

  always_ff @(posedge i_clk) begin
    if (i_active[1]) begin
      s2_index_a_r  <= table_index_t'(offset);
      s2_index_b_r  <= table_index_t'(IQ_QUARTER) - table_index_t'(offset);
      s2_quadrant_r <= table_phase[IQ_TABLE_PHASE_WIDTH-1-:2];
      s2_value_r    <= s1_value_r;
    end
  end

  // ==========================================================================
  // Table lookup
  // ==========================================================================

  // The sign of cos and -sin is moved onto z, so that each product has an
  // unsigned table operand and no negation follows a multiplier.
  magnitude_t magnitude_a;
  magnitude_t magnitude_b;
  operand_t   value;
  operand_t   negated;
  logic       cos_negative;
  logic       sin_negative;

  magnitude_t s3_cos_r;
  magnitude_t s3_sin_r;
  operand_t   s3_value_cos_r;
  operand_t   s3_value_sin_r;

  gmb_iq_table u_table_a (
      .i_index(s2_index_a_r),
      .o_value(magnitude_a)
  );

  gmb_iq_table u_table_b (
      .i_index(s2_index_b_r),
      .o_value(magnitude_b)
  );

  assign value        = OPERAND_WIDTH'(s2_value_r);
  assign negated      = -value;
  assign cos_negative = s2_quadrant_r[0] ^ s2_quadrant_r[1];
  assign sin_negative = !s2_quadrant_r[1];

  always_ff @(posedge i_clk) begin
    if (i_active[2]) begin
      s3_cos_r       <= s2_quadrant_r[0] ? magnitude_a : magnitude_b;
      s3_sin_r       <= s2_quadrant_r[0] ? magnitude_b : magnitude_a;
      s3_value_cos_r <= cos_negative ? negated : value;
      s3_value_sin_r <= sin_negative ? negated : value;
    end
  end

  // ==========================================================================
  // Mixer products
  // ==========================================================================

  // |z T| < 2^40, so bits 40:16 hold the product shifted by 16
  logic signed [PRODUCT_WIDTH-1:0] product_i;
  logic signed [PRODUCT_WIDTH-1:0] product_q;

  half_t                           s4_half_i_r;
  half_t                           s4_half_q_r;

  assign product_i = s3_value_cos_r * $signed({1'b0, s3_cos_r});
  assign product_q = s3_value_sin_r * $signed({1'b0, s3_sin_r});

  always_ff @(posedge i_clk) begin
    if (i_active[3]) begin
      s4_half_i_r <= product_i[ROUND_SHIFT+:HALF_WIDTH];
      s4_half_q_r <= product_q[ROUND_SHIFT+:HALF_WIDTH];
    end
  end

  // ==========================================================================
  // Rounding
  // ==========================================================================

  // (p + 2^16) >>> 17 is ((p >>> 16) + 1) >>> 1
  half_t rounded_i;
  half_t rounded_q;
  out_t  s5_mixed_i_r;
  out_t  s5_mixed_q_r;

  assign rounded_i = s4_half_i_r + half_t'(1);
  assign rounded_q = s4_half_q_r + half_t'(1);

  always_ff @(posedge i_clk) begin
    if (i_active[4]) begin
      s5_mixed_i_r <= rounded_i[1+:OUT_WIDTH];
      s5_mixed_q_r <= rounded_q[1+:OUT_WIDTH];
    end
  end

  assign o_mixed_i = s5_mixed_i_r;
  assign o_mixed_q = s5_mixed_q_r;

  // Bits that carry no information
  logic unused_bits;
  assign unused_bits = ^{
    i_sample[SAMPLE_INDEX_WIDTH-1:PHASE_SAMPLE_WIDTH],
    rounded_theta[IQ_PHASE_WIDTH-IQ_TABLE_PHASE_WIDTH-1:0],
    product_i[PRODUCT_WIDTH-1-:2],
    product_i[ROUND_SHIFT-1:0],
    product_q[PRODUCT_WIDTH-1-:2],
    product_q[ROUND_SHIFT-1:0],
    rounded_i[0],
    rounded_q[0]
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_sample_below_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active[0] |-> i_sample < SAMPLE_INDEX_WIDTH'(MAX_WINDOW));

  a_index_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active[2] |-> s2_index_b_r <= table_index_t'(IQ_QUARTER) && s2_index_b_r != '0);

  a_product_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active[3] |-> product_i[PRODUCT_WIDTH-1-:3] inside {3'b000, 3'b111} &&
                      product_q[PRODUCT_WIDTH-1-:3] inside {3'b000, 3'b111});
`endif

endmodule
