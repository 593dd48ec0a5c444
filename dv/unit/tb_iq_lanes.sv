// ============================================================================
// tb_iq_lanes.sv  Harness for both IQ demodulator lanes
// ============================================================================

module tb_iq_lanes
  import gmb_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in0_valid,
    input  logic [                     2:0] in0_record,
    input  logic                            in0_first,
    input  logic                            in0_last,
    input  logic [  SAMPLE_INDEX_WIDTH-1:0] in0_sample,
    input  logic [           OUT_WIDTH-1:0] in0_value,
    input  logic                            in0_iq,
    input  logic [      IQ_DECIM_WIDTH-1:0] in0_decim,
    input  logic [      IQ_PHASE_WIDTH-1:0] in0_phase_inc,
    input  logic                            in0_format16,
    input  logic                            in0_bank,
    input  logic [     WINDOW_ID_WIDTH-1:0] in0_window,
    input  logic [         FRAME_WIDTH-1:0] in0_frame,
    input  logic [      TX_INDEX_WIDTH-1:0] in0_tx_index,
    input  logic [   HEADER_LINE_WIDTH-1:0] in0_number,
    input  logic                            in0_overlap,
    input  logic [                    15:0] in0_direction,
    input  logic [          SINE_WIDTH-1:0] in0_angle,
    input  logic [  SAMPLE_INDEX_WIDTH-1:0] in0_length,
    input  logic [        STATUS_WIDTH-1:0] in0_status,
    input  logic [$bits(lane_fields_t)-1:0] in0_fields,
    input  logic                            in1_valid,
    input  logic [                     2:0] in1_record,
    input  logic                            in1_first,
    input  logic                            in1_last,
    input  logic [  SAMPLE_INDEX_WIDTH-1:0] in1_sample,
    input  logic [           OUT_WIDTH-1:0] in1_value,
    input  logic                            in1_iq,
    input  logic [      IQ_DECIM_WIDTH-1:0] in1_decim,
    input  logic [      IQ_PHASE_WIDTH-1:0] in1_phase_inc,
    input  logic                            in1_format16,
    input  logic                            in1_bank,
    input  logic [     WINDOW_ID_WIDTH-1:0] in1_window,
    input  logic [         FRAME_WIDTH-1:0] in1_frame,
    input  logic [      TX_INDEX_WIDTH-1:0] in1_tx_index,
    input  logic [   HEADER_LINE_WIDTH-1:0] in1_number,
    input  logic                            in1_overlap,
    input  logic [                    15:0] in1_direction,
    input  logic [          SINE_WIDTH-1:0] in1_angle,
    input  logic [  SAMPLE_INDEX_WIDTH-1:0] in1_length,
    input  logic [        STATUS_WIDTH-1:0] in1_status,
    input  logic [$bits(lane_fields_t)-1:0] in1_fields,
    output logic                            out0_valid,
    output logic [                     2:0] out0_record,
    output logic                            out0_open,
    output logic                            out0_data,
    output logic                            out0_last,
    output logic [           OUT_WIDTH-1:0] out0_value,
    output logic [           OUT_WIDTH-1:0] out0_value_q,
    output logic                            out0_saturated,
    output logic                            out0_format16,
    output logic                            out0_iq,
    output logic [      IQ_DECIM_WIDTH-1:0] out0_decim,
    output logic [     WINDOW_ID_WIDTH-1:0] out0_window,
    output logic [         FRAME_WIDTH-1:0] out0_frame,
    output logic [      TX_INDEX_WIDTH-1:0] out0_tx_index,
    output logic [   HEADER_LINE_WIDTH-1:0] out0_number,
    output logic                            out0_overlap,
    output logic [                    15:0] out0_direction,
    output logic [          SINE_WIDTH-1:0] out0_angle,
    output logic [  SAMPLE_INDEX_WIDTH-1:0] out0_length,
    output logic [        STATUS_WIDTH-1:0] out0_status,
    output logic [$bits(lane_fields_t)-1:0] out0_fields,
    output logic                            out1_valid,
    output logic [                     2:0] out1_record,
    output logic                            out1_open,
    output logic                            out1_data,
    output logic                            out1_last,
    output logic [           OUT_WIDTH-1:0] out1_value,
    output logic [           OUT_WIDTH-1:0] out1_value_q,
    output logic                            out1_saturated,
    output logic                            out1_format16,
    output logic                            out1_iq,
    output logic [      IQ_DECIM_WIDTH-1:0] out1_decim,
    output logic [     WINDOW_ID_WIDTH-1:0] out1_window,
    output logic [         FRAME_WIDTH-1:0] out1_frame,
    output logic [      TX_INDEX_WIDTH-1:0] out1_tx_index,
    output logic [   HEADER_LINE_WIDTH-1:0] out1_number,
    output logic                            out1_overlap,
    output logic [                    15:0] out1_direction,
    output logic [          SINE_WIDTH-1:0] out1_angle,
    output logic [  SAMPLE_INDEX_WIDTH-1:0] out1_length,
    output logic [        STATUS_WIDTH-1:0] out1_status,
    output logic [$bits(lane_fields_t)-1:0] out1_fields,
    input  logic [   $bits(iq_table_t)-1:0] coeff0,
    input  logic [   $bits(iq_table_t)-1:0] coeff1,
    output logic [                     1:0] bank_hold,
    output logic [  IQ_EVENT_OPS_WIDTH-1:0] ops_increment,
    output logic [  IQ_EVENT_SAT_WIDTH-1:0] sat_increment
);

  // Reset held until the first edge of clk, as in the unit harness
  logic clk_seen = 1'b0;
  logic rst_held_n;

  always @(posedge clk) clk_seen <= 1'b1;

  assign rst_held_n = rst_n && clk_seen;

  iq_table_t coeff[2];

  assign coeff[0] = coeff0;
  assign coeff[1] = coeff1;

  logic         [                  1:0] lane_hold   [NUM_LANES];
  logic         [IQ_OPS_STEP_WIDTH-1:0] lane_ops    [NUM_LANES];
  logic         [IQ_SAT_STEP_WIDTH-1:0] lane_sat    [NUM_LANES];

  // Lane 0
  iq_settings_t                         settings0;
  lane_fields_t                         out_fields0;

  assign settings0.iq        = in0_iq;
  assign settings0.decim     = in0_decim;
  assign settings0.phase_inc = in0_phase_inc;
  assign settings0.format16  = in0_format16;
  assign settings0.bank      = in0_bank;
  assign out0_fields         = out_fields0;

  gmb_iq_demod #(
      .NUM_RECORDS(LANE_RECORDS),
      .LANE_GATE  (0)
  ) u_lane0 (
      .i_clk           (clk),
      .i_rst_n         (rst_held_n),
      .i_line_valid    (in0_valid),
      .i_line_record   (in0_record),
      .i_line_first    (in0_first),
      .i_line_last     (in0_last),
      .i_line_sample   (in0_sample),
      .i_line_value    (in0_value),
      .i_line_settings (settings0),
      .i_line_window   (in0_window),
      .i_line_frame    (in0_frame),
      .i_line_tx_index (in0_tx_index),
      .i_line_number   (in0_number),
      .i_line_overlap  (in0_overlap),
      .i_line_direction(in0_direction),
      .i_line_angle    (in0_angle),
      .i_line_length   (in0_length),
      .i_line_status   (in0_status),
      .i_line_fields   (in0_fields),
      .i_coeff         (coeff),
      .o_out_valid     (out0_valid),
      .o_out_record    (out0_record),
      .o_out_open      (out0_open),
      .o_out_data      (out0_data),
      .o_out_last      (out0_last),
      .o_out_value     (out0_value),
      .o_out_value_q   (out0_value_q),
      .o_out_saturated (out0_saturated),
      .o_out_format16  (out0_format16),
      .o_out_iq        (out0_iq),
      .o_out_decim     (out0_decim),
      .o_out_window    (out0_window),
      .o_out_frame     (out0_frame),
      .o_out_tx_index  (out0_tx_index),
      .o_out_number    (out0_number),
      .o_out_overlap   (out0_overlap),
      .o_out_direction (out0_direction),
      .o_out_angle     (out0_angle),
      .o_out_length    (out0_length),
      .o_out_status    (out0_status),
      .o_out_fields    (out_fields0),
      .o_bank_hold     (lane_hold[0]),
      .o_ops_increment (lane_ops[0]),
      .o_sat_increment (lane_sat[0])
  );

  // Lane 1
  iq_settings_t settings1;
  lane_fields_t out_fields1;

  assign settings1.iq        = in1_iq;
  assign settings1.decim     = in1_decim;
  assign settings1.phase_inc = in1_phase_inc;
  assign settings1.format16  = in1_format16;
  assign settings1.bank      = in1_bank;
  assign out1_fields         = out_fields1;

  gmb_iq_demod #(
      .NUM_RECORDS(LANE_RECORDS),
      .LANE_GATE  (1)
  ) u_lane1 (
      .i_clk           (clk),
      .i_rst_n         (rst_held_n),
      .i_line_valid    (in1_valid),
      .i_line_record   (in1_record),
      .i_line_first    (in1_first),
      .i_line_last     (in1_last),
      .i_line_sample   (in1_sample),
      .i_line_value    (in1_value),
      .i_line_settings (settings1),
      .i_line_window   (in1_window),
      .i_line_frame    (in1_frame),
      .i_line_tx_index (in1_tx_index),
      .i_line_number   (in1_number),
      .i_line_overlap  (in1_overlap),
      .i_line_direction(in1_direction),
      .i_line_angle    (in1_angle),
      .i_line_length   (in1_length),
      .i_line_status   (in1_status),
      .i_line_fields   (in1_fields),
      .i_coeff         (coeff),
      .o_out_valid     (out1_valid),
      .o_out_record    (out1_record),
      .o_out_open      (out1_open),
      .o_out_data      (out1_data),
      .o_out_last      (out1_last),
      .o_out_value     (out1_value),
      .o_out_value_q   (out1_value_q),
      .o_out_saturated (out1_saturated),
      .o_out_format16  (out1_format16),
      .o_out_iq        (out1_iq),
      .o_out_decim     (out1_decim),
      .o_out_window    (out1_window),
      .o_out_frame     (out1_frame),
      .o_out_tx_index  (out1_tx_index),
      .o_out_number    (out1_number),
      .o_out_overlap   (out1_overlap),
      .o_out_direction (out1_direction),
      .o_out_angle     (out1_angle),
      .o_out_length    (out1_length),
      .o_out_status    (out1_status),
      .o_out_fields    (out_fields1),
      .o_bank_hold     (lane_hold[1]),
      .o_ops_increment (lane_ops[1]),
      .o_sat_increment (lane_sat[1])
  );

  gmb_iq_events u_events (
      .i_clk          (clk),
      .i_rst_n        (rst_held_n),
      .i_bank_hold    (lane_hold),
      .i_ops_increment(lane_ops),
      .i_sat_increment(lane_sat),
      .o_bank_hold    (bank_hold),
      .o_ops_increment(ops_increment),
      .o_sat_increment(sat_increment)
  );

endmodule
