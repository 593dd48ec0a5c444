// ============================================================================
// gmb_radicand.sv  Scaled radicand of one root per cycle
// ============================================================================

module gmb_radicand
  import gmb_pkg::*;
#(
    parameter  int NUM_CHANNELS       = 64,
    parameter  int TAG_WIDTH          = 8,
    parameter  int NUM_DIRECTIONS     = NUM_LINES + 1,
    localparam int DIRECTION_WIDTH    = $clog2(NUM_DIRECTIONS),
    localparam int ODD_WIDTH          = $clog2(NUM_CHANNELS) + 1,
    localparam int ODD_SQUARE_WIDTH   = 2 * $clog2(NUM_CHANNELS),
    localparam int PITCH_SQUARE_WIDTH = 2 * PITCH_WIDTH,
    localparam int DEPTH_SQUARE_WIDTH = 2 * SAMPLE_INDEX_WIDTH,
    localparam int DEPTH_PITCH_WIDTH  = SAMPLE_INDEX_WIDTH + PITCH_WIDTH,
    localparam int DEPTH_X_WIDTH      = DEPTH_PITCH_WIDTH + ODD_WIDTH,
    localparam int FINE_SHIFT         = 3,
    localparam int Y_WIDTH            = 50,
    localparam int RADICAND_WIDTH     = Y_WIDTH - FINE_SHIFT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Root request
    input logic                                 i_valid,
    input logic        [         TAG_WIDTH-1:0] i_tag,
    input logic        [   DIRECTION_WIDTH-1:0] i_direction,
    input sine_t                                i_sine        [NUM_DIRECTIONS],
    input logic signed [     DEPTH_X_WIDTH-1:0] i_depth_x,
    input logic        [  ODD_SQUARE_WIDTH-1:0] i_odd_square,
    input logic        [PITCH_SQUARE_WIDTH-1:0] i_pitch_square,
    input logic        [DEPTH_SQUARE_WIDTH-1:0] i_depth_square,

    // floor(Y / 8) and Y mod 8, five cycles later
    output logic                      o_valid,
    output logic [     TAG_WIDTH-1:0] o_tag,
    output logic [RADICAND_WIDTH-1:0] o_radicand,
    output logic [    FINE_SHIFT-1:0] o_fine
);

  localparam int X_SQUARE_WIDTH = ODD_SQUARE_WIDTH + PITCH_SQUARE_WIDTH;
  localparam int PIECE = 12;
  localparam int HALF_PITCH_SQUARE = PITCH_SQUARE_WIDTH / 2;
  localparam int X_PART_WIDTH = ODD_SQUARE_WIDTH + HALF_PITCH_SQUARE;
  localparam int PRODUCT_PIECE_WIDTH = PIECE + 1 + SINE_WIDTH;
  localparam int PRODUCT_TOP_PIECE_WIDTH = DEPTH_X_WIDTH - 2 * PIECE + SINE_WIDTH;
  localparam int DEPTH_SHIFT = 19;
  localparam int POSITION_SHIFT = 9;
  localparam int Y_HALF = 25;
  localparam int PRODUCT_WIDTH = Y_WIDTH + 2;
  localparam int A_HIGH_WIDTH = Y_WIDTH - DEPTH_SHIFT;
  localparam int PRODUCT_UPPER_WIDTH = PRODUCT_WIDTH - PIECE;
  localparam int PRODUCT_TOP_WIDTH = PRODUCT_WIDTH - Y_HALF;
  localparam int PRODUCT_PIECES = 3;

  typedef logic [TAG_WIDTH-1:0] tag_t;

  // ==========================================================================
  // Radicand pipeline
  // ==========================================================================

  // Y = 2^19 n^2 + 2^9 X^2 - n X sigma. The depth-position product is cut
  // into 12-bit pieces before the sine multiply and the final 50-bit
  // subtract is taken in two 25-bit steps, so that no stage holds more than
  // a 13x16 multiply or a 40-bit add.
  logic                                      y1_valid_r;
  tag_t                                      y1_tag_r;
  logic signed [          DEPTH_X_WIDTH-1:0] y1_depth_x_r;
  logic        [           X_PART_WIDTH-1:0] y1_x_square_high_r;
  logic        [           X_PART_WIDTH-1:0] y1_x_square_low_r;
  logic        [     DEPTH_SQUARE_WIDTH-1:0] y1_depth_square_r;
  (* keep *)
  sine_t                                     y1_sine_r           [PRODUCT_PIECES];

  logic                                      y2_valid_r;
  tag_t                                      y2_tag_r;
  logic signed [    PRODUCT_PIECE_WIDTH-1:0] y2_product_low_r;
  logic signed [    PRODUCT_PIECE_WIDTH-1:0] y2_product_middle_r;
  logic signed [PRODUCT_TOP_PIECE_WIDTH-1:0] y2_product_high_r;
  logic        [         X_SQUARE_WIDTH-1:0] y2_x_square_r;
  logic        [     DEPTH_SQUARE_WIDTH-1:0] y2_depth_square_r;

  logic                                      y3_valid_r;
  tag_t                                      y3_tag_r;
  logic        [                Y_WIDTH-1:0] y3_square_sum_r;
  logic signed [          PRODUCT_WIDTH-1:0] y3_product_r;

  logic                                      y4_valid_r;
  tag_t                                      y4_tag_r;
  logic        [        Y_HALF-1:FINE_SHIFT] y4_low_r;
  logic        [             FINE_SHIFT-1:0] y4_fine_r;
  logic                                      y4_borrow_r;
  logic        [                 Y_HALF-1:0] y4_square_high_r;
  logic signed [      PRODUCT_TOP_WIDTH-1:0] y4_product_high_r;

  logic                                      y5_valid_r;
  tag_t                                      y5_tag_r;
  logic        [         RADICAND_WIDTH-1:0] y5_radicand_r;
  logic        [             FINE_SHIFT-1:0] y5_fine_r;

  logic        [           A_HIGH_WIDTH-1:0] square_high;
  logic signed [    PRODUCT_UPPER_WIDTH-1:0] product_upper;
  logic        [                   Y_HALF:0] low_difference;
  logic        [                 Y_HALF-1:0] high_difference;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      y1_valid_r <= 1'b0;
      y2_valid_r <= 1'b0;
      y3_valid_r <= 1'b0;
      y4_valid_r <= 1'b0;
      y5_valid_r <= 1'b0;
    end else begin
      y1_valid_r <= i_valid;
      y2_valid_r <= y1_valid_r;
      y3_valid_r <= y2_valid_r;
      y4_valid_r <= y3_valid_r;
      y5_valid_r <= y4_valid_r;
    end
  end

  sine_t sine;

  always_comb begin
    sine = '0;
    for (int direction = 0; direction < NUM_DIRECTIONS; direction++) begin
      if (i_direction == DIRECTION_WIDTH'(direction)) begin
        sine = i_sine[direction];
      end
    end
  end

  // Products of depth, position and sine. Each piece product has its own
  // copy of the sine, kept apart in synthesis, because the shared copy and
  // its recoder drove all three multipliers and their slew took a third of
  // the cycle ahead of the adder.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      y1_tag_r <= i_tag;
      y1_depth_x_r <= i_depth_x;
      y1_x_square_high_r <= i_odd_square * i_pitch_square[PITCH_SQUARE_WIDTH-1:HALF_PITCH_SQUARE];
      y1_x_square_low_r <= i_odd_square * i_pitch_square[HALF_PITCH_SQUARE-1:0];
      y1_depth_square_r <= i_depth_square;
      y1_sine_r <= '{default: sine};
    end
  end

  always_ff @(posedge i_clk) begin
    if (y1_valid_r) begin
      y2_tag_r <= y1_tag_r;
      y2_product_low_r <= $signed({1'b0, y1_depth_x_r[PIECE-1:0]}) * y1_sine_r[0];
      y2_product_middle_r <= $signed({1'b0, y1_depth_x_r[2*PIECE-1:PIECE]}) * y1_sine_r[1];
      y2_product_high_r <= $signed(y1_depth_x_r[DEPTH_X_WIDTH-1:2*PIECE]) * y1_sine_r[2];
      y2_x_square_r     <= (X_SQUARE_WIDTH'(y1_x_square_high_r) << HALF_PITCH_SQUARE) +
          X_SQUARE_WIDTH'(y1_x_square_low_r);
      y2_depth_square_r <= y1_depth_square_r;
    end
  end

  // Square terms and the whole product
  assign square_high = A_HIGH_WIDTH'(y2_depth_square_r) +
      A_HIGH_WIDTH'(y2_x_square_r >> (DEPTH_SHIFT - POSITION_SHIFT));
  assign product_upper = (PRODUCT_UPPER_WIDTH'(y2_product_high_r) <<< PIECE) +
      PRODUCT_UPPER_WIDTH'(y2_product_middle_r) +
      PRODUCT_UPPER_WIDTH'($signed(
      y2_product_low_r[PRODUCT_PIECE_WIDTH-1:PIECE]
  ));

  always_ff @(posedge i_clk) begin
    if (y2_valid_r) begin
      y3_tag_r <= y2_tag_r;
      y3_square_sum_r <= {
        square_high, y2_x_square_r[DEPTH_SHIFT-POSITION_SHIFT-1:0], POSITION_SHIFT'(0)
      };
      y3_product_r <= {product_upper, y2_product_low_r[PIECE-1:0]};
    end
  end

  // Split subtract
  assign low_difference = {1'b0, y3_square_sum_r[Y_HALF-1:0]} - {1'b0, y3_product_r[Y_HALF-1:0]};

  always_ff @(posedge i_clk) begin
    if (y3_valid_r) begin
      y4_tag_r          <= y3_tag_r;
      y4_low_r          <= low_difference[Y_HALF-1:FINE_SHIFT];
      y4_fine_r         <= low_difference[FINE_SHIFT-1:0];
      y4_borrow_r       <= low_difference[Y_HALF];
      y4_square_high_r  <= y3_square_sum_r[Y_WIDTH-1:Y_HALF];
      y4_product_high_r <= y3_product_r[PRODUCT_WIDTH-1:Y_HALF];
    end
  end

  assign high_difference = Y_HALF'(PRODUCT_TOP_WIDTH'(y4_square_high_r) - y4_product_high_r -
      PRODUCT_TOP_WIDTH'(y4_borrow_r));

  always_ff @(posedge i_clk) begin
    if (y4_valid_r) begin
      y5_tag_r      <= y4_tag_r;
      y5_radicand_r <= {high_difference, y4_low_r};
      y5_fine_r     <= y4_fine_r;
    end
  end

  assign o_valid    = y5_valid_r;
  assign o_tag      = y5_tag_r;
  assign o_radicand = y5_radicand_r;
  assign o_fine     = y5_fine_r;

endmodule
