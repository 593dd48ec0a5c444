// ============================================================================
// gmb_regs_split_counter.sv  Wide event counter with a late upper carry
// ============================================================================

module gmb_regs_split_counter #(
    parameter int STEP_WIDTH = 8,
    parameter int HIGH_WIDTH = 32,
    parameter int LOW_WIDTH  = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [STEP_WIDTH-1:0] i_increment,
    input logic                  i_clear,
    input logic                  i_latch,

    output logic [ LOW_WIDTH-1:0] o_low,
    output logic [HIGH_WIDTH-1:0] o_high_latch
);

  // The carry into the upper half is registered and added one cycle late, to
  // keep the two adders apart. A latch in the cycle of a pending carry takes
  // the carry in, so the halves read by the host always agree.
  logic [ LOW_WIDTH-1:0] low_r;
  logic [HIGH_WIDTH-1:0] high_r;
  logic                  carry_r;
  logic [HIGH_WIDTH-1:0] high_latch_r;
  logic [   LOW_WIDTH:0] low_sum;

  assign low_sum = (LOW_WIDTH + 1)'(low_r) + (LOW_WIDTH + 1)'(i_increment);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r        <= '0;
      high_r       <= '0;
      carry_r      <= 1'b0;
      high_latch_r <= '0;
    end else begin
      if (i_clear) begin
        low_r   <= LOW_WIDTH'(i_increment);
        high_r  <= '0;
        carry_r <= 1'b0;
      end else begin
        if (i_increment != '0) begin
          low_r <= low_sum[LOW_WIDTH-1:0];
        end
        carry_r <= (i_increment != '0) && low_sum[LOW_WIDTH];
        if (carry_r) begin
          high_r <= high_r + 1'b1;
        end
      end

      if (i_latch) begin
        high_latch_r <= high_r + HIGH_WIDTH'(carry_r);
      end
    end
  end

  assign o_low        = low_r;
  assign o_high_latch = high_latch_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) carry_r |=> !carry_r);
`endif

endmodule
