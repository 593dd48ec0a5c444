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
  localparam logic [ACC_WIDTH-1:0] NORM_ONE = ACC_WIDTH'(1 << 30);
  localparam logic [ACC_WIDTH-1:0] NORM_TOLERANCE = ACC_WIDTH'(1 << 21);
  localparam logic signed [ACC_WIDTH-1:0] ZERO = '0;

  function automatic logic [ABS_WIDTH-1:0] magnitude(input sine_t value);
    return value[SINE_WIDTH-1] ? ABS_WIDTH'(-value) : ABS_WIDTH'(value);
  endfunction


  // One signed product per cycle over the lines: sigma^2 and gamma^2 for
  // the norm, sigma Xv + gamma Zv for A, and in a second pass
  // Xm |sigma| + sigma Xv + gamma Zv for the deficit bound. The operands
  // are registered, the product is registered, and the sums are formed in
  // the third stage.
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

  logic                                lines_run_r;
  logic                                lines_second_r;
  logic                                lines_done_r;
  logic         [LINE_INDEX_WIDTH-1:0] line_r;
  op_e                                 op_r;
  product_tag_t                        tag_a_r;
  product_tag_t                        tag_p_r;
  logic signed  [                16:0] operand_a_r;
  logic signed  [                32:0] operand_b_r;
  logic signed  [   PRODUCT_WIDTH-1:0] product_r;
  logic signed  [       ACC_WIDTH-1:0] acc_r;
  logic signed  [       ACC_WIDTH-1:0] acc_sum;
  logic signed  [       ACC_WIDTH-1:0] a_value;
  logic         [LINE_GROUP_WIDTH-1:0] a_group;
  logic                                last_line;
  logic         [LINE_INDEX_WIDTH-1:0] lines_last;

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
  logic        [       ABS_WIDTH-1:0] line_abs;
  logic        [         ABS_WIDTH:0] line_dtx;
  logic        [LINE_GROUP_WIDTH-1:0] line_group;

  assign line_abs = magnitude(i_sine[line_r]);
  assign line_dtx = (i_sine[line_r] > i_sine_tx) ? 17'(i_sine[line_r]) - 17'(i_sine_tx) :
      17'(i_sine_tx) - 17'(i_sine[line_r]);
  assign line_group = LINE_GROUP_WIDTH'(line_r >> 2);

  // Line sequencer, operand select and product
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_run_r    <= 1'b0;
      lines_second_r <= 1'b0;
      lines_done_r   <= 1'b0;
      line_r         <= '0;
      op_r           <= OP_SINE_SQUARE;
      tag_a_r        <= '0;
      tag_p_r        <= '0;
    end else begin
      tag_a_r.valid <= lines_run_r;
      tag_p_r       <= tag_a_r;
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

  always_ff @(posedge i_clk) begin
    if (lines_run_r) begin
      case (op_r)
        OP_SINE_SQUARE: begin
          operand_a_r <= 17'(i_sine[line_r]);
          operand_b_r <= 33'(i_sine[line_r]);
        end
        OP_COSINE_SQUARE: begin
          operand_a_r <= 17'(i_cosine[line_r]);
          operand_b_r <= 33'(i_cosine[line_r]);
        end
        OP_SINE_X: begin
          operand_a_r <= 17'(i_sine[line_r]);
          operand_b_r <= 33'(i_source_x);
        end
        OP_COSINE_Z: begin
          operand_a_r <= 17'(i_cosine[line_r]);
          operand_b_r <= 33'(i_source_z);
        end
        default: begin
          operand_a_r <= $signed({1'b0, line_abs});
          operand_b_r <= $signed({13'd0, i_xm});
        end
      endcase
    end
    if (tag_a_r.valid) begin
      product_r <= PRODUCT_WIDTH'(operand_a_r * operand_b_r);
    end
  end

  // Sums and line rules
  assign acc_sum = acc_r + ACC_WIDTH'(product_r);

  // The first pass keeps -sigma Xv, so A is one subtract before its compares
  assign a_value = acc_r - ACC_WIDTH'(product_r);
  assign a_group = LINE_GROUP_WIDTH'(tag_p_r.line >> 2);

  always_ff @(posedge i_clk) begin
    if (i_first) begin
      norm_ok_r       <= 1'b1;
      direction_ok_r  <= 1'b1;
      deficit_valid_r <= 1'b0;
      s5_r            <= magnitude(i_sine_tx);
      dtx_r           <= '0;
    end else begin
      // Sine extremes once per line, with its first product
      if (lines_run_r && !lines_second_r && op_r == OP_SINE_SQUARE) begin
        if (line_r[1:0] == 2'd0) begin
          s4_r[line_group]       <= line_abs;
          sine_max_r[line_group] <= i_sine[line_r];
          sine_min_r[line_group] <= i_sine[line_r];
        end else begin
          if (line_abs > s4_r[line_group]) begin
            s4_r[line_group] <= line_abs;
          end
          if (i_sine[line_r] > sine_max_r[line_group]) begin
            sine_max_r[line_group] <= i_sine[line_r];
          end
          if (i_sine[line_r] < sine_min_r[line_group]) begin
            sine_min_r[line_group] <= i_sine[line_r];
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
          OP_SINE_SQUARE, OP_SINE_XM: acc_r <= ACC_WIDTH'(product_r);
          OP_COSINE_SQUARE: begin
            // V4 and, for a diverging record, a direction no longer than one
            if (acc_sum < NORM_ONE - NORM_TOLERANCE || acc_sum > NORM_ONE + NORM_TOLERANCE) begin
              norm_ok_r <= 1'b0;
            end
            if (i_diverging && acc_sum > NORM_ONE) begin
              norm_ok_r <= 1'b0;
            end
          end
          OP_SINE_X: acc_r <= tag_p_r.second ? acc_sum : -ACC_WIDTH'(product_r);
          default: begin
            if (!tag_p_r.second) begin
              // A = -(sigma Xv + gamma Zv), at least 0 for a diverging record
              if (i_diverging && a_value < ZERO) begin
                direction_ok_r <= 1'b0;
              end
              if (tag_p_r.line[1:0] == 2'd0 || a_value > a_max_r[a_group]) begin
                a_max_r[a_group] <= a_value;
              end
              if (tag_p_r.line[1:0] == 2'd0 || a_value < a_min_r[a_group]) begin
                a_min_r[a_group] <= a_value;
              end
            end else begin
              // Xm |sigma| - A
              if (!deficit_valid_r || acc_sum > deficit_r) begin
                deficit_r <= acc_sum;
              end
              deficit_valid_r <= 1'b1;
            end
          end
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first |-> !lines_run_r);

  a_product_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_a_r.valid |=> tag_p_r.valid && tag_p_r.line == $past(
      tag_a_r.line
  ));
`endif

endmodule
