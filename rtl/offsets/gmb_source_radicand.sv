// ============================================================================
// gmb_source_radicand.sv  Transmit radicand of a diverging transmit
// ============================================================================

module gmb_source_radicand
  import gmb_pkg::*;
#(
    parameter  int MAX_LINES          = LINES_PER_GROUP * MAX_GROUPS,
    parameter  int TAG_WIDTH          = 8,
    localparam int LINE_INDEX_WIDTH   = $clog2(MAX_LINES),
    localparam int DEPTH_SQUARE_WIDTH = 2 * SAMPLE_INDEX_WIDTH,
    localparam int DEPTH_SOURCE_WIDTH = SAMPLE_INDEX_WIDTH + SOURCE_USED_WIDTH,
    localparam int FINE_SHIFT         = 3,
    localparam int Y_WIDTH            = 50,
    localparam int RADICAND_WIDTH     = Y_WIDTH - FINE_SHIFT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Window constants, stable while roots are issued, and the cosines that
    // the start job computes
    input sine_t                           i_sine         [MAX_LINES],
    input logic  [       COSINE_WIDTH-1:0] i_cosine       [MAX_LINES],
    input logic  [SOURCE_SQUARE_WIDTH-1:0] i_source_square,

    // Root request
    input logic                                 i_valid,
    input logic                                 i_zero,
    input logic                                 i_cosine_root,
    input logic        [         TAG_WIDTH-1:0] i_tag,
    input logic        [  LINE_INDEX_WIDTH-1:0] i_line,
    input logic        [DEPTH_SQUARE_WIDTH-1:0] i_depth_square,
    input logic signed [DEPTH_SOURCE_WIDTH-1:0] i_depth_x,
    input logic signed [DEPTH_SOURCE_WIDTH-1:0] i_depth_z,

    // floor(Yv / 8), or (2^30 - sigma^2) 2^16 for a cosine root, five cycles
    // later
    output logic                      o_valid,
    output logic [     TAG_WIDTH-1:0] o_tag,
    output logic [RADICAND_WIDTH-1:0] o_radicand
);

  localparam int PIECE = 12;
  localparam int PIECES = 3;
  localparam int PIECE_PRODUCT_WIDTH = PIECE + 1 + SINE_WIDTH;
  localparam int TOP_PIECE_WIDTH = DEPTH_SOURCE_WIDTH - 2 * PIECE;
  localparam int TOP_PRODUCT_WIDTH = TOP_PIECE_WIDTH + SINE_WIDTH;
  localparam int COSINE_PIECE_WIDTH = PIECE + 1 + COSINE_WIDTH + 1;
  localparam int COSINE_TOP_WIDTH = TOP_PIECE_WIDTH + COSINE_WIDTH + 1;
  localparam int PRODUCT_WIDTH = Y_WIDTH + 2;
  localparam int COSINE_PRODUCT_WIDTH = DEPTH_SOURCE_WIDTH + COSINE_WIDTH + 1;
  localparam int COSINE_SHIFT = COSINE_WIDTH - SINE_WIDTH;
  localparam int UNIT_SQUARE_SHIFT = 2 * (SINE_WIDTH - 1);
  localparam int COSINE_RADICAND_SHIFT = 16;
  localparam int SINE_SQUARE_WIDTH = 2 * SINE_WIDTH;
  localparam int DEPTH_SHIFT = 19;
  localparam int POSITION_SHIFT = 9;

  typedef logic [TAG_WIDTH-1:0] tag_t;
  typedef logic [COSINE_WIDTH-1:0] cosine_t;
  typedef logic signed [PIECE_PRODUCT_WIDTH-1:0] piece_product_t;
  typedef logic signed [TOP_PRODUCT_WIDTH-1:0] top_product_t;
  typedef logic signed [COSINE_PIECE_WIDTH-1:0] cosine_piece_t;
  typedef logic signed [COSINE_TOP_WIDTH-1:0] cosine_top_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [COSINE_PRODUCT_WIDTH-1:0] cosine_product_t;

  // ==========================================================================
  // Radicand pipeline
  // ==========================================================================

  // Yv = 2^19 n^2 + 2^9 Q - n Xv sigma - ((n Zv c) >>> 7), with the cosine c
  // in 22 fraction bits. Both depth-source products are cut into 12-bit
  // pieces before the multiply by the sine or the cosine, as the receive
  // radicand cuts n X, and the root at depth 0 takes n = 0. A cosine root
  // passes (2^30 - sigma^2) 2^16 through the same stages.
  logic                                    y1_valid_r;
  tag_t                                    y1_tag_r;
  logic signed    [DEPTH_SOURCE_WIDTH-1:0] y1_depth_x_r;
  logic signed    [DEPTH_SOURCE_WIDTH-1:0] y1_depth_z_r;
  logic           [DEPTH_SQUARE_WIDTH-1:0] y1_depth_square_r;
  logic                                    y1_cosine_root_r;
  (* keep *)
  sine_t                                   y1_sine_r            [PIECES];
  (* keep *)
  cosine_t                                 y1_cosine_r          [PIECES];

  logic                                    y2_valid_r;
  tag_t                                    y2_tag_r;
  piece_product_t                          y2_x_low_r;
  piece_product_t                          y2_x_middle_r;
  top_product_t                            y2_x_high_r;
  cosine_piece_t                           y2_z_low_r;
  cosine_piece_t                           y2_z_middle_r;
  cosine_top_t                             y2_z_high_r;
  logic           [DEPTH_SQUARE_WIDTH-1:0] y2_depth_square_r;
  logic                                    y2_cosine_root_r;
  logic           [ SINE_SQUARE_WIDTH-1:0] y2_sine_square_r;

  logic                                    y3_valid_r;
  tag_t                                    y3_tag_r;
  logic           [           Y_WIDTH-1:0] y3_square_sum_r;
  product_t                                y3_x_product_r;
  product_t                                y3_z_product_r;
  logic                                    y3_cosine_root_r;
  logic           [    RADICAND_WIDTH-1:0] y3_cosine_radicand_r;

  logic                                    y4_valid_r;
  tag_t                                    y4_tag_r;
  logic           [    RADICAND_WIDTH-1:0] y4_radicand_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      y1_valid_r <= 1'b0;
      y2_valid_r <= 1'b0;
      y3_valid_r <= 1'b0;
      y4_valid_r <= 1'b0;
      o_valid    <= 1'b0;
    end else begin
      y1_valid_r <= i_valid;
      y2_valid_r <= y1_valid_r;
      y3_valid_r <= y2_valid_r;
      y4_valid_r <= y3_valid_r;
      o_valid    <= y4_valid_r;
    end
  end

  // Line select
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      y1_tag_r          <= i_tag;
      y1_depth_x_r      <= i_zero ? '0 : i_depth_x;
      y1_depth_z_r      <= i_zero ? '0 : i_depth_z;
      y1_depth_square_r <= i_zero ? '0 : i_depth_square;
      y1_cosine_root_r  <= i_cosine_root;
      y1_sine_r         <= '{default: i_sine[i_line]};
      y1_cosine_r       <= '{default: i_cosine[i_line]};
    end
  end

  // Piece products, and the sine squared of a cosine root
  always_ff @(posedge i_clk) begin
    if (y1_valid_r) begin
      y2_tag_r <= y1_tag_r;
      y2_x_low_r <= $signed({1'b0, y1_depth_x_r[PIECE-1:0]}) * y1_sine_r[0];
      y2_x_middle_r <= $signed({1'b0, y1_depth_x_r[2*PIECE-1:PIECE]}) * y1_sine_r[1];
      y2_x_high_r <= $signed(y1_depth_x_r[DEPTH_SOURCE_WIDTH-1:2*PIECE]) * y1_sine_r[2];
      y2_z_low_r <= $signed({1'b0, y1_depth_z_r[PIECE-1:0]}) * $signed({1'b0, y1_cosine_r[0]});
      y2_z_middle_r <= $signed(
          {1'b0, y1_depth_z_r[2*PIECE-1:PIECE]}
      ) * $signed(
          {1'b0, y1_cosine_r[1]}
      );
      y2_z_high_r <= $signed(
          y1_depth_z_r[DEPTH_SOURCE_WIDTH-1:2*PIECE]
      ) * $signed(
          {1'b0, y1_cosine_r[2]}
      );
      y2_depth_square_r <= y1_depth_square_r;
      y2_cosine_root_r <= y1_cosine_root_r;
      y2_sine_square_r <= SINE_SQUARE_WIDTH'(y1_sine_r[0] * y1_sine_r[0]);
    end
  end

  // 1 - s^2 in 30 fraction bits, never negative
  logic [SINE_SQUARE_WIDTH:0] cosine_square;

  assign cosine_square = ((SINE_SQUARE_WIDTH + 1)'(1) << UNIT_SQUARE_SHIFT) -
      (SINE_SQUARE_WIDTH + 1)'(y2_sine_square_r);

  // Whole products and the square terms. The cosine product is floored to
  // the scale of the sine product, as the arithmetic defines it.
  always_ff @(posedge i_clk) begin
    if (y2_valid_r) begin
      y3_tag_r <= y2_tag_r;
      y3_square_sum_r <= (Y_WIDTH'(y2_depth_square_r) << DEPTH_SHIFT) +
          (Y_WIDTH'(i_source_square) << POSITION_SHIFT);
      y3_x_product_r <= (product_t'(y2_x_high_r) <<< (2 * PIECE)) +
          (product_t'(y2_x_middle_r) <<< PIECE) + product_t'(y2_x_low_r);
      y3_z_product_r <= product_t'(((cosine_product_t'(y2_z_high_r) <<< (2 * PIECE)) +
          (cosine_product_t'(y2_z_middle_r) <<< PIECE) + cosine_product_t'(y2_z_low_r)) >>>
          COSINE_SHIFT);
      y3_cosine_root_r <= y2_cosine_root_r;
      y3_cosine_radicand_r <= RADICAND_WIDTH'(cosine_square) << COSINE_RADICAND_SHIFT;
    end
  end

  // Rule V16 keeps Yv between 0 and 2^50, so the low bits suffice
  always_ff @(posedge i_clk) begin
    if (y3_valid_r) begin
      y4_tag_r <= y3_tag_r;
      y4_radicand_r <= y3_cosine_root_r ? y3_cosine_radicand_r :
          RADICAND_WIDTH'((product_t'({2'b00, y3_square_sum_r}) - y3_x_product_r -
          y3_z_product_r) >>> FINE_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (y4_valid_r) begin
      o_tag      <= y4_tag_r;
      o_radicand <= y4_radicand_r;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam logic signed [PRODUCT_WIDTH:0] RADICAND_LIMIT = {3'b001, Y_WIDTH'(0)};

  logic signed [PRODUCT_WIDTH:0] full_radicand;

  assign full_radicand = (PRODUCT_WIDTH + 1)'($signed(
      {2'b00, y3_square_sum_r}
  )) - (PRODUCT_WIDTH + 1)'(y3_x_product_r) - (PRODUCT_WIDTH + 1)'(y3_z_product_r);

  // The source bounds of the record check keep Yv inside the engine
  a_radicand_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      y3_valid_r && !y3_cosine_root_r |-> full_radicand >= 0 && full_radicand < RADICAND_LIMIT);
`endif

endmodule
