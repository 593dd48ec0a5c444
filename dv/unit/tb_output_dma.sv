// ============================================================================
// tb_output_dma.sv  Harness for the output DMA
// ============================================================================

module tb_output_dma
  import gmb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    // Line tokens, line_first being the open token
    input  logic         line_valid,
    input  logic [  2:0] line_record,
    input  logic         line_first,
    input  logic         line_data,
    input  logic         line_last,
    input  logic [ 23:0] line_value,
    input  logic [ 23:0] line_value_q,
    input  logic         line_saturated,
    input  logic         line_iq,
    input  logic [  1:0] line_decim,
    input  logic         line_bank,
    input  logic [ 15:0] line_frame,
    input  logic [ 11:0] line_tx_index,
    input  logic [  1:0] line_number,
    input  logic         line_overlap,
    input  logic [ 15:0] line_direction,
    input  logic [ 15:0] line_angle,
    input  logic [ 14:0] line_length,
    input  logic [  7:0] line_status,
    input  logic [  1:0] line_window,
    input  logic [ 31:0] window_status_word,
    input  logic [  3:0] window_final,
    // AXI4 write channels
    output logic [  3:0] m_axi_awid,
    output logic [ 39:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_awlock,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    // Ring
    input  logic [ 39:0] ring_base,
    input  logic [ 15:0] ring_slots,
    input  logic [  4:0] ring_slot_shift,
    input  logic [ 15:0] ring_consumer,
    input  logic         ring_clear,
    input  logic         format0,
    input  logic         format1,
    output logic [ 15:0] ring_producer,
    output logic         dma_idle,
    output logic         record_done,
    output logic         line_drop_event,
    output logic         bus_error_event,
    output logic         header_error,
    output logic [ 15:0] header_error_slot
);

  // Reset held from time 0
  // The simulator can evaluate a clock edge at time 0 from its random start
  // state, before the testbench drives rst_n. Reset is therefore forced until
  // the first edge of clk, so no flop or assertion sees that edge out of reset.
  logic clk_seen = 1'b0;
  logic rst_held_n;

  always @(posedge clk) clk_seen <= 1'b1;

  assign rst_held_n = rst_n && clk_seen;

  logic    format       [2];
  status_t window_status[4];

  assign format[0] = format0;
  assign format[1] = format1;

  for (genvar w = 0; w < 4; w++) begin : g_window_status
    assign window_status[w] = window_status_word[8*w+:8];
  end

  // Lane 0 carries every record, with the fields of a four-line bank, in
  // which records 4 and 5 hold stored lines. Lane 1 is idle.
  logic                 lane_valid    [NUM_LANES];
  logic          [ 2:0] lane_record   [NUM_LANES];
  logic                 lane_open     [NUM_LANES];
  logic                 lane_data     [NUM_LANES];
  logic                 lane_last     [NUM_LANES];
  out_t                 lane_value    [NUM_LANES];
  out_t                 lane_value_q  [NUM_LANES];
  logic                 lane_saturated[NUM_LANES];
  logic                 lane_format16 [NUM_LANES];
  logic                 lane_iq       [NUM_LANES];
  logic          [ 1:0] lane_decim    [NUM_LANES];
  window_id_t           lane_window   [NUM_LANES];
  logic          [15:0] lane_frame    [NUM_LANES];
  logic          [11:0] lane_tx_index [NUM_LANES];
  logic          [ 3:0] lane_number   [NUM_LANES];
  logic                 lane_overlap  [NUM_LANES];
  logic          [15:0] lane_direction[NUM_LANES];
  sine_t                lane_angle    [NUM_LANES];
  sample_index_t        lane_length   [NUM_LANES];
  status_t              lane_status   [NUM_LANES];
  lane_fields_t         lane_fields   [NUM_LANES];

  assign lane_valid[0]     = line_valid;
  assign lane_record[0]    = line_record;
  assign lane_open[0]      = line_first;
  assign lane_data[0]      = line_data;
  assign lane_last[0]      = line_last;
  assign lane_value[0]     = line_value;
  assign lane_value_q[0]   = line_value_q;
  assign lane_saturated[0] = line_saturated;
  assign lane_format16[0]  = format[line_bank];
  assign lane_iq[0]        = line_iq;
  assign lane_decim[0]     = line_decim;
  assign lane_window[0]    = line_window;
  assign lane_frame[0]     = line_frame;
  assign lane_tx_index[0]  = line_tx_index;
  assign lane_number[0]    = 4'(line_number);
  assign lane_overlap[0]   = line_overlap;
  assign lane_direction[0] = line_direction;
  assign lane_angle[0]     = line_angle;
  assign lane_length[0]    = line_length;
  assign lane_status[0]    = line_status;
  assign lane_fields[0]    = '{stored: (line_record >= 3'd4), default: '0};

  assign lane_valid[1]     = 1'b0;
  assign lane_record[1]    = '0;
  assign lane_open[1]      = 1'b0;
  assign lane_data[1]      = 1'b0;
  assign lane_last[1]      = 1'b0;
  assign lane_value[1]     = '0;
  assign lane_value_q[1]   = '0;
  assign lane_saturated[1] = 1'b0;
  assign lane_format16[1]  = 1'b0;
  assign lane_iq[1]        = 1'b0;
  assign lane_decim[1]     = '0;
  assign lane_window[1]    = '0;
  assign lane_frame[1]     = '0;
  assign lane_tx_index[1]  = '0;
  assign lane_number[1]    = '0;
  assign lane_overlap[1]   = 1'b0;
  assign lane_direction[1] = '0;
  assign lane_angle[1]     = '0;
  assign lane_length[1]    = '0;
  assign lane_status[1]    = '0;
  assign lane_fields[1]    = '0;

  gmb_output_dma u_dma (
      .i_clk              (clk),
      .i_rst_n            (rst_held_n),
      .i_line_valid       (lane_valid),
      .i_line_record      (lane_record),
      .i_line_open        (lane_open),
      .i_line_data        (lane_data),
      .i_line_last        (lane_last),
      .i_line_value       (lane_value),
      .i_line_value_q     (lane_value_q),
      .i_line_saturated   (lane_saturated),
      .i_line_format16    (lane_format16),
      .i_line_iq          (lane_iq),
      .i_line_decim       (lane_decim),
      .i_line_window      (lane_window),
      .i_line_frame       (lane_frame),
      .i_line_tx_index    (lane_tx_index),
      .i_line_number      (lane_number),
      .i_line_overlap     (lane_overlap),
      .i_line_direction   (lane_direction),
      .i_line_angle       (lane_angle),
      .i_line_length      (lane_length),
      .i_line_status      (lane_status),
      .i_line_fields      (lane_fields),
      .i_window_status    (window_status),
      .i_window_final     (window_final),
      .o_axi_awid         (m_axi_awid),
      .o_axi_awaddr       (m_axi_awaddr),
      .o_axi_awlen        (m_axi_awlen),
      .o_axi_awsize       (m_axi_awsize),
      .o_axi_awburst      (m_axi_awburst),
      .o_axi_awlock       (m_axi_awlock),
      .o_axi_awcache      (m_axi_awcache),
      .o_axi_awprot       (m_axi_awprot),
      .o_axi_awvalid      (m_axi_awvalid),
      .i_axi_awready      (m_axi_awready),
      .o_axi_wdata        (m_axi_wdata),
      .o_axi_wstrb        (m_axi_wstrb),
      .o_axi_wlast        (m_axi_wlast),
      .o_axi_wvalid       (m_axi_wvalid),
      .i_axi_wready       (m_axi_wready),
      .i_axi_bid          (m_axi_bid),
      .i_axi_bresp        (m_axi_bresp),
      .i_axi_bvalid       (m_axi_bvalid),
      .o_axi_bready       (m_axi_bready),
      .i_ring_base        (ring_base),
      .i_ring_slots       (ring_slots),
      .i_ring_slot_shift  (ring_slot_shift),
      .i_ring_consumer    (ring_consumer),
      .i_ring_clear       (ring_clear),
      .o_ring_producer    (ring_producer),
      .o_dma_idle         (dma_idle),
      .o_record_done      (record_done),
      .o_line_drop_event  (line_drop_event),
      .o_bus_error_event  (bus_error_event),
      .o_header_error     (header_error),
      .o_header_error_slot(header_error_slot)
  );

endmodule
