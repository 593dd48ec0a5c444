// ============================================================================
// gmb_corrector_lane.sv  Gain, overlap and compounding pipeline of one lane
// ============================================================================

module gmb_corrector_lane
  import gmb_pkg::*;
#(
    parameter  bit COMBINE           = 1'b1,
    localparam int TABLE_VALUE_WIDTH = DEPTH_WEIGHT_WIDTH + 1,
    localparam int FRACTION_WIDTH    = TABLE_STEP_SHIFT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry
    input logic                                i_take,
    input logic                                i_table_load,
    input lane_entry_t                         i_entry,
    input sum_t                                i_value,
    input logic signed [TABLE_VALUE_WIDTH-1:0] i_low,
    input logic signed [TABLE_VALUE_WIDTH-1:0] i_high,
    input logic        [   FRACTION_WIDTH-1:0] i_fraction,

    // First and second stages, where the store is accessed
    output logic        o_s1_valid,
    output lane_entry_t o_s1_entry,
    output out_t        o_s1_saturated,
    output logic        o_s2_valid,
    output lane_entry_t o_s2_entry,
    input  out_t        i_partial,

    // Last stage
    output logic        o_s5_valid,
    output lane_entry_t o_s5_entry,
    output out_t        o_result,
    output out_t        o_kept_value,
    output logic        o_busy,
    output logic        o_orphan_busy
);

  localparam int STEP_PRODUCT_WIDTH = TABLE_VALUE_WIDTH + FRACTION_WIDTH + 1;

  // Split products: gain mode cuts V at bit 14, overlap mode cuts A - B at 15
  localparam int GAIN_SPLIT = GAIN_FRAC;
  localparam int WEIGHT_SPLIT = 15;
  localparam int DIFF_WIDTH = OUT_WIDTH + 1;
  localparam int X_LOW_WIDTH = WEIGHT_SPLIT;
  localparam int X_HIGH_WIDTH = SUM_WIDTH - GAIN_SPLIT;
  localparam int Y_LOW_WIDTH = DEPTH_WEIGHT_WIDTH;
  localparam int LOW_PRODUCT_WIDTH = X_LOW_WIDTH + Y_LOW_WIDTH;
  localparam int LOW_WEIGHT_SPLIT = 9;
  localparam int LOWER_PRODUCT_WIDTH = X_LOW_WIDTH + LOW_WEIGHT_SPLIT;
  localparam int UPPER_PRODUCT_WIDTH = X_LOW_WIDTH + Y_LOW_WIDTH - LOW_WEIGHT_SPLIT;
  localparam int HIGH_PRODUCT_WIDTH = X_HIGH_WIDTH + TABLE_VALUE_WIDTH;
  localparam int LOW_ROUNDED_WIDTH = LOW_PRODUCT_WIDTH - GAIN_SPLIT + 1;
  localparam int RESULT_WIDTH = 32;

  localparam logic signed [RESULT_WIDTH-1:0] OUT_MAX = (1 << (OUT_WIDTH - 1)) - 1;
  localparam logic signed [RESULT_WIDTH-1:0] OUT_MIN = -(1 << (OUT_WIDTH - 1));

  typedef logic signed [TABLE_VALUE_WIDTH-1:0] table_value_t;

  function automatic out_t saturate(input logic signed [RESULT_WIDTH-1:0] value);
    if (value > OUT_MAX) begin
      return OUT_MAX[OUT_WIDTH-1:0];
    end else if (value < OUT_MIN) begin
      return OUT_MIN[OUT_WIDTH-1:0];
    end
    return value[OUT_WIDTH-1:0];
  endfunction

  function automatic logic weighted(input lane_op_t op);
    return (op == LANE_GAIN) || (op == LANE_COMBINE);
  endfunction

  // ==========================================================================
  // Stages
  // ==========================================================================

  logic                                   s1_valid_r;
  lane_entry_t                            s1_entry_r;
  sum_t                                   s1_value_r;
  table_value_t                           s1_low_r;
  table_value_t                           s1_step_r;
  logic         [     FRACTION_WIDTH-1:0] s1_fraction_r;

  logic                                   s2_valid_r;
  lane_entry_t                            s2_entry_r;
  sum_t                                   s2_value_r;
  out_t                                   s2_a_r;
  table_value_t                           s2_low_r;
  logic signed  [ STEP_PRODUCT_WIDTH-1:0] s2_product_r;

  logic                                   s3_valid_r;
  lane_entry_t                            s3_entry_r;
  table_value_t                           s3_weight_r;
  logic         [        X_LOW_WIDTH-1:0] s3_x_low_r;
  logic signed  [       X_HIGH_WIDTH-1:0] s3_x_high_r;
  sum_t                                   s3_addend_r;

  logic                                   s4_valid_r;
  lane_entry_t                            s4_entry_r;
  logic         [LOWER_PRODUCT_WIDTH-1:0] s4_low_lower_r;
  logic         [UPPER_PRODUCT_WIDTH-1:0] s4_low_upper_r;
  logic signed  [ HIGH_PRODUCT_WIDTH-1:0] s4_high_r;
  sum_t                                   s4_addend_r;

  logic                                   s5_valid_r;
  lane_entry_t                            s5_entry_r;
  logic signed  [       RESULT_WIDTH-1:0] s5_rounded_r;
  sum_t                                   s5_addend_r;

  out_t                                   s1_saturated;
  table_value_t                           rounded_step;
  logic signed  [         DIFF_WIDTH-1:0] difference;
  logic         [    LOW_PRODUCT_WIDTH:0] low_sum;
  logic         [  LOW_ROUNDED_WIDTH-1:0] low_rounded;
  logic                                   s5_adds;
  logic signed  [       RESULT_WIDTH-1:0] result;

  assign s1_saturated = saturate(RESULT_WIDTH'(s1_value_r));
  assign rounded_step = table_value_t'((s2_product_r + $signed(
      STEP_PRODUCT_WIDTH'(128)
  )) >>> TABLE_STEP_SHIFT);
  assign difference = DIFF_WIDTH'(s2_a_r) - DIFF_WIDTH'(i_partial);

  assign low_sum = (LOW_PRODUCT_WIDTH + 1)'(s4_low_lower_r) +
      ((LOW_PRODUCT_WIDTH + 1)'(s4_low_upper_r) << LOW_WEIGHT_SPLIT);

  always_comb begin
    if (s4_entry_r.op == LANE_COMBINE) begin
      low_rounded = LOW_ROUNDED_WIDTH'((low_sum + (LOW_PRODUCT_WIDTH + 1)'(1 << (WEIGHT_SPLIT - 1)))
                                       >> WEIGHT_SPLIT);
    end else begin
      low_rounded = LOW_ROUNDED_WIDTH'((low_sum + (LOW_PRODUCT_WIDTH + 1)'(1 << (GAIN_SPLIT - 1)))
                                       >> GAIN_SPLIT);
    end
  end

  // A gain sample that only carries the stored partial to the output (a
  // flush) does not add it.
  assign s5_adds = (s5_entry_r.op != LANE_GAIN) || s5_entry_r.add;
  assign result  = s5_rounded_r + (s5_adds ? RESULT_WIDTH'(s5_addend_r) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_take;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    // Entry and table step
    if (i_take) begin
      s1_entry_r <= i_entry;
      s1_value_r <= i_value;
      if (i_table_load) begin
        s1_low_r      <= i_low;
        s1_step_r     <= i_high - i_low;
        s1_fraction_r <= i_fraction;
      end
    end

    // Step times fraction, own line saturated
    if (s1_valid_r) begin
      s2_entry_r <= s1_entry_r;
      s2_value_r <= s1_value_r;
      s2_a_r     <= s1_saturated;
      if (weighted(s1_entry_r.op)) begin
        s2_low_r     <= s1_low_r;
        s2_product_r <= s1_step_r * $signed({1'b0, s1_fraction_r});
      end
    end

    // Interpolated weight and product operands
    if (s2_valid_r) begin
      s3_entry_r <= s2_entry_r;
      case (s2_entry_r.op)
        LANE_GAIN: begin
          s3_weight_r <= s2_low_r + rounded_step;
          s3_x_low_r  <= X_LOW_WIDTH'(s2_value_r[GAIN_SPLIT-1:0]);
          s3_x_high_r <= s2_value_r[SUM_WIDTH-1:GAIN_SPLIT];
          s3_addend_r <= s2_entry_r.read ? SUM_WIDTH'(i_partial) : '0;
        end
        LANE_COMBINE: begin
          if (COMBINE) begin
            s3_weight_r <= s2_low_r + rounded_step;
            s3_x_low_r  <= difference[WEIGHT_SPLIT-1:0];
            s3_x_high_r <= X_HIGH_WIDTH'($signed(difference[DIFF_WIDTH-1:WEIGHT_SPLIT]));
            s3_addend_r <= SUM_WIDTH'(i_partial);
          end
        end
        LANE_PASS: begin
          s3_addend_r <= s2_value_r;
        end
        default: ;
      endcase
    end

    // Split products. The low product is formed in two parts, on the weight
    // bits below and above LOW_WEIGHT_SPLIT, and summed in the next stage,
    // which passes the addend on to the output register. No stage then
    // holds more than two carry chains in a row.
    if (s3_valid_r) begin
      s4_entry_r  <= s3_entry_r;
      s4_addend_r <= s3_addend_r;
      if (weighted(s3_entry_r.op)) begin
        s4_low_lower_r <= s3_x_low_r * s3_weight_r[LOW_WEIGHT_SPLIT-1:0];
        s4_low_upper_r <= s3_x_low_r * s3_weight_r[Y_LOW_WIDTH-1:LOW_WEIGHT_SPLIT];
        s4_high_r      <= s3_x_high_r * s3_weight_r;
      end
    end

    // Rounded sum
    if (s4_valid_r) begin
      s5_entry_r  <= s4_entry_r;
      s5_addend_r <= s4_addend_r;
      if (s4_entry_r.op == LANE_PASS) begin
        s5_rounded_r <= '0;
      end else begin
        s5_rounded_r <= RESULT_WIDTH'(s4_high_r) + RESULT_WIDTH'($signed({1'b0, low_rounded}));
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_s1_valid = s1_valid_r;
  assign o_s1_entry = s1_entry_r;
  assign o_s1_saturated = s1_saturated;
  assign o_s2_valid = s2_valid_r;
  assign o_s2_entry = s2_entry_r;
  assign o_s5_valid = s5_valid_r;
  assign o_s5_entry = s5_entry_r;
  assign o_result = saturate(result);
  assign o_kept_value = s5_addend_r[OUT_WIDTH-1:0];
  assign o_busy = s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r || s5_valid_r;
  assign o_orphan_busy  = (s1_valid_r && s1_entry_r.orphan) || (s2_valid_r && s2_entry_r.orphan) ||
      (s3_valid_r && s3_entry_r.orphan) || (s4_valid_r && s4_entry_r.orphan) ||
      (s5_valid_r && s5_entry_r.orphan);

  // The kept value is the stored partial, which fits 24 bits
  logic unused_addend_bits;
  assign unused_addend_bits = ^s5_addend_r[SUM_WIDTH-1:OUT_WIDTH];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_combine_only_with_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take |-> COMBINE || i_entry.op != LANE_COMBINE);

  a_table_with_weighted_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_table_load |-> i_take && weighted(
      i_entry.op
  ));

  a_add_only_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take && i_entry.add |-> i_entry.read);
`endif

endmodule
