// ============================================================================
// gmb_skid_slice.sv  Registered valid/ready slice with a skid entry
// ============================================================================

module gmb_skid_slice #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // Upstream
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    // Downstream
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             valid_r;
  logic [WIDTH-1:0] data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_r;
  logic             take;
  logic             stall;

  // The ready comes from the skid flag alone, so i_ready only steers the
  // slice registers and never reaches the logic upstream.
  assign o_ready = !skid_valid_r;
  assign take    = i_valid && !skid_valid_r;
  assign stall   = valid_r && !i_ready;

  // Valid flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (stall) begin
      skid_valid_r <= skid_valid_r || take;
    end else begin
      valid_r      <= skid_valid_r || take;
      skid_valid_r <= 1'b0;
    end
  end

  // Payload
  always_ff @(posedge i_clk) begin
    if (stall && take) begin
      skid_r <= i_data;
    end
    if (!stall && skid_valid_r) begin
      data_r <= skid_r;
    end else if (!stall && take) begin
      data_r <= i_data;
    end
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Beats taken and not yet handed on, counted at the ports
  logic [1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + 2'(i_valid && o_ready) - 2'(o_valid && i_ready);
    end
  end

  // The edge that ends a one-cycle reset empties the slice while i_rst_n is
  // already high, so the antecedents take the sampled reset.
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  a_skid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && skid_valid_r && !i_ready |=> skid_valid_r && $stable(
      skid_r
  ));

  a_skid_behind_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> valid_r);

  a_no_beat_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r == 2'(valid_r) + 2'(skid_valid_r));

  a_no_skid_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= 2'd2);
`endif

endmodule
