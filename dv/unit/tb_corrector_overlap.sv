// ============================================================================
// tb_corrector_overlap.sv  Harness for the corrector in overlap mode
// ============================================================================

module tb_corrector_overlap
  import gmb_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Chain
    input  logic                                     chain_valid,
    output logic                                     chain_stop,
    input  line_tag_t                                chain_tag,
    input  sum_t                                     chain_value,
    // Record deadline
    input  logic                                     record_valid,
    input  logic         [ 1:0]                      window_id,
    input  logic                                     skip,
    // Window information
    input  descriptor_t  [ 3:0]                      desc,
    input  logic         [ 3:0]                      overlap,
    input  logic         [ 3:0][NUM_LINES-1:0][15:0] sines,
    input  logic         [ 3:0][          7:0]       status,
    input  logic         [ 1:0][         12:0]       tx_per_frame,
    input  logic                                     format0,
    input  logic                                     format1,
    input  iq_bank_t                                 iq_bank0,
    input  iq_bank_t                                 iq_bank1,
    input  logic         [15:0]                      bank_gen,
    // Table port
    output logic                                     table_req,
    output logic                                     table_bank,
    output logic         [ 8:0]                      table_addr,
    input  logic         [16:0]                      table_data,
    // Output
    output logic                                     line_valid,
    output logic         [ 2:0]                      line_record,
    output logic                                     line_first,
    output logic                                     line_last,
    output logic         [14:0]                      line_sample,
    output logic         [23:0]                      line_value,
    output logic                                     line_bank,
    output iq_settings_t                             line_settings,
    output logic         [15:0]                      line_frame,
    output logic         [11:0]                      line_tx_index,
    output logic         [ 1:0]                      line_number,
    output logic                                     line_overlap,
    output logic         [15:0]                      line_direction,
    output logic         [15:0]                      line_angle,
    output logic         [14:0]                      line_length,
    output logic         [ 7:0]                      line_status,
    output logic                                     window_done,
    output logic         [ 1:0]                      window_done_id,
    // Line store activity
    output logic                                     store_enable,
    output logic                                     store_write
);

  // Reset held from time 0
  // The simulator can evaluate a clock edge at time 0 from its random start
  // state, before the testbench drives rst_n. Reset is therefore forced until
  // the first edge of clk, so no flop or assertion sees that edge out of reset.
  logic clk_seen = 1'b0;
  logic rst_held_n;

  always @(posedge clk) clk_seen <= 1'b1;

  assign rst_held_n = rst_n && clk_seen;

  descriptor_t                    desc_array        [4];
  record_t                        record_array      [4];
  status_t                        status_array      [4];
  logic        [TX_INDEX_WIDTH:0] tx_per_frame_array[2];
  logic                           format_array      [2];
  iq_bank_t                       iq_bank_array     [2];
  window_id_t                     unused_window;

  assign format_array[0]  = format0;
  assign format_array[1]  = format1;
  assign iq_bank_array[0] = iq_bank0;
  assign iq_bank_array[1] = iq_bank1;

  for (genvar w = 0; w < 4; w++) begin : g_window
    assign desc_array[w]   = desc[w];
    assign status_array[w] = status[w];
    always_comb begin
      record_array[w]         = '0;
      record_array[w].overlap = overlap[w];
      for (int l = 0; l < NUM_LINES; l++) begin
        record_array[w].sine[l] = sines[w][l];
      end
    end
  end

  assign tx_per_frame_array[0] = tx_per_frame[0];
  assign tx_per_frame_array[1] = tx_per_frame[1];

  gmb_corrector u_corrector (
      .i_clk           (clk),
      .i_rst_n         (rst_held_n),
      .i_chain_valid   (chain_valid),
      .o_chain_stop    (chain_stop),
      .i_chain_tag     (chain_tag),
      .i_chain_value   (chain_value),
      .i_record_valid  (record_valid),
      .i_window_id     (window_id),
      .i_skip          (skip),
      .i_desc          (desc_array),
      .i_record        (record_array),
      .i_status        (status_array),
      .i_tx_per_frame  (tx_per_frame_array),
      .i_format        (format_array),
      .i_iq_bank       (iq_bank_array),
      .i_bank_gen      (bank_gen),
      .o_table_req     (table_req),
      .o_table_bank    (table_bank),
      .o_table_addr    (table_addr),
      .i_table_data    (table_data),
      .o_line_valid    (line_valid),
      .o_line_record   (line_record),
      .o_line_first    (line_first),
      .o_line_last     (line_last),
      .o_line_sample   (line_sample),
      .o_line_value    (line_value),
      .o_line_settings (line_settings),
      .o_line_format16 (line_bank),
      .o_line_window   (unused_window),
      .o_line_frame    (line_frame),
      .o_line_tx_index (line_tx_index),
      .o_line_number   (line_number),
      .o_line_overlap  (line_overlap),
      .o_line_direction(line_direction),
      .o_line_angle    (line_angle),
      .o_line_length   (line_length),
      .o_line_status   (line_status),
      .o_window_done   (window_done),
      .o_window_done_id(window_done_id)
  );

  // The store RAM port, observed for the access count
  assign store_enable = u_corrector.u_line_store.ram_en;
  assign store_write  = u_corrector.u_line_store.i_write;

endmodule
