// ============================================================================
// gmb_sqrt_engine.sv  Pipelined integer square root
// ============================================================================

module gmb_sqrt_engine #(
    parameter int RADICAND_WIDTH = 50,
    parameter int TAG_WIDTH      = 8,
    parameter int ROOT_WIDTH     = (RADICAND_WIDTH + 1) / 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_valid,
    input logic [RADICAND_WIDTH-1:0] i_radicand,
    input logic [     TAG_WIDTH-1:0] i_tag,

    output logic                  o_valid,
    output logic [ROOT_WIDTH-1:0] o_root,
    output logic [  ROOT_WIDTH:0] o_remainder,
    output logic [ TAG_WIDTH-1:0] o_tag
);

  localparam int PADDED_WIDTH = 2 * ROOT_WIDTH;

  if (PADDED_WIDTH < RADICAND_WIDTH) begin : g_width_check
    $error(
        "gmb_sqrt_engine: ROOT_WIDTH %0d is too narrow for RADICAND_WIDTH %0d",
        ROOT_WIDTH,
        RADICAND_WIDTH
    );
  end

  logic [PADDED_WIDTH-1:0] padded;

  always_comb begin
    padded = '0;
    padded[RADICAND_WIDTH-1:0] = i_radicand;
  end

  // ==========================================================================
  // Digit stages
  // ==========================================================================

  // Stage k decides root bit ROOT_WIDTH-1-k. Its remainder never exceeds
  // twice its partial root, so it holds k+2 bits, and the trial subtract
  // takes k+4 bits with its borrow. Each stage is sized to its own widths,
  // so only the last few subtracts approach the full root width.
  for (genvar stage = 0; stage < ROOT_WIDTH; stage++) begin : g_stage
    localparam int REMAINDER_IN = stage + 1;
    localparam int REMAINDER_OUT = stage + 2;
    localparam int ROOT_IN = (stage == 0) ? 1 : stage;
    localparam int ROOT_OUT = stage + 1;
    localparam int PASS_IN = PADDED_WIDTH - 2 * stage;
    localparam int PASS_OUT = PASS_IN - 2;
    localparam int TRIAL_WIDTH = stage + 4;

    logic                     valid_in;
    logic [ REMAINDER_IN-1:0] remainder_in;
    logic [      ROOT_IN-1:0] root_in;
    logic [      PASS_IN-1:0] pass_in;
    logic [    TAG_WIDTH-1:0] tag_in;

    logic [  TRIAL_WIDTH-1:0] target;
    logic [  TRIAL_WIDTH-1:0] trial;
    logic [  TRIAL_WIDTH-1:0] difference;
    logic                     fits;

    logic                     valid_r;
    logic [REMAINDER_OUT-1:0] remainder_r;
    logic [     ROOT_OUT-1:0] root_r;
    logic [    TAG_WIDTH-1:0] tag_r;

    // Stage inputs
    if (stage == 0) begin : g_first
      assign valid_in     = i_valid;
      assign remainder_in = '0;
      assign root_in      = '0;
      assign pass_in      = padded;
      assign tag_in       = i_tag;
    end else begin : g_next
      assign valid_in     = g_stage[stage-1].valid_r;
      assign remainder_in = g_stage[stage-1].remainder_r;
      assign root_in      = g_stage[stage-1].root_r;
      assign pass_in      = g_stage[stage-1].g_pass.pass_r;
      assign tag_in       = g_stage[stage-1].tag_r;
    end

    // Trial subtract
    assign target     = TRIAL_WIDTH'({remainder_in, pass_in[PASS_IN-1-:2]});
    assign trial      = TRIAL_WIDTH'({root_in, 2'b01});
    assign difference = target - trial;
    assign fits       = !difference[TRIAL_WIDTH-1];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= 1'b0;
      end else begin
        valid_r <= valid_in;
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid_in) begin
        remainder_r <= fits ? difference[REMAINDER_OUT-1:0] : target[REMAINDER_OUT-1:0];
        tag_r       <= tag_in;
      end
    end

    if (stage == 0) begin : g_top_bit
      always_ff @(posedge i_clk) begin
        if (valid_in) begin
          root_r <= fits;
        end
      end
    end else begin : g_low_bit
      always_ff @(posedge i_clk) begin
        if (valid_in) begin
          root_r <= {root_in, fits};
        end
      end
    end

    // Radicand bits still to come
    if (PASS_OUT > 0) begin : g_pass
      logic [PASS_OUT-1:0] pass_r;

      always_ff @(posedge i_clk) begin
        if (valid_in) begin
          pass_r <= pass_in[PASS_OUT-1:0];
        end
      end
    end
  end

  assign o_valid     = g_stage[ROOT_WIDTH-1].valid_r;
  assign o_root      = g_stage[ROOT_WIDTH-1].root_r;
  assign o_remainder = g_stage[ROOT_WIDTH-1].remainder_r;
  assign o_tag       = g_stage[ROOT_WIDTH-1].tag_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Checks start at the first reset. The simulator starts from a random
  // state and can show a clock edge before the testbench drives the reset.
  /* verilator lint_off PROCASSINIT */
  logic checking_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b1;
    end
  end

  // The final remainder is radicand - root^2, which lies in 0 to 2 root
  a_remainder_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      o_valid |-> (o_remainder <= {o_root, 1'b0}));
`endif

endmodule
