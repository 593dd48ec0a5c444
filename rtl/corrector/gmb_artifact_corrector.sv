// ============================================================================
// gmb_artifact_corrector.sv  Line-artifact corrector beside its line store
// ============================================================================

module gmb_artifact_corrector
  import gmb_pkg::*;
#(
    parameter  int RECORD_WIDTH     = LANE_RECORD_WIDTH,
    localparam int GEN_WIDTH        = 16,
    localparam int UPPER_DATA_WIDTH = LINES_PER_GROUP * GAIN_WIDTH
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // Chain from the last cascade node
    input  logic                                          i_chain_valid,
    output logic                                          o_chain_stop,
    input  tag_t                                          i_chain_tag,
    input  logic             [      LINE_GROUP_WIDTH-1:0] i_chain_group,
    input  sum_t             [       LINES_PER_GROUP-1:0] i_chain_value,
    // Record deadline of every accepted window
    input  logic                                          i_record_valid,
    input  window_id_t                                    i_window_id,
    input  logic                                          i_skip,
    // Window information, indexed by window id
    input  descriptor_t                                   i_desc           [        4],
    input  record_t                                       i_record         [        4],
    input  compound_fields_t                              i_compound       [        4],
    input  line_sines_t                                   i_line_sine      [        4],
    input  status_t                                       i_status         [        4],
    input  logic             [          TX_INDEX_WIDTH:0] i_tx_per_frame   [        2],
    input  logic                                          i_format         [        2],
    input  iq_bank_t                                      i_iq_bank        [        2],
    input  logic             [       LINE_MODE_WIDTH-1:0] i_line_mode      [        2],
    input  logic             [             GEN_WIDTH-1:0] i_bank_gen,
    // Table read port
    output logic                                          o_table_req,
    output logic                                          o_table_bank,
    output logic             [                       8:0] o_table_addr,
    input  logic             [                      16:0] i_table_data,
    // Upper gain port
    output logic                                          o_upper_req,
    output logic                                          o_upper_bank,
    output logic             [UPPER_TABLE_ADDR_WIDTH-1:0] o_upper_addr,
    input  logic             [      UPPER_DATA_WIDTH-1:0] i_upper_data,
    // Line samples to the IQ demodulator, one stream per lane
    output logic                                          o_line_valid     [NUM_LANES],
    output logic             [          RECORD_WIDTH-1:0] o_line_record    [NUM_LANES],
    output logic                                          o_line_first     [NUM_LANES],
    output logic                                          o_line_last      [NUM_LANES],
    output sample_index_t                                 o_line_sample    [NUM_LANES],
    output out_t                                          o_line_value     [NUM_LANES],
    output iq_settings_t                                  o_line_settings  [NUM_LANES],
    output logic                                          o_line_format16  [NUM_LANES],
    output window_id_t                                    o_line_window    [NUM_LANES],
    output logic             [           FRAME_WIDTH-1:0] o_line_frame     [NUM_LANES],
    output logic             [        TX_INDEX_WIDTH-1:0] o_line_tx_index  [NUM_LANES],
    output logic             [  CORRECTOR_LINE_WIDTH-1:0] o_line_number    [NUM_LANES],
    output logic                                          o_line_overlap   [NUM_LANES],
    output logic             [                      15:0] o_line_direction [NUM_LANES],
    output sine_t                                         o_line_angle     [NUM_LANES],
    output sample_index_t                                 o_line_length    [NUM_LANES],
    output status_t                                       o_line_status    [NUM_LANES],
    output logic             [    HEADER_LINES_WIDTH-1:0] o_line_lines     [NUM_LANES],
    output logic                                          o_line_compound  [NUM_LANES],
    output logic                                          o_line_diverging [NUM_LANES],
    output logic             [   CONTRIBUTIONS_WIDTH-1:0] o_line_contrib   [NUM_LANES],
    output logic                                          o_line_incomplete[NUM_LANES],
    output logic                                          o_line_stored    [NUM_LANES],
    // Lines lost to compounding
    output logic             [      LOST_COUNT_WIDTH-1:0] o_lost_count,
    // Window done
    output logic                                          o_window_done,
    output window_id_t                                    o_window_done_id
);

  // The line store sits beside the corrector's logic, joined by ports. Its
  // wide registers have a gate of their own inside the store on the
  // corrector's enable, which gives the same clock as the corrector's wide
  // gate.
  logic                                 store_read;
  logic                                 store_collect;
  logic                                 store_write;
  sample_index_t                        store_sample;
  logic                                 store_line;
  out_t                                 store_value;
  sample_index_t                        partner_sample;
  logic                                 partner_line;
  out_t                                 partner_value;
  logic                                 flush_start;
  logic                                 flush_drop;
  sample_index_t                        store_length;
  logic                                 flush_hurry;
  logic                                 flush_take;
  logic                                 flush_valid;
  logic                                 flush_line;
  sample_index_t                        flush_sample;
  logic                                 flush_first;
  logic                                 flush_last;
  out_t                                 flush_value;
  logic                                 flush_active;
  logic                                 flush_started;
  sample_index_t                        flush_covered;
  logic                                 group_read;
  logic          [STORE_ADDR_WIDTH-1:0] group_read_addr;
  logic          [STORE_SLOT_WIDTH-1:0] partial_slot    [NUM_LANES];
  out_t                                 partial         [NUM_LANES];
  logic                                 gather;
  logic          [STORE_SLOT_WIDTH-1:0] gather_slot;
  logic          [STORE_ADDR_WIDTH-1:0] gather_addr;
  out_t                                 gather_value    [NUM_LANES];
  logic                                 write_pending;
  logic                                 wide_enable;

  gmb_corrector #(
      .RECORD_WIDTH(RECORD_WIDTH)
  ) u_corrector (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_chain_valid    (i_chain_valid),
      .o_chain_stop     (o_chain_stop),
      .i_chain_tag      (i_chain_tag),
      .i_chain_group    (i_chain_group),
      .i_chain_value    (i_chain_value),
      .i_record_valid   (i_record_valid),
      .i_window_id      (i_window_id),
      .i_skip           (i_skip),
      .i_desc           (i_desc),
      .i_record         (i_record),
      .i_compound       (i_compound),
      .i_line_sine      (i_line_sine),
      .i_status         (i_status),
      .i_tx_per_frame   (i_tx_per_frame),
      .i_format         (i_format),
      .i_iq_bank        (i_iq_bank),
      .i_line_mode      (i_line_mode),
      .i_bank_gen       (i_bank_gen),
      .o_table_req      (o_table_req),
      .o_table_bank     (o_table_bank),
      .o_table_addr     (o_table_addr),
      .i_table_data     (i_table_data),
      .o_upper_req      (o_upper_req),
      .o_upper_bank     (o_upper_bank),
      .o_upper_addr     (o_upper_addr),
      .i_upper_data     (i_upper_data),
      .o_store_read     (store_read),
      .o_store_collect  (store_collect),
      .o_store_write    (store_write),
      .o_store_sample   (store_sample),
      .o_store_line     (store_line),
      .o_store_value    (store_value),
      .o_partner_sample (partner_sample),
      .o_partner_line   (partner_line),
      .i_partner        (partner_value),
      .o_flush_start    (flush_start),
      .o_flush_drop     (flush_drop),
      .o_store_length   (store_length),
      .o_flush_hurry    (flush_hurry),
      .o_flush_take     (flush_take),
      .i_flush_valid    (flush_valid),
      .i_flush_line     (flush_line),
      .i_flush_sample   (flush_sample),
      .i_flush_first    (flush_first),
      .i_flush_last     (flush_last),
      .i_flush_value    (flush_value),
      .i_flush_active   (flush_active),
      .i_flush_started  (flush_started),
      .i_flush_covered  (flush_covered),
      .o_group_read     (group_read),
      .o_group_read_addr(group_read_addr),
      .o_partial_slot   (partial_slot),
      .i_partial        (partial),
      .o_gather         (gather),
      .o_gather_slot    (gather_slot),
      .o_gather_addr    (gather_addr),
      .o_gather_value   (gather_value),
      .i_write_pending  (write_pending),
      .o_wide_enable    (wide_enable),
      .o_line_valid     (o_line_valid),
      .o_line_record    (o_line_record),
      .o_line_first     (o_line_first),
      .o_line_last      (o_line_last),
      .o_line_sample    (o_line_sample),
      .o_line_value     (o_line_value),
      .o_line_settings  (o_line_settings),
      .o_line_format16  (o_line_format16),
      .o_line_window    (o_line_window),
      .o_line_frame     (o_line_frame),
      .o_line_tx_index  (o_line_tx_index),
      .o_line_number    (o_line_number),
      .o_line_overlap   (o_line_overlap),
      .o_line_direction (o_line_direction),
      .o_line_angle     (o_line_angle),
      .o_line_length    (o_line_length),
      .o_line_status    (o_line_status),
      .o_line_lines     (o_line_lines),
      .o_line_compound  (o_line_compound),
      .o_line_diverging (o_line_diverging),
      .o_line_contrib   (o_line_contrib),
      .o_line_incomplete(o_line_incomplete),
      .o_line_stored    (o_line_stored),
      .o_lost_count     (o_lost_count),
      .o_window_done    (o_window_done),
      .o_window_done_id (o_window_done_id)
  );

  gmb_line_store u_line_store (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wide_enable    (wide_enable),
      .i_read           (store_read),
      .i_collect        (store_collect),
      .i_write          (store_write),
      .i_sample         (store_sample),
      .i_line           (store_line),
      .i_value          (store_value),
      .i_partner_sample (partner_sample),
      .i_partner_line   (partner_line),
      .o_partner        (partner_value),
      .i_flush_start    (flush_start),
      .i_flush_drop     (flush_drop),
      .i_flush_length   (store_length),
      .i_flush_hurry    (flush_hurry),
      .i_flush_take     (flush_take),
      .o_flush_valid    (flush_valid),
      .o_flush_line     (flush_line),
      .o_flush_sample   (flush_sample),
      .o_flush_first    (flush_first),
      .o_flush_last     (flush_last),
      .o_flush_value    (flush_value),
      .o_flush_active   (flush_active),
      .o_flush_started  (flush_started),
      .o_flush_covered  (flush_covered),
      .i_group_read     (group_read),
      .i_group_read_addr(group_read_addr),
      .i_partial_slot   (partial_slot),
      .o_partial        (partial),
      .i_gather         (gather),
      .i_gather_slot    (gather_slot),
      .i_gather_addr    (gather_addr),
      .i_gather_value   (gather_value),
      .o_write_pending  (write_pending)
  );

endmodule
