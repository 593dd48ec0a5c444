// ============================================================================
// tb_iq_demod.sv  Harness for the IQ demodulator
// ============================================================================

module tb_iq_demod
  import gmb_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // Line tokens
    input  logic                          line_valid,
    input  logic [                   2:0] line_record,
    input  logic                          line_first,
    input  logic                          line_last,
    input  logic [SAMPLE_INDEX_WIDTH-1:0] line_sample,
    input  logic [         OUT_WIDTH-1:0] line_value,
    input  logic                          line_iq,
    input  logic [    IQ_DECIM_WIDTH-1:0] line_decim,
    input  logic [    IQ_PHASE_WIDTH-1:0] line_phase_inc,
    input  logic                          line_format16,
    input  logic                          line_bank,
    input  logic [   WINDOW_ID_WIDTH-1:0] line_window,
    input  logic [       FRAME_WIDTH-1:0] line_frame,
    input  logic [    TX_INDEX_WIDTH-1:0] line_tx_index,
    input  logic [        LINE_WIDTH-1:0] line_number,
    input  logic                          line_overlap,
    input  logic [                  15:0] line_direction,
    input  logic [        SINE_WIDTH-1:0] line_angle,
    input  logic [SAMPLE_INDEX_WIDTH-1:0] line_length,
    input  logic [      STATUS_WIDTH-1:0] line_status,
    // Coefficient tables
    input  logic [ $bits(iq_table_t)-1:0] coeff0,
    input  logic [ $bits(iq_table_t)-1:0] coeff1,
    // Tokens to the DMA
    output logic                          out_valid,
    output logic [                   2:0] out_record,
    output logic                          out_open,
    output logic                          out_data,
    output logic                          out_last,
    output logic [         OUT_WIDTH-1:0] out_value,
    output logic [         OUT_WIDTH-1:0] out_value_q,
    output logic                          out_saturated,
    output logic                          out_format16,
    output logic                          out_iq,
    output logic [    IQ_DECIM_WIDTH-1:0] out_decim,
    output logic [   WINDOW_ID_WIDTH-1:0] out_window,
    output logic [       FRAME_WIDTH-1:0] out_frame,
    output logic [    TX_INDEX_WIDTH-1:0] out_tx_index,
    output logic [        LINE_WIDTH-1:0] out_number,
    output logic                          out_overlap,
    output logic [                  15:0] out_direction,
    output logic [        SINE_WIDTH-1:0] out_angle,
    output logic [SAMPLE_INDEX_WIDTH-1:0] out_length,
    output logic [      STATUS_WIDTH-1:0] out_status,
    // Bank hold and event counts
    output logic [                   1:0] bank_hold,
    output logic [ IQ_OPS_STEP_WIDTH-1:0] ops_increment,
    output logic [ IQ_SAT_STEP_WIDTH-1:0] sat_increment
);

  // Reset held from time 0
  // The simulator can evaluate a clock edge at time 0 from its random start
  // state, before the testbench drives rst_n. Reset is therefore forced until
  // the first edge of clk, so no flop or assertion sees that edge out of reset.
  logic clk_seen = 1'b0;
  logic rst_held_n;

  always @(posedge clk) clk_seen <= 1'b1;

  assign rst_held_n = rst_n && clk_seen;

  iq_settings_t settings;
  iq_table_t    coeff   [2];

  assign settings.iq        = line_iq;
  assign settings.decim     = line_decim;
  assign settings.phase_inc = line_phase_inc;
  assign settings.format16  = line_format16;
  assign settings.bank      = line_bank;
  assign coeff[0]           = coeff0;
  assign coeff[1]           = coeff1;

  // Lines 0 to 3 only, so the upper line bits stay zero
  logic [HEADER_LINE_WIDTH-1:0] out_number_wide;
  logic                         unused_number;

  assign out_number    = out_number_wide[LINE_WIDTH-1:0];
  assign unused_number = ^out_number_wide[HEADER_LINE_WIDTH-1:LINE_WIDTH];

  gmb_iq_demod u_iq (
      .i_clk           (clk),
      .i_rst_n         (rst_held_n),
      .i_line_valid    (line_valid),
      .i_line_record   (line_record),
      .i_line_first    (line_first),
      .i_line_last     (line_last),
      .i_line_sample   (line_sample),
      .i_line_value    (line_value),
      .i_line_settings (settings),
      .i_line_window   (line_window),
      .i_line_frame    (line_frame),
      .i_line_tx_index (line_tx_index),
      .i_line_number   (HEADER_LINE_WIDTH'(line_number)),
      .i_line_overlap  (line_overlap),
      .i_line_direction(line_direction),
      .i_line_angle    (line_angle),
      .i_line_length   (line_length),
      .i_line_status   (line_status),
      .i_line_fields   ('0),
      .i_coeff         (coeff),
      .o_out_valid     (out_valid),
      .o_out_record    (out_record),
      .o_out_open      (out_open),
      .o_out_data      (out_data),
      .o_out_last      (out_last),
      .o_out_value     (out_value),
      .o_out_value_q   (out_value_q),
      .o_out_saturated (out_saturated),
      .o_out_format16  (out_format16),
      .o_out_iq        (out_iq),
      .o_out_decim     (out_decim),
      .o_out_window    (out_window),
      .o_out_frame     (out_frame),
      .o_out_tx_index  (out_tx_index),
      .o_out_number    (out_number_wide),
      .o_out_overlap   (out_overlap),
      .o_out_direction (out_direction),
      .o_out_angle     (out_angle),
      .o_out_length    (out_length),
      .o_out_status    (out_status),
      .o_out_fields    (),
      .o_bank_hold     (bank_hold),
      .o_ops_increment (ops_increment),
      .o_sat_increment (sat_increment)
  );

endmodule
