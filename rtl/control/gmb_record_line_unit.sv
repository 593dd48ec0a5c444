// ============================================================================
// gmb_record_line_unit.sv  Per-line products of the wide record check
// ============================================================================

module gmb_record_line_unit
  import gmb_pkg::*;
#(
    parameter  int ACC_WIDTH        = 52,
    localparam int LINES            = MAX_RECORD_LINES,
    localparam int GROUPS           = LINES / LINES_PER_GROUP,
    localparam int LINE_INDEX_WIDTH = $clog2(LINES),
    localparam int ABS_WIDTH        = SINE_WIDTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Passes
    input logic i_clear,
    input logic i_first,
    input logic i_second,

    // Record
    input logic                                  i_sixteen,
    input logic                                  i_diverging,
    input sine_t       [              LINES-1:0] i_sine,
    input sine_t       [              LINES-1:0] i_cosine,
    input sine_t                                 i_sine_tx,
    input logic signed [RECORD_SOURCE_WIDTH-1:0] i_source_x,
    input logic signed [RECORD_SOURCE_WIDTH-1:0] i_source_z,
    input logic        [     POSITION_WIDTH-1:0] i_xm,

    // Results
    output logic                        o_done,
    output logic                        o_norm_ok,
    output logic                        o_direction_ok,
    output logic signed [ACC_WIDTH-1:0] o_a_max        [GROUPS],
    output logic signed [ACC_WIDTH-1:0] o_a_min        [GROUPS],
    output logic signed [ACC_WIDTH-1:0] o_deficit,
    output logic                        o_deficit_valid,
    output logic        [ABS_WIDTH-1:0] o_s4           [GROUPS],
    output sine_t                       o_sine_max     [GROUPS],
    output sine_t                       o_sine_min     [GROUPS],
    output logic        [ABS_WIDTH-1:0] o_s5,
    output logic        [  ABS_WIDTH:0] o_dtx
);

  localparam int PRODUCT_WIDTH = 50;
  localparam int LOW_WIDTH = 16;
  localparam int OPERAND_WIDTH = 17;
  localparam int DIGITS = (OPERAND_WIDTH + 1) / 2;
  localparam int ROW_WIDTH = OPERAND_WIDTH + 1;
  localparam int PARTIAL_PRODUCT_WIDTH = 34;
  localparam int UPPER_WIDTH = PRODUCT_WIDTH - LOW_WIDTH;
  localparam int VALUE_WIDTH = PRODUCT_WIDTH;
  localparam int SPLIT_WIDTH = 25;
  localparam int MIDDLE_WIDTH = SPLIT_WIDTH - LOW_WIDTH;
  localparam int HIGH_WIDTH = VALUE_WIDTH - SPLIT_WIDTH;
  localparam int LOW_SUM_WIDTH = SPLIT_WIDTH + 4;
  localparam int CARRY_WIDTH = 4;
  localparam int NORM_WIDTH = 32;
  localparam logic [NORM_WIDTH-1:0] NORM_ONE = 1 << 30;
  localparam logic [NORM_WIDTH-1:0] NORM_TOLERANCE = 1 << 21;

  function automatic logic [ABS_WIDTH-1:0] magnitude(input sine_t value);
    return value[SINE_WIDTH-1] ? ABS_WIDTH'(-value) : ABS_WIDTH'(value);
  endfunction

  // Radix-4 digits
  typedef struct packed {
    logic negative;
    logic one;
    logic two;
  } digit_t;

  typedef digit_t [DIGITS-1:0] digits_t;

  function automatic digits_t recode(input logic [OPERAND_WIDTH-1:0] multiplier);
    logic    [OPERAND_WIDTH+1:0] bits;
    digits_t                     digits;
    bits = {multiplier[OPERAND_WIDTH-1], multiplier, 1'b0};
    for (int i = 0; i < DIGITS; i++) begin
      digits[i].negative = bits[2*i+2] && !(bits[2*i+1] && bits[2*i]);
      digits[i].one      = bits[2*i+1] ^ bits[2*i];
      digits[i].two      = bits[2*i+2] ? !bits[2*i+1] && !bits[2*i] : bits[2*i+1] && bits[2*i];
    end
    return digits;
  endfunction

  // Sum of the digit-selected rows. The ones that complete the negated rows
  // are gathered into one word.
  function automatic logic signed [PARTIAL_PRODUCT_WIDTH-1:0] digit_product(
      input logic signed [OPERAND_WIDTH-1:0] multiplicand, input digits_t digits);
    logic signed [            ROW_WIDTH-1:0] row;
    logic signed [PARTIAL_PRODUCT_WIDTH-1:0] correction;
    logic signed [PARTIAL_PRODUCT_WIDTH-1:0] sum;
    correction = '0;
    sum        = '0;
    for (int i = 0; i < DIGITS; i++) begin
      if (digits[i].two) begin
        row = {multiplicand, 1'b0};
      end else if (digits[i].one) begin
        row = ROW_WIDTH'(multiplicand);
      end else begin
        row = '0;
      end
      if (digits[i].negative) begin
        row = ~row;
      end
      sum = sum + (PARTIAL_PRODUCT_WIDTH'(row) <<< (2 * i));
      correction[2*i] = digits[i].negative;
    end
    return sum + correction;
  endfunction


  // One signed product per cycle over the lines: sigma^2 and gamma^2 for
  // the norm, sigma Xv + gamma Zv for A, and in a second pass
  // Xm |sigma| + sigma Xv + gamma Zv for the deficit bound. The operands
  // are registered, the two partial products and the product are
  // registered, and the sums are formed in the third and fourth stages.
  typedef enum logic [2:0] {
    OP_SINE_SQUARE,
    OP_COSINE_SQUARE,
    OP_SINE_X,
    OP_COSINE_Z,
    OP_SINE_XM
  } op_e;

  typedef struct packed {
    logic                        valid;
    logic                        second;
    logic [LINE_INDEX_WIDTH-1:0] line;
    op_e                         op;
  } product_tag_t;

  logic                                     lines_run_r;
  logic                                     lines_second_r;
  logic                                     lines_done_r;
  logic         [     LINE_INDEX_WIDTH-1:0] line_r;
  op_e                                      op_r;
  product_tag_t                             tag_a_r;
  product_tag_t                             tag_b_r;
  product_tag_t                             tag_p_r;
  logic signed  [                     16:0] operand_a_next;
  logic signed  [                     32:0] operand_b_next;
  logic signed  [                     16:0] operand_a_low_r;
  logic signed  [                     16:0] operand_a_high_r;
  digits_t                                  digits_low_r;
  digits_t                                  digits_high_r;
  logic signed  [PARTIAL_PRODUCT_WIDTH-1:0] partial_low_r;
  logic signed  [PARTIAL_PRODUCT_WIDTH-1:0] partial_high_r;
  logic signed  [        PRODUCT_WIDTH-1:0] product_r;
  logic signed  [          UPPER_WIDTH-1:0] product_upper;
  logic         [           NORM_WIDTH-1:0] square_r;
  logic         [           NORM_WIDTH-1:0] norm_sum;
  logic         [     LINE_GROUP_WIDTH-1:0] a_group;
  logic                                     last_line;
  logic         [     LINE_INDEX_WIDTH-1:0] lines_last;

  assign lines_last = i_sixteen ? LINE_INDEX_WIDTH'(LINES - 1) : LINE_INDEX_WIDTH'(7);
  assign last_line  = (line_r == lines_last);

  // Line results
  logic                               norm_ok_r;
  logic                               direction_ok_r;
  logic signed [       ACC_WIDTH-1:0] a_max_r         [GROUPS];
  logic signed [       ACC_WIDTH-1:0] a_min_r         [GROUPS];
  logic signed [       ACC_WIDTH-1:0] deficit_r;
  logic                               deficit_valid_r;
  logic        [       ABS_WIDTH-1:0] s4_r            [GROUPS];
  sine_t                              sine_max_r      [GROUPS];
  sine_t                              sine_min_r      [GROUPS];
  logic        [       ABS_WIDTH-1:0] s5_r;
  logic        [         ABS_WIDTH:0] dtx_r;
  logic        [       ABS_WIDTH-1:0] select_abs;
  logic                               sine_valid_r;
  sine_t                              sine_r;
  logic        [LINE_INDEX_WIDTH-1:0] sine_line_r;
  logic        [       ABS_WIDTH-1:0] line_abs;
  logic        [         ABS_WIDTH:0] line_dtx;
  logic        [LINE_GROUP_WIDTH-1:0] line_group;

  // The sine extremes take the line's sine one cycle after its first
  // product is issued, well before the pass ends.
  assign select_abs = magnitude(i_sine[line_r]);
  assign line_abs = magnitude(sine_r);
  assign line_dtx = (sine_r > i_sine_tx) ? 17'(sine_r) - 17'(i_sine_tx) :
      17'(i_sine_tx) - 17'(sine_r);
  assign line_group = LINE_GROUP_WIDTH'(sine_line_r >> 2);

  // Line sequencer, operand select and product
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_run_r    <= 1'b0;
      lines_second_r <= 1'b0;
      lines_done_r   <= 1'b0;
      line_r         <= '0;
      op_r           <= OP_SINE_SQUARE;
      tag_a_r        <= '0;
      tag_b_r        <= '0;
      tag_p_r        <= '0;
      sine_valid_r   <= 1'b0;
    end else begin
      tag_a_r.valid <= lines_run_r;
      tag_b_r       <= tag_a_r;
      tag_p_r       <= tag_b_r;
      sine_valid_r  <= lines_run_r && !lines_second_r && op_r == OP_SINE_SQUARE;
      if (i_clear) begin
        lines_done_r <= 1'b0;
      end
      if (i_first) begin
        lines_run_r    <= 1'b1;
        lines_second_r <= 1'b0;
        line_r         <= '0;
        op_r           <= OP_SINE_SQUARE;
      end else if (i_second && !lines_run_r && !lines_second_r) begin
        lines_run_r    <= 1'b1;
        lines_second_r <= 1'b1;
        line_r         <= '0;
        op_r           <= OP_SINE_XM;
      end else if (lines_run_r) begin
        tag_a_r.second <= lines_second_r;
        tag_a_r.line   <= line_r;
        tag_a_r.op     <= op_r;
        case (op_r)
          OP_SINE_SQUARE:   op_r <= OP_COSINE_SQUARE;
          OP_COSINE_SQUARE: op_r <= OP_SINE_X;
          OP_SINE_X:        op_r <= OP_COSINE_Z;
          OP_SINE_XM:       op_r <= OP_SINE_X;
          default: begin
            op_r   <= lines_second_r ? OP_SINE_XM : OP_SINE_SQUARE;
            line_r <= line_r + 1'b1;
            if (last_line) begin
              lines_run_r <= 1'b0;
            end
          end
        endcase
      end
      if (tag_p_r.valid && tag_p_r.op == OP_COSINE_Z && tag_p_r.line == lines_last) begin
        lines_done_r <= 1'b1;
      end
      if (i_second && !lines_run_r && !lines_second_r) begin
        lines_done_r <= 1'b0;
      end
    end
  end

  always_comb begin
    case (op_r)
      OP_SINE_SQUARE: begin
        operand_a_next = 17'(i_sine[line_r]);
        operand_b_next = 33'(i_sine[line_r]);
      end
      OP_COSINE_SQUARE: begin
        operand_a_next = 17'(i_cosine[line_r]);
        operand_b_next = 33'(i_cosine[line_r]);
      end
      OP_SINE_X: begin
        operand_a_next = 17'(i_sine[line_r]);
        operand_b_next = 33'(i_source_x);
      end
      OP_COSINE_Z: begin
        operand_a_next = 17'(i_cosine[line_r]);
        operand_b_next = 33'(i_source_z);
      end
      default: begin
        operand_a_next = $signed({1'b0, select_abs});
        operand_b_next = $signed({13'd0, i_xm});
      end
    endcase
  end

  // One copy of the first operand for each partial product, to halve the
  // fan-out of its bits into the digit selects. The high copy loads in
  // every cycle, so that synthesis does not join it with the low copy. Its
  // input holds still between passes. The second operand is registered as
  // the radix-4 digits of its low 16 and high 17 bits, so that the partial
  // product stage starts from registered digit selects. Synthesis recodes a
  // written product inside that stage, and the recoder's fan-out left the
  // stage short of the clock in the large build.
  always_ff @(posedge i_clk) begin
    if (lines_run_r && !lines_second_r && op_r == OP_SINE_SQUARE) begin
      sine_r      <= i_sine[line_r];
      sine_line_r <= line_r;
    end
    if (lines_run_r) begin
      operand_a_low_r <= operand_a_next;
      digits_low_r    <= recode({1'b0, operand_b_next[LOW_WIDTH-1:0]});
      digits_high_r   <= recode(operand_b_next[32:LOW_WIDTH]);
    end
    operand_a_high_r <= operand_a_next;
    if (tag_a_r.valid) begin
      partial_low_r  <= digit_product(operand_a_low_r, digits_low_r);
      partial_high_r <= digit_product(operand_a_high_r, digits_high_r);
    end
    if (tag_b_r.valid) begin
      product_r <= {product_upper, partial_low_r[LOW_WIDTH-1:0]};
    end
  end

  // Partial products joined
  assign product_upper = partial_high_r + UPPER_WIDTH'($signed(
      partial_low_r[PARTIAL_PRODUCT_WIDTH-1:LOW_WIDTH]
  ));

  // Line sum in halves
  // T = base + sigma Xv + gamma Zv, with the base Xm |sigma| in the second
  // pass, gives A = -T and U = T. T and its compares with the held extremes
  // are split at bit SPLIT_WIDTH: the low halves are summed beside the
  // product in the third stage, where gamma Zv is still two partial
  // products, and the high halves take their carries in the fourth. The
  // operands are at most 2^15 and 2^31 in size, so every sum fits the
  // product width.
  typedef logic signed [LOW_SUM_WIDTH-1:0] low_sum_t;
  typedef logic signed [HIGH_WIDTH-1:0] high_t;
  typedef logic signed [CARRY_WIDTH-1:0] carry_t;

  function automatic carry_t carry(input low_sum_t value);
    return carry_t'(value >>> SPLIT_WIDTH);
  endfunction

  logic        [LINE_GROUP_WIDTH-1:0] held_group;
  logic signed [     VALUE_WIDTH-1:0] max_held_r;
  logic signed [     VALUE_WIDTH-1:0] min_held_r;
  logic signed [     VALUE_WIDTH-1:0] deficit_held;
  logic signed [     VALUE_WIDTH-1:0] line_base_r;
  high_t                              base_high;
  high_t                              sx_high;
  low_sum_t                           base_low;
  low_sum_t                           sx_low;
  low_sum_t                           cz_low;
  low_sum_t                           cz_middle;
  carry_t                             cz_carry;
  low_sum_t                           max_held_low;
  low_sum_t                           min_held_low;
  low_sum_t                           deficit_held_low;
  low_sum_t                           line_low;
  low_sum_t                           a_low;
  low_sum_t                           max_low;
  low_sum_t                           min_low;
  low_sum_t                           deficit_low;
  low_sum_t                           positive_low;
  high_t                              line_high_r;
  high_t                              max_high_r;
  high_t                              min_high_r;
  high_t                              deficit_high_r;
  logic        [     SPLIT_WIDTH-1:0] line_low_r;
  logic        [     SPLIT_WIDTH-1:0] a_low_r;
  carry_t                             line_carry_r;
  carry_t                             a_carry_r;
  carry_t                             max_carry_r;
  carry_t                             min_carry_r;
  carry_t                             deficit_carry_r;
  carry_t                             positive_carry_r;
  high_t                              cz_high;
  high_t                              u_high;
  high_t                              a_high;
  high_t                              max_high;
  high_t                              min_high;
  high_t                              deficit_high;
  high_t                              positive_high;
  logic signed [       ACC_WIDTH-1:0] a_value;
  logic signed [       ACC_WIDTH-1:0] u_value;

  // Extremes of the line's group and the base, taken in the second stage,
  // where the fourth holds Xm |sigma| of the line in the second pass. The
  // line before updates the extremes two cycles ahead of that.
  assign held_group = LINE_GROUP_WIDTH'(tag_a_r.line >> 2);

  always_ff @(posedge i_clk) begin
    if (tag_a_r.valid && tag_a_r.op == OP_COSINE_Z) begin
      max_held_r  <= VALUE_WIDTH'(a_max_r[held_group]);
      min_held_r  <= VALUE_WIDTH'(a_min_r[held_group]);
      line_base_r <= tag_a_r.second ? product_r : '0;
    end
  end

  assign a_group          = LINE_GROUP_WIDTH'(tag_p_r.line >> 2);
  assign deficit_held     = VALUE_WIDTH'(deficit_r);

  // Third stage, low halves
  // The low half of gamma Zv is taken as its two partial products. Their
  // own carry out of the low half is also in the product of the fourth
  // stage, so it is taken off each carry here.
  assign base_low         = low_sum_t'({1'b0, line_base_r[SPLIT_WIDTH-1:0]});
  assign sx_low           = low_sum_t'({1'b0, product_r[SPLIT_WIDTH-1:0]});
  assign cz_low           = low_sum_t'({1'b0, partial_low_r[SPLIT_WIDTH-1:0]});
  assign cz_middle        = low_sum_t'({1'b0, partial_high_r[MIDDLE_WIDTH-1:0], LOW_WIDTH'(0)});
  assign cz_carry         = carry(cz_low + cz_middle);
  assign max_held_low     = low_sum_t'({1'b0, max_held_r[SPLIT_WIDTH-1:0]});
  assign min_held_low     = low_sum_t'({1'b0, min_held_r[SPLIT_WIDTH-1:0]});
  assign deficit_held_low = low_sum_t'({1'b0, deficit_held[SPLIT_WIDTH-1:0]});
  assign base_high        = line_base_r[VALUE_WIDTH-1:SPLIT_WIDTH];
  assign sx_high          = product_r[VALUE_WIDTH-1:SPLIT_WIDTH];

  // Each sum is written whole, so that none waits for another
  assign line_low         = base_low + sx_low + cz_low + cz_middle;
  assign a_low            = -base_low - sx_low - cz_low - cz_middle;
  assign max_low          = max_held_low + base_low + sx_low + cz_low + cz_middle;
  assign min_low          = min_held_low + base_low + sx_low + cz_low + cz_middle - low_sum_t'(1);
  assign deficit_low      = deficit_held_low - base_low - sx_low - cz_low - cz_middle;
  assign positive_low     = base_low + sx_low + cz_low + cz_middle - low_sum_t'(1);

  always_ff @(posedge i_clk) begin
    if (tag_b_r.valid && tag_b_r.op == OP_COSINE_Z) begin
      line_high_r      <= base_high + sx_high;
      max_high_r       <= max_held_r[VALUE_WIDTH-1:SPLIT_WIDTH] + base_high + sx_high;
      min_high_r       <= min_held_r[VALUE_WIDTH-1:SPLIT_WIDTH] + base_high + sx_high;
      deficit_high_r   <= deficit_held[VALUE_WIDTH-1:SPLIT_WIDTH] - base_high - sx_high;
      line_low_r       <= line_low[SPLIT_WIDTH-1:0];
      a_low_r          <= a_low[SPLIT_WIDTH-1:0];
      line_carry_r     <= carry(line_low) - cz_carry;
      a_carry_r        <= carry(a_low) + cz_carry;
      max_carry_r      <= carry(max_low) - cz_carry;
      min_carry_r      <= carry(min_low) - cz_carry;
      deficit_carry_r  <= carry(deficit_low) + cz_carry;
      positive_carry_r <= carry(positive_low) - cz_carry;
    end
  end

  // Fourth stage, high halves
  assign cz_high = product_r[VALUE_WIDTH-1:SPLIT_WIDTH];
  assign u_high = line_high_r + cz_high + high_t'(line_carry_r);
  assign a_high = -line_high_r - cz_high + high_t'(a_carry_r);
  assign max_high = max_high_r + cz_high + high_t'(max_carry_r);
  assign min_high = min_high_r + cz_high + high_t'(min_carry_r);
  assign deficit_high = deficit_high_r - cz_high + high_t'(deficit_carry_r);
  assign positive_high = line_high_r + cz_high + high_t'(positive_carry_r);
  assign a_value = ACC_WIDTH'($signed({a_high, a_low_r}));
  assign u_value = ACC_WIDTH'($signed({u_high, line_low_r}));

  // sigma^2 and gamma^2 are at most 2^30, so V4 needs only the low bits
  assign norm_sum = square_r + product_r[NORM_WIDTH-1:0];

  always_ff @(posedge i_clk) begin
    if (i_first) begin
      norm_ok_r       <= 1'b1;
      direction_ok_r  <= 1'b1;
      deficit_valid_r <= 1'b0;
      s5_r            <= magnitude(i_sine_tx);
      dtx_r           <= '0;
    end else begin
      // Sine extremes once per line
      if (sine_valid_r) begin
        if (sine_line_r[1:0] == 2'd0) begin
          s4_r[line_group]       <= line_abs;
          sine_max_r[line_group] <= sine_r;
          sine_min_r[line_group] <= sine_r;
        end else begin
          if (line_abs > s4_r[line_group]) begin
            s4_r[line_group] <= line_abs;
          end
          if (sine_r > sine_max_r[line_group]) begin
            sine_max_r[line_group] <= sine_r;
          end
          if (sine_r < sine_min_r[line_group]) begin
            sine_min_r[line_group] <= sine_r;
          end
        end
        if (line_abs > s5_r) begin
          s5_r <= line_abs;
        end
        if (line_dtx > dtx_r) begin
          dtx_r <= line_dtx;
        end
        if (line_abs > ABS_WIDTH'(SINE_LIMIT_45)) begin
          direction_ok_r <= 1'b0;
        end
      end

      if (tag_p_r.valid) begin
        case (tag_p_r.op)
          OP_SINE_SQUARE: square_r <= product_r[NORM_WIDTH-1:0];
          OP_COSINE_SQUARE: begin
            // V4 and, for a diverging record, a direction no longer than one
            if (norm_sum < NORM_ONE - NORM_TOLERANCE || norm_sum > NORM_ONE + NORM_TOLERANCE) begin
              norm_ok_r <= 1'b0;
            end
            if (i_diverging && norm_sum > NORM_ONE) begin
              norm_ok_r <= 1'b0;
            end
          end
          OP_COSINE_Z: begin
            if (!tag_p_r.second) begin
              // A = -(sigma Xv + gamma Zv), at least 0 for a diverging record
              if (i_diverging && !positive_high[HIGH_WIDTH-1]) begin
                direction_ok_r <= 1'b0;
              end
              if (tag_p_r.line[1:0] == 2'd0 || max_high[HIGH_WIDTH-1]) begin
                a_max_r[a_group] <= a_value;
              end
              if (tag_p_r.line[1:0] == 2'd0 || !min_high[HIGH_WIDTH-1]) begin
                a_min_r[a_group] <= a_value;
              end
            end else begin
              // Xm |sigma| - A
              if (!deficit_valid_r || deficit_high[HIGH_WIDTH-1]) begin
                deficit_r <= u_value;
              end
              deficit_valid_r <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign o_done          = lines_done_r && !lines_run_r;
  assign o_norm_ok       = norm_ok_r;
  assign o_direction_ok  = direction_ok_r;
  assign o_a_max         = a_max_r;
  assign o_a_min         = a_min_r;
  assign o_deficit       = deficit_r;
  assign o_deficit_valid = deficit_valid_r;
  assign o_s4            = s4_r;
  assign o_sine_max      = sine_max_r;
  assign o_sine_min      = sine_min_r;
  assign o_s5            = s5_r;
  assign o_dtx           = dtx_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_first |-> !lines_run_r && !tag_a_r.valid && !tag_b_r.valid && !tag_p_r.valid);

  a_sine_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lines_done_r |-> !sine_valid_r);

  a_product_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_a_r.valid |-> ##2 tag_p_r.valid && tag_p_r.line == $past(
      tag_a_r.line, 2
  ) && tag_p_r.op == $past(
      tag_a_r.op, 2
  ));

  a_line_base_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_a_r.valid && tag_a_r.op == OP_COSINE_Z && tag_a_r.second |-> tag_p_r.valid &&
      tag_p_r.op == OP_SINE_XM && tag_p_r.line == tag_a_r.line);

  a_line_sum_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_b_r.valid && tag_b_r.op == OP_COSINE_Z |-> tag_p_r.valid && tag_p_r.op == OP_SINE_X &&
      tag_p_r.line == tag_b_r.line && tag_p_r.second == tag_b_r.second);

  a_line_sum_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_p_r.valid && tag_p_r.op == OP_COSINE_Z |->
      u_value == ACC_WIDTH'($past(
      line_base_r
  )) + ACC_WIDTH'($past(
      product_r
  )) + ACC_WIDTH'(product_r) && a_value == -u_value);

  a_extremes_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_p_r.valid && tag_p_r.op == OP_COSINE_Z && !tag_p_r.second && tag_p_r.line[1:0] != 2'd0
      |-> max_high[HIGH_WIDTH-1] == (a_value > a_max_r[a_group]) &&
      !min_high[HIGH_WIDTH-1] == (a_value < a_min_r[a_group]));

  a_deficit_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_p_r.valid && tag_p_r.op == OP_COSINE_Z && tag_p_r.second && deficit_valid_r
      |-> deficit_high[HIGH_WIDTH-1] == (u_value > deficit_r));

  a_direction_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_p_r.valid && tag_p_r.op == OP_COSINE_Z |-> !positive_high[HIGH_WIDTH-1] == (a_value < 0));

  a_partials_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lines_run_r |-> ##2 partial_low_r == $past(
      PARTIAL_PRODUCT_WIDTH'(operand_a_next * $signed({1'b0, operand_b_next[LOW_WIDTH-1:0]})), 2
  ) && partial_high_r == $past(
      PARTIAL_PRODUCT_WIDTH'(operand_a_next * $signed(operand_b_next[32:LOW_WIDTH])), 2
  ));

  a_product_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lines_run_r |-> ##3 product_r == $past(
      PRODUCT_WIDTH'(operand_a_next * operand_b_next), 3
  ));
`endif

endmodule
