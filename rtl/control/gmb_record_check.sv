// ============================================================================
// gmb_record_check.sv  Four-line record validation rules V1 to V10 and V21
// ============================================================================

module gmb_record_check
  import gmb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 64,
    localparam int RAW_WIDTH    = 272
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request
    input logic                          i_start,
    input logic [         RAW_WIDTH-1:0] i_raw,
    input logic [    TX_INDEX_WIDTH-1:0] i_tx_index,
    input logic [SAMPLE_INDEX_WIDTH-1:0] i_window_len,
    input logic [       PITCH_WIDTH-1:0] i_pitch,
    input logic [      NUM_CHANNELS-1:0] i_dead,

    // Result
    output logic o_busy,
    output logic o_done,
    output logic o_pass
);

  localparam int HALF = NUM_CHANNELS / 2;
  localparam int PAIR_WIDTH = $clog2(HALF + 1);
  localparam int WIDE = 96;
  localparam int CHUNK = 32;
  localparam int B_WIDTH = 40;
  localparam int LEN_WIDTH = 6;
  localparam int ABS_WIDTH = SINE_WIDTH;
  localparam int TX_INDEX_FIELD_WIDTH = 16;
  localparam int ZONE_FIELD_WIDTH = 16;
  localparam int SPACING_FIELD_WIDTH = 8;
  localparam int OFFSET_RULE_WIDTH = 24;
  localparam int SQUARE_WIDTH = 2 * FNUMBER_WIDTH;

  // Rule constants
  localparam logic [WIDE-1:0] RANGE_LIMIT = WIDE'(496) << 20;
  localparam logic [WIDE-1:0] NORM_LOW = WIDE'((1 << 30) - (1 << 21));
  localparam logic [WIDE-1:0] NORM_HIGH = WIDE'((1 << 30) + (1 << 21));
  localparam logic [WIDE-1:0] EDGE_OFFSET = WIDE'(126976);
  localparam logic [WIDE-1:0] SPREAD_SMALL = WIDE'(207 * 207 * 16);
  localparam logic [WIDE-1:0] SPREAD_LARGE = WIDE'(207 * 207);
  localparam logic [WIDE-1:0] S4F_LIMIT = WIDE'(1 << 18);
  localparam logic [ZONE_FIELD_WIDTH-1:0] ZONE_MAX = ZONE_FIELD_WIDTH'(MAX_WINDOW);

  // ==========================================================================
  // Steps
  // ==========================================================================

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_DECODE,
    ST_EXTREMES,
    ST_SPREAD,
    ST_NORM_SINE,
    ST_NORM_COSINE,
    ST_PITCH_F,
    ST_SCAN,
    ST_RANGE,
    ST_EDGE,
    ST_EDGE_SQUARE,
    ST_XM_SQUARE,
    ST_F_SQUARE,
    ST_F_S5,
    ST_RANGE_LHS,
    ST_RANGE_CMP,
    ST_DX,
    ST_DX_SQUARE,
    ST_S4_F,
    ST_S4_SQUARE,
    ST_SMALL_RHS,
    ST_LARGE_LHS,
    ST_LARGE_RHS,
    ST_SPREAD_CMP,
    ST_FINISH
  } step_e;

  step_e                                               step_r;
  logic                                                issued_r;

  // ==========================================================================
  // Record fields
  // ==========================================================================

  logic  [     RAW_WIDTH-1:0]                          raw_r;
  logic  [TX_INDEX_WIDTH-1:0]                          tx_index_r;
  logic  [ FNUMBER_WIDTH-1:0]                          fnumber;
  sine_t                                               sine_tx;
  sine_t [     NUM_LINES-1:0]                          sine;
  sine_t [     NUM_LINES-1:0]                          cosine;
  logic  [     NUM_ZONES-2:0][   ZONE_FIELD_WIDTH-1:0] zone_bound;
  logic  [     NUM_ZONES-1:0][SPACING_FIELD_WIDTH-1:0] spacing;

  always_comb begin
    fnumber = raw_r[31:24];
    sine_tx = raw_r[47:32];
    for (int l = 0; l < NUM_LINES; l++) begin
      sine[l]   = raw_r[64+16*l+:16];
      cosine[l] = raw_r[128+16*l+:16];
    end
    for (int j = 0; j < NUM_ZONES - 1; j++) begin
      zone_bound[j] = raw_r[192+16*j+:16];
    end
    for (int j = 0; j < NUM_ZONES; j++) begin
      spacing[j] = raw_r[240+8*j+:8];
    end
  end

  function automatic logic [ABS_WIDTH-1:0] magnitude(input sine_t value);
    return value[SINE_WIDTH-1] ? ABS_WIDTH'(-value) : ABS_WIDTH'(value);
  endfunction

  function automatic logic [ZONE_FIELD_WIDTH-1:0] zone_min(input logic [SPACING_FIELD_WIDTH-1:0] s);
    logic [ZONE_FIELD_WIDTH-1:0] minimum;
    case (s)
      8'd3:    minimum = 16'd0;
      8'd4:    minimum = 16'd128;
      8'd5:    minimum = 16'd512;
      8'd6:    minimum = 16'd2048;
      8'd7:    minimum = 16'd8192;
      default: minimum = 16'd16384;
    endcase
    return minimum;
  endfunction

  function automatic logic [ZONE_FIELD_WIDTH-1:0] spacing_mask(
      input logic [SPACING_FIELD_WIDTH-1:0] a, input logic [SPACING_FIELD_WIDTH-1:0] b);
    logic [SPACING_FIELD_WIDTH-1:0] larger;
    larger = (a > b) ? a : b;
    return (larger > 8'd15) ? '1 : ZONE_FIELD_WIDTH'((32'd1 << larger) - 32'd1);
  endfunction

  // Field rules V1 to V8
  logic field_ok;

  always_comb begin
    field_ok = (raw_r[TX_INDEX_FIELD_WIDTH-1:0] == TX_INDEX_FIELD_WIDTH'(tx_index_r));
    field_ok &= (magnitude(sine_tx) <= ABS_WIDTH'(SINE_LIMIT_45));
    field_ok &= (fnumber >= 8'd8);
    for (int j = 0; j < NUM_ZONES; j++) begin
      field_ok &= (spacing[j] >= 8'(MIN_SPACING_LOG2)) && (spacing[j] <= 8'(MAX_SPACING_LOG2));
    end
    field_ok &= (zone_bound[0] <= zone_bound[1]) && (zone_bound[1] <= zone_bound[2]) &&
        (zone_bound[2] <= ZONE_MAX);
    for (int j = 0; j < NUM_ZONES - 1; j++) begin
      field_ok &= ((zone_bound[j] & spacing_mask(spacing[j], spacing[j+1])) == '0);
      field_ok &= (zone_bound[j] >= zone_min(spacing[j+1]));
    end
    field_ok &= (spacing[0] == 8'(MIN_SPACING_LOG2));
  end

  // ==========================================================================
  // Shared multiplier
  // ==========================================================================

  logic                 mul_start;
  logic                 mul_compare;
  logic                 mul_accumulate;
  logic [     WIDE-1:0] mul_a;
  logic [  B_WIDTH-1:0] mul_b;
  logic [LEN_WIDTH-1:0] mul_len;
  logic [     WIDE-1:0] compare_y;
  logic                 mul_idle;
  logic                 mul_done;
  logic [     WIDE-1:0] mul_result;
  logic                 mul_carry;

  gmb_record_multiplier #(
      .WIDTH           (WIDE),
      .CHUNK_WIDTH     (CHUNK),
      .MULTIPLIER_WIDTH(B_WIDTH),
      .COUNT_WIDTH     (LEN_WIDTH)
  ) u_multiplier (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (mul_start),
      .i_compare   (mul_compare),
      .i_accumulate(mul_accumulate),
      .i_a         (mul_a),
      .i_b         (mul_b),
      .i_length    (mul_len),
      .i_compare_y (compare_y),
      .o_idle      (mul_idle),
      .o_done      (mul_done),
      .o_result    (mul_result),
      .o_carry     (mul_carry)
  );

  // ==========================================================================
  // Working registers
  // ==========================================================================

  logic  [     ABS_WIDTH-1:0] sine_abs_r       [NUM_LINES];
  logic  [     ABS_WIDTH-1:0] cosine_abs_r     [NUM_LINES];
  logic  [     ABS_WIDTH-1:0] tx_abs_r;
  logic  [     ABS_WIDTH-1:0] s4_r;
  logic  [     ABS_WIDTH-1:0] s5_r;
  sine_t                      sine_max_r;
  sine_t                      sine_min_r;
  logic  [     ABS_WIDTH-1:0] dsig_r;
  logic  [               1:0] line_r;
  logic                       field_ok_r;
  logic                       norm_ok_r;
  logic                       range_ok_r;
  logic                       edge_ok_r;
  logic                       spread_ok_r;
  logic                       offset_ok_r;
  logic  [     ABS_WIDTH-1:0] dtx_r;
  logic  [  SQUARE_WIDTH-1:0] fnumber_square_r;

  logic  [    PAIR_WIDTH-1:0] pair_r;
  logic  [POSITION_WIDTH-1:0] pitch_f_r;
  logic  [POSITION_WIDTH-1:0] x_r;
  logic  [              31:0] a_r;
  logic  [              31:0] limit_r;
  logic                       limit_valid_r;
  logic  [POSITION_WIDTH-1:0] xm_r;
  logic                       xm_valid_r;

  logic  [              31:0] t_r;
  logic  [              63:0] t2_r;
  logic  [              47:0] x2_r;
  logic  [              15:0] f2_r;
  logic  [              31:0] k_r;
  logic  [              39:0] dx_r;
  logic  [              31:0] r_r;
  logic  [          WIDE-1:0] wide_r;
  logic  [          WIDE-1:0] rhs_r;

  // Scan pair: channels HALF-1-p and HALF+p sit at |2g - N + 1| = 2p + 1
  logic                       pair_live;
  logic                       pair_inside;

  assign pair_inside = limit_valid_r && (a_r < limit_r);

  // The pair is read by index. With a compare per pair, synthesis of the
  // large build gave a chain of about one gate per pair, most of the cycle.
  logic [2**PAIR_WIDTH-1:0] live_pairs;

  always_comb begin
    live_pairs = '0;
    for (int p = 0; p < HALF; p++) begin
      live_pairs[p] = !(i_dead[HALF-1-p] && i_dead[HALF+p]);
    end
  end

  assign pair_live = live_pairs[pair_r];

  // Line offsets V21
  logic signed [ABS_WIDTH:0] above_tx;
  logic signed [ABS_WIDTH:0] below_tx;
  logic [OFFSET_RULE_WIDTH-1:0] dtx_wide;
  logic [OFFSET_RULE_WIDTH-1:0] offset_lhs;
  logic [OFFSET_RULE_WIDTH-1:0] offset_rhs;

  // Dtx is the distance of the largest or of the smallest line sine from
  // sine_tx, so the larger of the two differences is never negative.
  assign above_tx   = (ABS_WIDTH + 1)'(sine_max_r) - (ABS_WIDTH + 1)'(sine_tx);
  assign below_tx   = (ABS_WIDTH + 1)'(sine_tx) - (ABS_WIDTH + 1)'(sine_min_r);

  // The rule is taken once, at the end of ST_PITCH_F, which every check
  // passes, from Dtx and F^2 registered in the earlier single-cycle steps.
  assign dtx_wide   = OFFSET_RULE_WIDTH'(dtx_r);
  assign offset_lhs = (dtx_wide << 4) + (dtx_wide << 3) + dtx_wide;
  assign offset_rhs = OFFSET_RULE_WIDTH'(fnumber_square_r) << 8;

  // ==========================================================================
  // Operands per step
  // ==========================================================================

  logic is_mul_step;

  always_comb begin
    is_mul_step = 1'b1;
    mul_compare = 1'b0;
    mul_accumulate = 1'b0;
    mul_a = '0;
    mul_b = '0;
    mul_len = LEN_WIDTH'(16);
    compare_y = '0;
    case (step_r)
      ST_NORM_SINE: begin
        mul_a = WIDE'(sine_abs_r[line_r]);
        mul_b = B_WIDTH'(sine_abs_r[line_r]);
      end
      ST_NORM_COSINE: begin
        mul_a = WIDE'(cosine_abs_r[line_r]);
        mul_b = B_WIDTH'(cosine_abs_r[line_r]);
        mul_accumulate = 1'b1;
      end
      ST_PITCH_F: begin
        mul_a   = WIDE'(i_pitch);
        mul_b   = B_WIDTH'(fnumber);
        mul_len = LEN_WIDTH'(FNUMBER_WIDTH);
      end
      ST_RANGE: begin
        is_mul_step = xm_valid_r;
        mul_a = WIDE'(xm_r);
        mul_b = B_WIDTH'(s5_r);
      end
      ST_EDGE: begin
        mul_a   = WIDE'(xm_r);
        mul_b   = B_WIDTH'(fnumber);
        mul_len = LEN_WIDTH'(FNUMBER_WIDTH);
      end
      ST_EDGE_SQUARE: begin
        mul_a   = WIDE'(t_r);
        mul_b   = B_WIDTH'(t_r);
        mul_len = LEN_WIDTH'(28);
      end
      ST_XM_SQUARE: begin
        mul_a   = WIDE'(xm_r);
        mul_b   = B_WIDTH'(xm_r);
        mul_len = LEN_WIDTH'(POSITION_WIDTH);
      end
      ST_F_SQUARE: begin
        mul_a   = WIDE'(fnumber);
        mul_b   = B_WIDTH'(fnumber);
        mul_len = LEN_WIDTH'(FNUMBER_WIDTH);
      end
      ST_F_S5: begin
        mul_a   = WIDE'(s5_r);
        mul_b   = B_WIDTH'(fnumber);
        mul_len = LEN_WIDTH'(FNUMBER_WIDTH);
      end
      ST_RANGE_LHS: begin
        mul_a   = WIDE'(x2_r);
        mul_b   = B_WIDTH'(k_r);
        mul_len = LEN_WIDTH'(31);
      end
      ST_RANGE_CMP: begin
        mul_compare = 1'b1;
        mul_a = WIDE'(t2_r) << 13;
        compare_y = wide_r;
      end
      ST_DX: begin
        mul_a = WIDE'(xm_r);
        mul_b = B_WIDTH'(dsig_r);
      end
      ST_DX_SQUARE: begin
        mul_a   = WIDE'(dx_r);
        mul_b   = dx_r;
        mul_len = LEN_WIDTH'(36);
      end
      ST_S4_F: begin
        mul_a   = WIDE'(s4_r);
        mul_b   = B_WIDTH'(fnumber);
        mul_len = LEN_WIDTH'(FNUMBER_WIDTH);
      end
      ST_S4_SQUARE: begin
        mul_a = WIDE'(s4_r);
        mul_b = B_WIDTH'(s4_r);
      end
      ST_SMALL_RHS: begin
        mul_a   = WIDE'(r_r);
        mul_b   = B_WIDTH'(SPREAD_SMALL);
        mul_len = LEN_WIDTH'(20);
      end
      ST_LARGE_LHS: begin
        mul_a = wide_r;
        mul_b = B_WIDTH'(f2_r);
      end
      ST_LARGE_RHS: begin
        mul_a = WIDE'(r_r);
        mul_b = B_WIDTH'(SPREAD_LARGE);
      end
      ST_SPREAD_CMP: begin
        mul_compare = 1'b1;
        mul_a = rhs_r;
        compare_y = wide_r;
      end
      default: is_mul_step = 1'b0;
    endcase
  end

  assign mul_start = is_mul_step && !issued_r;

  // ==========================================================================
  // Step sequence
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r   <= ST_IDLE;
      issued_r <= 1'b0;
    end else begin
      if (mul_start) begin
        issued_r <= 1'b1;
      end else if (mul_done) begin
        issued_r <= 1'b0;
      end

      case (step_r)
        ST_IDLE: begin
          if (i_start) begin
            step_r <= ST_DECODE;
          end
        end
        ST_DECODE:   step_r <= ST_EXTREMES;
        ST_EXTREMES: step_r <= ST_SPREAD;
        ST_SPREAD:   step_r <= ST_NORM_SINE;
        ST_NORM_SINE: begin
          if (mul_done) begin
            step_r <= ST_NORM_COSINE;
          end
        end
        ST_NORM_COSINE: begin
          if (mul_done) begin
            step_r <= (line_r == 2'(NUM_LINES - 1)) ? ST_PITCH_F : ST_NORM_SINE;
          end
        end
        ST_PITCH_F: begin
          if (mul_done) begin
            step_r <= ST_SCAN;
          end
        end
        ST_SCAN: begin
          if (pair_r == PAIR_WIDTH'(HALF - 1)) begin
            step_r <= ST_RANGE;
          end
        end
        ST_RANGE: begin
          // No channel inside the aperture: V9 and V10 hold
          if (!xm_valid_r) begin
            step_r <= ST_FINISH;
          end else if (mul_done) begin
            step_r <= ST_EDGE;
          end
        end
        ST_SPREAD_CMP: begin
          if (mul_done) begin
            step_r <= ST_FINISH;
          end
        end
        ST_S4_F: begin
          if (mul_done) begin
            step_r <= (mul_result > S4F_LIMIT) ? ST_LARGE_LHS : ST_S4_SQUARE;
          end
        end
        ST_SMALL_RHS: begin
          if (mul_done) begin
            step_r <= ST_SPREAD_CMP;
          end
        end
        ST_FINISH:   step_r <= ST_IDLE;
        default: begin
          if (mul_done) begin
            step_r <= step_e'(step_r + 1'b1);
          end
        end
      endcase
    end
  end

  // Working registers per step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r        <= '0;
      pair_r        <= '0;
      xm_valid_r    <= 1'b0;
      limit_valid_r <= 1'b0;
      field_ok_r    <= 1'b0;
      norm_ok_r     <= 1'b0;
      range_ok_r    <= 1'b0;
      edge_ok_r     <= 1'b0;
      spread_ok_r   <= 1'b0;
      offset_ok_r   <= 1'b0;
    end else begin
      case (step_r)
        ST_IDLE: begin
          if (i_start) begin
            raw_r         <= i_raw;
            tx_index_r    <= i_tx_index;
            line_r        <= '0;
            pair_r        <= '0;
            xm_valid_r    <= 1'b0;
            norm_ok_r     <= 1'b1;
            range_ok_r    <= 1'b1;
            edge_ok_r     <= 1'b1;
            spread_ok_r   <= 1'b1;
            limit_valid_r <= ((i_window_len >> 3) != '0);
            limit_r       <= (32'({i_window_len[SAMPLE_INDEX_WIDTH-1:3], 3'b000}) - 32'd1) << 8;
          end
        end
        ST_DECODE: begin
          field_ok_r <= field_ok;
          tx_abs_r   <= magnitude(sine_tx);
          for (int l = 0; l < NUM_LINES; l++) begin
            sine_abs_r[l]   <= magnitude(sine[l]);
            cosine_abs_r[l] <= magnitude(cosine[l]);
          end
        end
        ST_EXTREMES: begin
          s4_r             <= max4(sine_abs_r[0], sine_abs_r[1], sine_abs_r[2], sine_abs_r[3]);
          sine_max_r       <= smax4(sine[0], sine[1], sine[2], sine[3]);
          sine_min_r       <= smin4(sine[0], sine[1], sine[2], sine[3]);
          fnumber_square_r <= fnumber * fnumber;
        end
        ST_SPREAD: begin
          s5_r   <= (tx_abs_r > s4_r) ? tx_abs_r : s4_r;
          dsig_r <= ABS_WIDTH'(17'(sine_max_r) - 17'(sine_min_r));
          dtx_r  <= (above_tx > below_tx) ? ABS_WIDTH'(above_tx) : ABS_WIDTH'(below_tx);
        end
        ST_NORM_COSINE: begin
          if (mul_done) begin
            line_r <= line_r + 1'b1;
            if (mul_result < NORM_LOW || mul_result > NORM_HIGH) begin
              norm_ok_r <= 1'b0;
            end
          end
        end
        ST_PITCH_F: begin
          if (mul_done) begin
            pitch_f_r   <= POSITION_WIDTH'(mul_result);
            a_r         <= 32'(mul_result);
            x_r         <= POSITION_WIDTH'(i_pitch);
            offset_ok_r <= (offset_lhs <= offset_rhs);
          end
        end
        ST_SCAN: begin
          if (pair_live && pair_inside) begin
            xm_r       <= x_r;
            xm_valid_r <= 1'b1;
          end
          a_r    <= a_r + (32'(pitch_f_r) << 1);
          x_r    <= x_r + (POSITION_WIDTH'(i_pitch) << 1);
          pair_r <= pair_r + 1'b1;
        end
        ST_RANGE: begin
          if (mul_done && mul_result > RANGE_LIMIT) begin
            range_ok_r <= 1'b0;
          end
        end
        ST_EDGE: begin
          if (mul_done) begin
            t_r <= 32'(mul_result + EDGE_OFFSET);
          end
        end
        ST_EDGE_SQUARE: begin
          if (mul_done) begin
            t2_r <= 64'(mul_result);
          end
        end
        ST_XM_SQUARE: begin
          if (mul_done) begin
            x2_r <= 48'(mul_result);
          end
        end
        ST_F_SQUARE: begin
          if (mul_done) begin
            f2_r <= 16'(mul_result);
          end
        end
        ST_F_S5: begin
          if (mul_done) begin
            k_r <= (32'(f2_r) << 13) + (32'd1 << 19) + (32'(mul_result) << 2);
          end
        end
        ST_RANGE_LHS: begin
          if (mul_done) begin
            wide_r <= mul_result;
          end
        end
        ST_RANGE_CMP: begin
          if (mul_done && !mul_carry) begin
            edge_ok_r <= 1'b0;
          end
        end
        ST_DX: begin
          if (mul_done) begin
            dx_r <= 40'(mul_result);
          end
        end
        ST_DX_SQUARE: begin
          if (mul_done) begin
            wide_r <= mul_result;
          end
        end
        ST_S4_F: begin
          if (mul_done) begin
            r_r <= (32'(f2_r) << 15) + (32'd1 << 21) - (32'(mul_result) << 4);
          end
        end
        ST_S4_SQUARE: begin
          if (mul_done) begin
            r_r <= (32'd1 << 30) - 32'(mul_result);
          end
        end
        ST_SMALL_RHS: begin
          if (mul_done) begin
            rhs_r <= mul_result;
          end
        end
        ST_LARGE_LHS: begin
          if (mul_done) begin
            wide_r <= mul_result;
          end
        end
        ST_LARGE_RHS: begin
          if (mul_done) begin
            rhs_r <= mul_result << 19;
          end
        end
        ST_SPREAD_CMP: begin
          if (mul_done && !mul_carry) begin
            spread_ok_r <= 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  function automatic logic [ABS_WIDTH-1:0] max4(
      input logic [ABS_WIDTH-1:0] a, input logic [ABS_WIDTH-1:0] b, input logic [ABS_WIDTH-1:0] c,
      input logic [ABS_WIDTH-1:0] d);
    logic [ABS_WIDTH-1:0] ab;
    logic [ABS_WIDTH-1:0] cd;
    ab = (a > b) ? a : b;
    cd = (c > d) ? c : d;
    return (ab > cd) ? ab : cd;
  endfunction

  function automatic sine_t smax4(input sine_t a, input sine_t b, input sine_t c, input sine_t d);
    sine_t ab;
    sine_t cd;
    ab = (a > b) ? a : b;
    cd = (c > d) ? c : d;
    return (ab > cd) ? ab : cd;
  endfunction

  function automatic sine_t smin4(input sine_t a, input sine_t b, input sine_t c, input sine_t d);
    sine_t ab;
    sine_t cd;
    ab = (a < b) ? a : b;
    cd = (c < d) ? c : d;
    return (ab < cd) ? ab : cd;
  endfunction

  // ==========================================================================
  // Result
  // ==========================================================================

  logic done_r;
  logic pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      pass_r <= 1'b0;
    end else begin
      done_r <= (step_r == ST_FINISH);
      if (step_r == ST_FINISH) begin
        pass_r <= field_ok_r && norm_ok_r && range_ok_r && edge_ok_r && spread_ok_r && offset_ok_r;
      end
    end
  end

  assign o_busy = (step_r != ST_IDLE) || done_r;
  assign o_done = done_r;
  assign o_pass = pass_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == ST_IDLE && !done_r);

  a_mul_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_start |-> mul_idle);

  a_mul_done_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_done |-> issued_r);
`endif

endmodule
