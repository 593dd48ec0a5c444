// ============================================================================
// gmb_fv_iq_mixer.sv  Mixer stand-in for the IQ sum proof
// ============================================================================

// Replaces gmb_iq_mixer in the IQ sum proof, because the reduced sample
// index does not fit the 14-bit phase of the mixer. The proof cuts the
// terms after the multipliers, so these outputs are not read there.
module gmb_iq_mixer
  import gmb_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic          [IQ_MIX_STAGES-1:0] i_active,
    input  sample_index_t                     i_sample,
    input  iq_phase_t                         i_phase_inc,
    input  out_t                              i_value,
    output out_t                              o_mixed_i,
    output out_t                              o_mixed_q
);

  out_t stage_r[IQ_MIX_STAGES];

  always_ff @(posedge i_clk) begin
    if (i_active[0]) begin
      stage_r[0] <= i_value;
    end
    for (int stage = 1; stage < IQ_MIX_STAGES; stage++) begin
      if (i_active[stage]) begin
        stage_r[stage] <= stage_r[stage-1];
      end
    end
  end

  assign o_mixed_i = stage_r[IQ_MIX_STAGES-1];
  assign o_mixed_q = -stage_r[IQ_MIX_STAGES-1];

  logic unused_inputs;
  assign unused_inputs = ^{i_rst_n, i_sample, i_phase_inc};

endmodule
