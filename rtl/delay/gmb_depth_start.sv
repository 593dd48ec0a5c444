// ============================================================================
// gmb_depth_start.sv  Recursion state at the wake sample
// ============================================================================

module gmb_depth_start
  import gmb_pkg::*;
#(
    parameter  int ENGINE_ROOT_WIDTH = 24,
    parameter  int RESIDUE_WIDTH     = 40,
    localparam int FINE_SHIFT        = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Transmit root at the wake sample, s = isqrt(floor(Y / 8))
    input logic                           i_valid,
    input logic [CHANNEL_INDEX_WIDTH-1:0] i_channel,
    input logic [  ENGINE_ROOT_WIDTH-1:0] i_root,
    input logic [    ENGINE_ROOT_WIDTH:0] i_remainder,
    input logic [         FINE_SHIFT-1:0] i_fine,

    // q and E = Y - 128 (2 q - 1)^2, three cycles later
    output logic                                  o_valid,
    output logic        [CHANNEL_INDEX_WIDTH-1:0] o_channel,
    output logic        [         ROOT_WIDTH-1:0] o_root,
    output logic signed [      RESIDUE_WIDTH-1:0] o_residue
);

  localparam int DIGIT_WIDTH = 3;
  localparam int SCALED_WIDTH = ENGINE_ROOT_WIDTH + 7;
  localparam int BASE_WIDTH = ENGINE_ROOT_WIDTH + 1 + FINE_SHIFT + 1;

  typedef logic [CHANNEL_INDEX_WIDTH-1:0] channel_t;
  typedef logic [ROOT_WIDTH-1:0] root_t;
  typedef logic [SCALED_WIDTH-1:0] scaled_t;
  typedef logic signed [BASE_WIDTH-1:0] base_t;
  typedef logic signed [RESIDUE_WIDTH-1:0] residue_t;

  // ==========================================================================
  // Root and residue
  // ==========================================================================

  // With t = s >> 2, q = (t + 1) >> 1 and 2 q - 1 is t or t - 1, so
  // d = s - 4 (2 q - 1) is {~s[2], s[1:0]}. From floor(Y / 8) = s^2 + R,
  // E = 8 (R + d (2 s - d)) + (Y mod 8) = 8 R + (Y mod 8) - 8 d^2 + 16 d s,
  // where 16 d s is at most three shifted copies of s.
  logic                             digit_valid_r;
  channel_t                         digit_channel_r;
  root_t                            digit_root_r;
  scaled_t                          digit_low_r;
  logic     [ENGINE_ROOT_WIDTH-1:0] digit_high_r;
  base_t                            digit_base_r;
  logic     [      DIGIT_WIDTH-1:0] digit;

  assign digit = {!i_root[2], i_root[1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      digit_valid_r <= 1'b0;
    end else begin
      digit_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      digit_channel_r <= i_channel;
      digit_root_r <= root_t'(((i_root >> 2) + 1'b1) >> 1);
      digit_low_r     <= (digit[0] ? scaled_t'(i_root) << 4 : '0) +
          (digit[1] ? scaled_t'(i_root) << 5 : '0);
      digit_high_r <= digit[2] ? i_root : '0;
      digit_base_r <= $signed({1'b0, i_remainder, i_fine}) - base_t'(8 * digit * digit);
    end
  end

  logic     sum_valid_r;
  channel_t sum_channel_r;
  root_t    sum_root_r;
  scaled_t  sum_scaled_r;
  base_t    sum_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= digit_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (digit_valid_r) begin
      sum_channel_r <= digit_channel_r;
      sum_root_r    <= digit_root_r;
      sum_scaled_r  <= digit_low_r + (scaled_t'(digit_high_r) << 6);
      sum_base_r    <= digit_base_r;
    end
  end

  logic     out_valid_r;
  channel_t out_channel_r;
  root_t    out_root_r;
  residue_t out_residue_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      out_channel_r <= sum_channel_r;
      out_root_r    <= sum_root_r;
      out_residue_r <= residue_t'($signed({1'b0, sum_scaled_r})) + residue_t'(sum_base_r);
    end
  end

  assign o_valid   = out_valid_r;
  assign o_channel = out_channel_r;
  assign o_root    = out_root_r;
  assign o_residue = out_residue_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The remainder of an integer root is at most twice the root
  a_remainder_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_remainder <= {i_root, 1'b0});

  // E of the nearest root lies in [0, 1024 q)
  a_residue_bracket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> !o_residue[RESIDUE_WIDTH-1] && o_residue < (residue_t'(o_root) <<< 10));
`endif

endmodule
