// ============================================================================
// gmb_clock_gate.sv  Integrated clock-gate wrapper
// ============================================================================

module gmb_clock_gate (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_en,
    output logic o_gclk
);

  // Keep the clock running in reset so a synchronous reset reaches the
  // gated flops.
  logic enable;

  assign enable = i_en || !i_rst_n;

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(o_gclk)
  );
`else
  // Behavioural model
  logic enable_latched;

  always_latch begin
    if (!i_clk) begin
      enable_latched = enable;
    end
  end

  assign o_gclk = i_clk && enable_latched;
`endif

endmodule
