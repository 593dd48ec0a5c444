// ============================================================================
// tb_cascade_corrector.sv  Harness for three cascade nodes and the corrector
// ============================================================================

module tb_cascade_corrector
  import gmb_pkg::*;
#(
    parameter int NODES = 3
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       tick,
    // Slice partials
    input  logic        [    NODES-1:0]                acc_valid,
    output logic        [    NODES-1:0]                acc_stop,
    input  tag_t        [    NODES-1:0]                acc_tag,
    input  logic        [    NODES-1:0][          1:0] acc_group,
    input  partial_t    [    NODES-1:0][NUM_LINES-1:0] acc_partial,
    // Window information
    input  logic        [          1:0]                window_id,
    input  logic                                       record_valid,
    input  logic        [          1:0]                line_mode,
    input  logic                                       skip,
    input  logic        [         14:0]                length,
    input  logic                                       wake_valid,
    input  logic        [    NODES-1:0][         14:0] wake_sample,
    input  logic        [    NODES-1:0]                abandon,
    input  logic        [          1:0]                abandon_id,
    input  descriptor_t [          3:0]                desc,
    input  logic        [          3:0][          7:0] status,
    input  logic        [          3:0][         15:0] angle,
    input  logic        [          3:0]                overlap,
    input  logic        [         12:0]                tx_per_frame,
    // Table port
    output logic                                       table_req,
    output logic                                       table_bank,
    output logic        [          8:0]                table_addr,
    input  logic        [         16:0]                table_data,
    // Output
    output logic                                       line_valid,
    output logic        [          2:0]                line_record,
    output logic                                       line_first,
    output logic                                       line_last,
    output logic        [         14:0]                line_sample,
    output logic        [         23:0]                line_value,
    output logic        [         15:0]                line_direction,
    output logic        [         15:0]                line_angle,
    output logic        [          7:0]                line_status,
    output logic                                       window_done,
    output logic        [          1:0]                window_done_id,
    output logic        [    NODES-1:0]                tag_error,
    // Chain probes
    output logic                                       head_valid,
    output logic        [         14:0]                head_sample,
    output logic        [          1:0]                head_group,
    output logic                                       corrector_stop,
    output logic        [          4:0]                corrector_fill,
    // Chain output taken by the testbench in place of the corrector
    input  logic                                       corrector_off,
    input  logic                                       tag_check_off,
    input  logic                                       out_stop,
    output logic                                       out_valid,
    output tag_t                                       out_tag,
    output logic        [          1:0]                out_group,
    output sum_t        [NUM_LINES-1:0]                out_value
);

  // Reset held from time 0
  // The simulator can evaluate a clock edge at time 0 from its random start
  // state, before the testbench drives rst_n. Reset is therefore forced until
  // the first edge of clk, so no flop or assertion sees that edge out of reset.
  logic clk_seen = 1'b0;
  logic rst_held_n;

  always @(posedge clk) clk_seen <= 1'b1;

  assign rst_held_n = rst_n && clk_seen;

  logic                        chain_valid[NODES+1];
  logic                        chain_stop [NODES+1];
  tag_t                        chain_tag  [NODES+1];
  logic [LINE_GROUP_WIDTH-1:0] chain_group[NODES+1];
  sum_t [       NUM_LINES-1:0] chain_value[NODES+1];

  assign chain_valid[0] = 1'b0;
  assign chain_tag[0]   = '0;
  assign chain_group[0] = '0;
  assign chain_value[0] = '0;

  for (genvar k = 0; k < NODES; k++) begin : g_node
    window_id_t unused_error_window;

    // A test of the tag error path turns off the node's own assertion on it
    always @(posedge tag_check_off) $assertoff(0, u_node.a_tag_match);

    gmb_cascade_node #(
        .SLICE_INDEX(k),
        .IS_HEAD    (k == 0)
    ) u_node (
        .i_clk             (clk),
        .i_rst_n           (rst_held_n),
        .i_tick            (tick),
        .i_acc_valid       (acc_valid[k]),
        .o_acc_stop        (acc_stop[k]),
        .i_acc_tag         (acc_tag[k]),
        .i_acc_group       (acc_group[k]),
        .i_acc_partial     (acc_partial[k]),
        .i_chain_valid     (chain_valid[k]),
        .o_chain_stop      (chain_stop[k]),
        .i_chain_tag       (chain_tag[k]),
        .i_chain_group     (chain_group[k]),
        .i_chain_value     (chain_value[k]),
        .o_chain_valid     (chain_valid[k+1]),
        .i_chain_stop      (chain_stop[k+1]),
        .o_chain_tag       (chain_tag[k+1]),
        .o_chain_group     (chain_group[k+1]),
        .o_chain_value     (chain_value[k+1]),
        .i_window_id       (window_id),
        .i_record_valid    (record_valid),
        .i_line_mode       (line_mode),
        .i_skip            (skip),
        .i_length          (length),
        .i_wake_valid      (wake_valid),
        .i_wake_sample     (wake_sample[k]),
        .i_abandon         (abandon[k]),
        .i_abandon_id      (abandon_id),
        .o_tag_error_event (tag_error[k]),
        .o_tag_error_window(unused_error_window)
    );
  end

  // A token leaves the head when node 1 takes it
  assign head_valid     = chain_valid[1] && !chain_stop[1];
  assign head_sample    = chain_tag[1].sample;
  assign head_group     = chain_group[1];
  assign corrector_stop = line_token_stop;
  assign corrector_fill = u_corrector.input_count;

  // Four-line adapter, as at the top level
  logic                       line_token_valid;
  logic                       line_token_stop;
  line_tag_t                  line_token_tag;
  sum_t                       line_token_value;
  logic      [LINE_WIDTH-1:0] adapter_line_r;

  assign line_token_valid = chain_valid[NODES] && !corrector_off;
  assign line_token_tag = '{tag: chain_tag[NODES], line: adapter_line_r};
  assign line_token_value = chain_value[NODES][adapter_line_r];
  assign chain_stop[NODES] = corrector_off ? out_stop :
      (line_token_stop || adapter_line_r != LINE_WIDTH'(NUM_LINES - 1));

  always_ff @(posedge clk) begin
    if (!rst_held_n) begin
      adapter_line_r <= '0;
    end else if (line_token_valid && !line_token_stop) begin
      adapter_line_r <= adapter_line_r + 1'b1;
    end
  end

  assign out_valid = corrector_off && chain_valid[NODES];
  assign out_tag   = chain_tag[NODES];
  assign out_group = chain_group[NODES];
  assign out_value = chain_value[NODES];

  descriptor_t                    desc_array        [4];
  record_t                        record_array      [4];
  status_t                        status_array      [4];
  logic        [TX_INDEX_WIDTH:0] tx_per_frame_array[2];

  for (genvar w = 0; w < 4; w++) begin : g_window
    assign desc_array[w]   = desc[w];
    assign status_array[w] = status[w];
    always_comb begin
      record_array[w]         = '0;
      record_array[w].sine    = angle;
      record_array[w].overlap = overlap[w];
    end
  end

  assign tx_per_frame_array[0] = tx_per_frame;
  assign tx_per_frame_array[1] = tx_per_frame;

  logic       unused_format16;
  window_id_t unused_window;
  logic       format_array    [2];
  iq_bank_t   iq_bank_array   [2];

  assign format_array[0]  = 1'b0;
  assign format_array[1]  = 1'b0;
  assign iq_bank_array[0] = '0;
  assign iq_bank_array[1] = '0;
  logic          [   FRAME_WIDTH-1:0] unused_frame;
  logic          [TX_INDEX_WIDTH-1:0] unused_tx_index;
  logic          [    LINE_WIDTH-1:0] unused_number;
  logic                               unused_overlap;
  sample_index_t                      unused_length;
  iq_settings_t                       unused_settings;

  gmb_corrector u_corrector (
      .i_clk           (clk),
      .i_rst_n         (rst_held_n),
      .i_chain_valid   (line_token_valid),
      .o_chain_stop    (line_token_stop),
      .i_chain_tag     (line_token_tag),
      .i_chain_value   (line_token_value),
      .i_record_valid  (record_valid),
      .i_window_id     (window_id),
      .i_skip          (skip),
      .i_desc          (desc_array),
      .i_record        (record_array),
      .i_status        (status_array),
      .i_tx_per_frame  (tx_per_frame_array),
      .i_format        (format_array),
      .i_iq_bank       (iq_bank_array),
      .i_bank_gen      ('0),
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
      .o_line_settings (unused_settings),
      .o_line_format16 (unused_format16),
      .o_line_window   (unused_window),
      .o_line_frame    (unused_frame),
      .o_line_tx_index (unused_tx_index),
      .o_line_number   (unused_number),
      .o_line_overlap  (unused_overlap),
      .o_line_direction(line_direction),
      .o_line_angle    (line_angle),
      .o_line_length   (unused_length),
      .o_line_status   (line_status),
      .o_window_done   (window_done),
      .o_window_done_id(window_done_id)
  );

endmodule
