// ============================================================================
// gmb_iq_mixer.sv  Phase, quarter-wave lookup and baseband mixer
// ============================================================================

module gmb_iq_mixer
  import gmb_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // IQ token in stages 0 to 3
    input  logic          [IQ_MIX_STAGES-1:0] i_active,
    // Token in the input register
    input  sample_index_t                     i_sample,
    input  iq_phase_t                         i_phase_inc,
    input  out_t                              i_value,
    // Mixed sample in stage 4
    output out_t                              o_mixed_i,
    output out_t                              o_mixed_q
);

  localparam int PHASE_SAMPLE_WIDTH = 14;
  localparam int OPERAND_WIDTH = OUT_WIDTH + 1;
  localparam int PRODUCT_WIDTH = OPERAND_WIDTH + IQ_TRIG_WIDTH;
  localparam int MIX_ROUND = 1 << (IQ_MIX_SHIFT - 1);

  // Partial products of z (split at bit 12) and T (split at bit 9)
  localparam int VALUE_SPLIT = 12;
  localparam int MAGNITUDE_SPLIT = 9;
  localparam int VALUE_HIGH_WIDTH = OPERAND_WIDTH - VALUE_SPLIT;
  localparam int MAGNITUDE_HIGH_WIDTH = IQ_MAGNITUDE_WIDTH - MAGNITUDE_SPLIT;
  localparam int HIGH_HIGH_WIDTH = VALUE_HIGH_WIDTH + MAGNITUDE_HIGH_WIDTH + 1;
  localparam int HIGH_LOW_WIDTH = VALUE_HIGH_WIDTH + MAGNITUDE_SPLIT + 1;
  localparam int LOW_HIGH_WIDTH = VALUE_SPLIT + MAGNITUDE_HIGH_WIDTH;
  localparam int LOW_LOW_WIDTH = VALUE_SPLIT + MAGNITUDE_SPLIT;

  typedef logic [IQ_MAGNITUDE_WIDTH-1:0] magnitude_t;
  typedef logic signed [OPERAND_WIDTH-1:0] operand_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;

  // Four partial products of one mixer product
  typedef struct packed {
    logic signed [HIGH_HIGH_WIDTH-1:0] high_high;
    logic signed [HIGH_LOW_WIDTH-1:0]  high_low;
    logic [LOW_HIGH_WIDTH-1:0]         low_high;
    logic [LOW_LOW_WIDTH-1:0]          low_low;
  } parts_t;

  function automatic parts_t product_parts(input operand_t operand, input magnitude_t magnitude);
    logic signed [VALUE_HIGH_WIDTH-1:0] value_high;
    parts_t                             parts;

    value_high = operand[OPERAND_WIDTH-1:VALUE_SPLIT];
    parts.high_high = value_high * $signed({1'b0, magnitude[IQ_MAGNITUDE_WIDTH-1:MAGNITUDE_SPLIT]});
    parts.high_low = value_high * $signed({1'b0, magnitude[MAGNITUDE_SPLIT-1:0]});
    parts.low_high = operand[VALUE_SPLIT-1:0] * magnitude[IQ_MAGNITUDE_WIDTH-1:MAGNITUDE_SPLIT];
    parts.low_low = operand[VALUE_SPLIT-1:0] * magnitude[MAGNITUDE_SPLIT-1:0];
    return parts;
  endfunction

  // z T + 2^16 from the four parts
  function automatic product_t rounded_product(input parts_t parts);
    return (PRODUCT_WIDTH'(parts.high_high) <<< (VALUE_SPLIT + MAGNITUDE_SPLIT)) +
        (PRODUCT_WIDTH'(parts.high_low) <<< VALUE_SPLIT) +
        (PRODUCT_WIDTH'(parts.low_high) << MAGNITUDE_SPLIT) + PRODUCT_WIDTH'(parts.low_low) +
        PRODUCT_WIDTH'(MIX_ROUND);
  endfunction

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
  // Table phase and lookup
  // ==========================================================================

  // The sign of cos and -sin is moved onto z, so that each product has an
  // unsigned table operand and no negation follows a multiplier.
  iq_phase_t                             rounded_theta;
  logic       [IQ_TABLE_PHASE_WIDTH-1:0] table_phase;
  logic       [                     1:0] quadrant;
  magnitude_t                            sine;
  magnitude_t                            cosine;
  operand_t                              value;
  operand_t                              negated;
  logic                                  cos_negative;
  logic                                  sin_negative;

  magnitude_t                            s2_cos_r;
  magnitude_t                            s2_sin_r;
  operand_t                              s2_value_cos_r;
  operand_t                              s2_value_sin_r;

  assign rounded_theta = s1_theta_r + IQ_PHASE_WIDTH'(IQ_TABLE_ROUND);
  assign table_phase   = rounded_theta[IQ_PHASE_WIDTH-1-:IQ_TABLE_PHASE_WIDTH];
  assign quadrant      = table_phase[IQ_TABLE_PHASE_WIDTH-1-:2];

  gmb_iq_table u_table (
      .i_angle (table_phase[IQ_ANGLE_WIDTH-1:0]),
      .o_sine  (sine),
      .o_cosine(cosine)
  );

  assign value        = OPERAND_WIDTH'(s1_value_r);
  assign negated      = -value;
  assign cos_negative = quadrant[0] ^ quadrant[1];
  assign sin_negative = !quadrant[1];

  always_ff @(posedge i_clk) begin
    if (i_active[1]) begin
      s2_cos_r       <= quadrant[0] ? sine : cosine;
      s2_sin_r       <= quadrant[0] ? cosine : sine;
      s2_value_cos_r <= cos_negative ? negated : value;
      s2_value_sin_r <= sin_negative ? negated : value;
    end
  end

  // ==========================================================================
  // Mixer products
  // ==========================================================================

  // Each product is formed from four partial products, summed in the next
  // stage, so that no multiplier ends in a carry chain of the full product
  // width.
  parts_t s3_parts_i_r;
  parts_t s3_parts_q_r;

  always_ff @(posedge i_clk) begin
    if (i_active[2]) begin
      s3_parts_i_r <= product_parts(s2_value_cos_r, s2_cos_r);
      s3_parts_q_r <= product_parts(s2_value_sin_r, s2_sin_r);
    end
  end

  // ==========================================================================
  // Rounding
  // ==========================================================================

  // |z T| < 2^40, so the rounded product fits bits 40:17
  product_t rounded_i;
  product_t rounded_q;
  out_t     s4_mixed_i_r;
  out_t     s4_mixed_q_r;

  assign rounded_i = rounded_product(s3_parts_i_r);
  assign rounded_q = rounded_product(s3_parts_q_r);

  always_ff @(posedge i_clk) begin
    if (i_active[3]) begin
      s4_mixed_i_r <= rounded_i[IQ_MIX_SHIFT+:OUT_WIDTH];
      s4_mixed_q_r <= rounded_q[IQ_MIX_SHIFT+:OUT_WIDTH];
    end
  end

  assign o_mixed_i = s4_mixed_i_r;
  assign o_mixed_q = s4_mixed_q_r;

  // Bits that carry no information
  logic unused_bits;
  assign unused_bits = ^{
    i_sample[SAMPLE_INDEX_WIDTH-1:PHASE_SAMPLE_WIDTH],
    rounded_theta[IQ_PHASE_WIDTH-IQ_TABLE_PHASE_WIDTH-1:0],
    rounded_i[PRODUCT_WIDTH-1-:2],
    rounded_i[IQ_MIX_SHIFT-1:0],
    rounded_q[PRODUCT_WIDTH-1-:2],
    rounded_q[IQ_MIX_SHIFT-1:0]
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_sample_below_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active[0] |-> i_sample < SAMPLE_INDEX_WIDTH'(MAX_WINDOW));

  a_product_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active[3] |-> rounded_i[PRODUCT_WIDTH-1-:3] inside {3'b000, 3'b111} &&
                      rounded_q[PRODUCT_WIDTH-1-:3] inside {3'b000, 3'b111});

  // Operand registers hold without a token. The previous values and stage
  // bits are registered on the gated clock, because $stable against the
  // free-clock stage bits failed in simulation on a correct design.
  logic [            IQ_PHASE_WIDTH+OUT_WIDTH-1:0] phase_operands;
  logic [2*IQ_MAGNITUDE_WIDTH+2*OPERAND_WIDTH-1:0] lookup_operands;
  logic [                    2*$bits(parts_t)-1:0] products;
  logic [                         2*OUT_WIDTH-1:0] mixed;
  logic [            IQ_PHASE_WIDTH+OUT_WIDTH-1:0] phase_operands_before_r;
  logic [2*IQ_MAGNITUDE_WIDTH+2*OPERAND_WIDTH-1:0] lookup_operands_before_r;
  logic [                    2*$bits(parts_t)-1:0] products_before_r;
  logic [                         2*OUT_WIDTH-1:0] mixed_before_r;
  logic [                       IQ_MIX_STAGES-1:0] token_r;

  assign phase_operands  = {s1_theta_r, s1_value_r};
  assign lookup_operands = {s2_cos_r, s2_sin_r, s2_value_cos_r, s2_value_sin_r};
  assign products        = {s3_parts_i_r, s3_parts_q_r};
  assign mixed           = {s4_mixed_i_r, s4_mixed_q_r};

  always_ff @(posedge i_clk) begin
    phase_operands_before_r  <= phase_operands;
    lookup_operands_before_r <= lookup_operands;
    products_before_r        <= products;
    mixed_before_r           <= mixed;
    token_r                  <= i_active | {IQ_MIX_STAGES{!i_rst_n}};
  end

  a_phase_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !token_r[0] |-> phase_operands === phase_operands_before_r);

  a_lookup_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !token_r[1] |-> lookup_operands === lookup_operands_before_r);

  a_parts_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !token_r[2] |-> products === products_before_r);

  a_mixed_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !token_r[3] |-> mixed === mixed_before_r);
`endif

endmodule
