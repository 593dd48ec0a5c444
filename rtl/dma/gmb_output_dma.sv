// ============================================================================
// gmb_output_dma.sv  Line records of both lanes into the host ring
// ============================================================================

module gmb_output_dma
  import gmb_pkg::*;
#(
    parameter int RECORD_WIDTH = $clog2(LANE_RECORDS)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Line tokens of both IQ lanes
    input  logic                                  i_line_valid       [NUM_LANES],
    input  logic          [     RECORD_WIDTH-1:0] i_line_record      [NUM_LANES],
    input  logic                                  i_line_open        [NUM_LANES],
    input  logic                                  i_line_data        [NUM_LANES],
    input  logic                                  i_line_last        [NUM_LANES],
    input  out_t                                  i_line_value       [NUM_LANES],
    input  out_t                                  i_line_value_q     [NUM_LANES],
    input  logic                                  i_line_saturated   [NUM_LANES],
    input  logic                                  i_line_format16    [NUM_LANES],
    input  logic                                  i_line_iq          [NUM_LANES],
    input  logic          [   IQ_DECIM_WIDTH-1:0] i_line_decim       [NUM_LANES],
    input  window_id_t                            i_line_window      [NUM_LANES],
    input  logic          [      FRAME_WIDTH-1:0] i_line_frame       [NUM_LANES],
    input  logic          [   TX_INDEX_WIDTH-1:0] i_line_tx_index    [NUM_LANES],
    input  logic          [HEADER_LINE_WIDTH-1:0] i_line_number      [NUM_LANES],
    input  logic                                  i_line_overlap     [NUM_LANES],
    input  logic          [                 15:0] i_line_direction   [NUM_LANES],
    input  sine_t                                 i_line_angle       [NUM_LANES],
    input  sample_index_t                         i_line_length      [NUM_LANES],
    input  status_t                               i_line_status      [NUM_LANES],
    input  lane_fields_t                          i_line_fields      [NUM_LANES],
    // Window status, indexed by window id
    input  status_t                               i_window_status    [        4],
    input  logic          [                  3:0] i_window_final,
    // AXI4 write channels
    output logic          [     AXI_ID_WIDTH-1:0] o_axi_awid,
    output logic          [   AXI_ADDR_WIDTH-1:0] o_axi_awaddr,
    output logic          [                  7:0] o_axi_awlen,
    output logic          [                  2:0] o_axi_awsize,
    output logic          [                  1:0] o_axi_awburst,
    output logic                                  o_axi_awlock,
    output logic          [                  3:0] o_axi_awcache,
    output logic          [                  2:0] o_axi_awprot,
    output logic                                  o_axi_awvalid,
    input  logic                                  i_axi_awready,
    output logic          [   AXI_DATA_WIDTH-1:0] o_axi_wdata,
    output logic          [                 15:0] o_axi_wstrb,
    output logic                                  o_axi_wlast,
    output logic                                  o_axi_wvalid,
    input  logic                                  i_axi_wready,
    input  logic          [     AXI_ID_WIDTH-1:0] i_axi_bid,
    input  logic          [                  1:0] i_axi_bresp,
    input  logic                                  i_axi_bvalid,
    output logic                                  o_axi_bready,
    // Ring
    input  logic          [   AXI_ADDR_WIDTH-1:0] i_ring_base,
    input  logic          [                 15:0] i_ring_slots,
    input  logic          [                  4:0] i_ring_slot_shift,
    input  logic          [                 15:0] i_ring_consumer,
    input  logic                                  i_ring_clear,
    output logic          [                 15:0] o_ring_producer,
    output logic                                  o_dma_idle,
    // Events
    output logic                                  o_record_done,
    output logic                                  o_line_drop_event,
    output logic                                  o_bus_error_event,
    output logic                                  o_header_error,
    output logic          [                 15:0] o_header_error_slot
);

  localparam int NUM_CONTEXTS = DMA_CONTEXTS;
  localparam int CONTEXT_WIDTH = $clog2(NUM_CONTEXTS);
  localparam int REGION_WIDTH = $clog2(DMA_REGIONS);
  localparam int BEAT_COUNT_WIDTH = 13;
  localparam int INDEX_WIDTH = 16;
  localparam int PAGE_SHIFT = 12;
  localparam int PAGE_WIDTH = AXI_ADDR_WIDTH - PAGE_SHIFT;
  localparam int LENGTH_WIDTH = 5;
  localparam int CARRY_WIDTH = 32;

  typedef logic [CONTEXT_WIDTH-1:0] context_t;
  typedef logic [BEAT_COUNT_WIDTH-1:0] beats_t;

  // ==========================================================================
  // Allocation
  // ==========================================================================

  logic                       allocate  [NUM_LANES];
  logic                       fits      [NUM_LANES];
  context_t                   alloc_ctx [NUM_LANES];
  logic     [INDEX_WIDTH-1:0] alloc_slot[NUM_LANES];
  logic     [ PAGE_WIDTH-1:0] alloc_page[NUM_LANES];
  logic                       publish;

  gmb_dma_allocator #(
      .CONTEXT_WIDTH(CONTEXT_WIDTH)
  ) u_allocator (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_line_valid     (i_line_valid),
      .i_line_open      (i_line_open),
      .i_line_format16  (i_line_format16),
      .i_line_iq        (i_line_iq),
      .i_line_decim     (i_line_decim),
      .i_line_length    (i_line_length),
      .i_line_fields    (i_line_fields),
      .i_ring_base      (i_ring_base),
      .i_ring_slots     (i_ring_slots),
      .i_ring_slot_shift(i_ring_slot_shift),
      .i_ring_consumer  (i_ring_consumer),
      .i_ring_clear     (i_ring_clear),
      .i_publish        (publish),
      .o_allocate       (allocate),
      .o_fits           (fits),
      .o_ctx            (alloc_ctx),
      .o_slot           (alloc_slot),
      .o_page           (alloc_page)
  );

  // ==========================================================================
  // Lane clock
  // ==========================================================================

  // Lane 1's input stage, packers and write stage run only while it has work
  logic lane1_clk;
  logic lane_clk     [NUM_LANES];
  logic input_valid  [NUM_LANES];
  logic write_pending[NUM_LANES];

  gmb_clock_gate u_lane1_gate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_line_valid[1] || input_valid[1] || write_pending[1]),
      .o_gclk (lane1_clk)
  );

  assign lane_clk[0] = i_clk;
  assign lane_clk[1] = lane1_clk;

  // ==========================================================================
  // Packing
  // ==========================================================================

  logic                          in_format16     [NUM_LANES];
  logic                          reserve         [NUM_LANES];
  logic                          reserve_carry   [NUM_LANES];
  logic     [  RECORD_WIDTH-1:0] input_record    [NUM_LANES];
  logic                          input_last      [NUM_LANES];
  logic                          input_has_ctx   [NUM_LANES];
  context_t                      input_ctx       [NUM_LANES];
  status_t                       input_status    [NUM_LANES];
  logic                          input_incomplete[NUM_LANES];
  logic                          input_saturated [NUM_LANES];
  logic                          emit            [NUM_LANES];
  logic     [AXI_DATA_WIDTH-1:0] beat            [NUM_LANES];
  logic                          emit_carry      [NUM_LANES];
  logic     [   CARRY_WIDTH-1:0] carry           [NUM_LANES];
  logic                          overflow        [NUM_LANES];
  logic                          line_drop       [NUM_LANES];
  logic                          any_record      [NUM_LANES];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    gmb_dma_input #(
        .RECORD_WIDTH (RECORD_WIDTH),
        .CONTEXT_WIDTH(CONTEXT_WIDTH),
        .CARRY_WIDTH  (CARRY_WIDTH)
    ) u_input (
        .i_clk             (lane_clk[lane]),
        .i_rst_n           (i_rst_n),
        .i_line_valid      (i_line_valid[lane]),
        .i_line_record     (i_line_record[lane]),
        .i_line_open       (i_line_open[lane]),
        .i_line_data       (i_line_data[lane]),
        .i_line_last       (i_line_last[lane]),
        .i_line_value      (i_line_value[lane]),
        .i_line_value_q    (i_line_value_q[lane]),
        .i_line_saturated  (i_line_saturated[lane]),
        .i_line_format16   (i_line_format16[lane]),
        .i_line_iq         (i_line_iq[lane]),
        .i_line_status     (i_line_status[lane]),
        .i_line_incomplete (i_line_fields[lane].incomplete),
        .i_allocate        (allocate[lane]),
        .i_fits            (fits[lane]),
        .i_alloc_ctx       (alloc_ctx[lane]),
        .o_format16        (in_format16[lane]),
        .i_reserve         (reserve[lane]),
        .i_reserve_carry   (reserve_carry[lane]),
        .o_input_valid     (input_valid[lane]),
        .o_input_record    (input_record[lane]),
        .o_input_last      (input_last[lane]),
        .o_input_has_ctx   (input_has_ctx[lane]),
        .o_input_ctx       (input_ctx[lane]),
        .o_input_status    (input_status[lane]),
        .o_input_incomplete(input_incomplete[lane]),
        .o_input_saturated (input_saturated[lane]),
        .o_emit            (emit[lane]),
        .o_beat            (beat[lane]),
        .o_emit_carry      (emit_carry[lane]),
        .o_carry           (carry[lane]),
        .o_overflow        (overflow[lane]),
        .o_line_drop       (line_drop[lane]),
        .o_any_record      (any_record[lane])
    );
  end

  // ==========================================================================
  // Line FIFO
  // ==========================================================================

  logic                          append      [  NUM_LANES];
  logic                          write_valid [  NUM_LANES];
  context_t                      write_ctx   [  NUM_LANES];
  logic                          read_valid;
  logic     [  REGION_WIDTH-1:0] read_region;
  logic                          read_grant;
  logic     [AXI_DATA_WIDTH-1:0] read_data;
  logic                          region_busy [DMA_REGIONS];
  logic                          region_done [DMA_REGIONS];
  context_t                      region_head [DMA_REGIONS];

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      append[lane] = allocate[lane] && fits[lane];
    end
  end

  gmb_dma_line_fifo #(
      .RECORD_WIDTH (RECORD_WIDTH),
      .CONTEXT_WIDTH(CONTEXT_WIDTH),
      .CARRY_WIDTH  (CARRY_WIDTH)
  ) u_regions (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lane1_clk     (lane1_clk),
      .i_beat_valid    (emit),
      .i_beat_record   (input_record),
      .i_beat_data     (beat),
      .i_beat_context  (input_ctx),
      .i_carry_valid   (emit_carry),
      .i_carry_data    (carry),
      .o_reserve       (reserve),
      .o_reserve_carry (reserve_carry),
      .o_write_valid   (write_valid),
      .o_write_context (write_ctx),
      .o_write_pending (write_pending),
      .i_append        (append),
      .i_append_record (i_line_record),
      .i_append_context(alloc_ctx),
      .i_region_done   (region_done),
      .o_region_busy   (region_busy),
      .o_region_head   (region_head),
      .i_read_valid    (read_valid),
      .i_read_region   (read_region),
      .o_read_grant    (read_grant),
      .o_read_data     (read_data)
  );

  // ==========================================================================
  // Burst planning
  // ==========================================================================

  logic                          ctx_valid        [NUM_CONTEXTS];
  logic                          ctx_input_done   [NUM_CONTEXTS];
  logic                          ctx_beats_final  [NUM_CONTEXTS];
  logic                          ctx_final        [NUM_CONTEXTS];
  logic                          ctx_header_issued[NUM_CONTEXTS];
  beats_t                        ctx_reserved     [NUM_CONTEXTS];
  beats_t                        ctx_written      [NUM_CONTEXTS];
  beats_t                        ctx_issued       [NUM_CONTEXTS];
  logic     [  LENGTH_WIDTH-1:0] ctx_outstanding  [NUM_CONTEXTS];
  logic     [    PAGE_WIDTH-1:0] ctx_page         [NUM_CONTEXTS];
  logic                          issue_valid;
  logic                          issue_ready;
  logic                          issue;
  logic                          issue_header;
  logic     [  REGION_WIDTH-1:0] issue_region;
  context_t                      issue_ctx;
  logic     [  LENGTH_WIDTH-1:0] issue_length;
  logic     [AXI_ADDR_WIDTH-1:0] issue_address;

  gmb_dma_planner #(
      .REGION_WIDTH    (REGION_WIDTH),
      .CONTEXT_WIDTH   (CONTEXT_WIDTH),
      .BEAT_COUNT_WIDTH(BEAT_COUNT_WIDTH),
      .LENGTH_WIDTH    (LENGTH_WIDTH)
  ) u_planner (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_region_busy      (region_busy),
      .i_region_head      (region_head),
      .i_ctx_valid        (ctx_valid),
      .i_ctx_input_done   (ctx_input_done),
      .i_ctx_beats_final  (ctx_beats_final),
      .i_ctx_final        (ctx_final),
      .i_ctx_header_issued(ctx_header_issued),
      .i_ctx_reserved     (ctx_reserved),
      .i_ctx_written      (ctx_written),
      .i_ctx_issued       (ctx_issued),
      .i_ctx_outstanding  (ctx_outstanding),
      .i_ctx_page         (ctx_page),
      .o_region_done      (region_done),
      .o_issue_valid      (issue_valid),
      .i_issue_ready      (issue_ready),
      .o_issue_header     (issue_header),
      .o_issue_region     (issue_region),
      .o_issue_context    (issue_ctx),
      .o_issue_length     (issue_length),
      .o_issue_address    (issue_address)
  );

  assign issue = issue_valid && issue_ready;

  // ==========================================================================
  // AXI write channels
  // ==========================================================================

  context_t                      header_read_ctx;
  logic                          header_read_beat;
  logic     [AXI_DATA_WIDTH-1:0] header_data;
  logic                          response_valid;
  context_t                      response_ctx;
  logic                          response_header;
  logic                          response_error;

  gmb_dma_writer #(
      .REGION_WIDTH (REGION_WIDTH),
      .CONTEXT_WIDTH(CONTEXT_WIDTH)
  ) u_writer (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_issue_valid     (issue_valid),
      .o_issue_ready     (issue_ready),
      .i_issue_header    (issue_header),
      .i_issue_region    (issue_region),
      .i_issue_context   (issue_ctx),
      .i_issue_length    (issue_length),
      .i_issue_address   (issue_address),
      .o_read_valid      (read_valid),
      .o_read_region     (read_region),
      .i_read_grant      (read_grant),
      .i_read_data       (read_data),
      .o_header_context  (header_read_ctx),
      .o_header_beat     (header_read_beat),
      .i_header_data     (header_data),
      .o_axi_awid        (o_axi_awid),
      .o_axi_awaddr      (o_axi_awaddr),
      .o_axi_awlen       (o_axi_awlen),
      .o_axi_awsize      (o_axi_awsize),
      .o_axi_awburst     (o_axi_awburst),
      .o_axi_awlock      (o_axi_awlock),
      .o_axi_awcache     (o_axi_awcache),
      .o_axi_awprot      (o_axi_awprot),
      .o_axi_awvalid     (o_axi_awvalid),
      .i_axi_awready     (i_axi_awready),
      .o_axi_wdata       (o_axi_wdata),
      .o_axi_wstrb       (o_axi_wstrb),
      .o_axi_wlast       (o_axi_wlast),
      .o_axi_wvalid      (o_axi_wvalid),
      .i_axi_wready      (i_axi_wready),
      .i_axi_bid         (i_axi_bid),
      .i_axi_bresp       (i_axi_bresp),
      .i_axi_bvalid      (i_axi_bvalid),
      .o_axi_bready      (o_axi_bready),
      .o_response_valid  (response_valid),
      .o_response_context(response_ctx),
      .o_response_header (response_header),
      .o_response_error  (response_error)
  );

  // ==========================================================================
  // Records and contexts
  // ==========================================================================

  logic any_ctx;

  gmb_dma_contexts #(
      .CONTEXT_WIDTH   (CONTEXT_WIDTH),
      .BEAT_COUNT_WIDTH(BEAT_COUNT_WIDTH),
      .LENGTH_WIDTH    (LENGTH_WIDTH)
  ) u_contexts (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_allocate         (allocate),
      .i_alloc_fits       (fits),
      .i_alloc_ctx        (alloc_ctx),
      .i_alloc_slot       (alloc_slot),
      .i_alloc_page       (alloc_page),
      .i_alloc_window     (i_line_window),
      .i_alloc_frame      (i_line_frame),
      .i_alloc_tx_index   (i_line_tx_index),
      .i_alloc_line       (i_line_number),
      .i_alloc_overlap    (i_line_overlap),
      .i_alloc_format16   (in_format16),
      .i_alloc_iq         (i_line_iq),
      .i_alloc_decim      (i_line_decim),
      .i_alloc_direction  (i_line_direction),
      .i_alloc_angle      (i_line_angle),
      .i_alloc_length     (i_line_length),
      .i_alloc_fields     (i_line_fields),
      .i_input_valid      (input_valid),
      .i_input_has_ctx    (input_has_ctx),
      .i_input_ctx        (input_ctx),
      .i_input_last       (input_last),
      .i_input_status     (input_status),
      .i_input_incomplete (input_incomplete),
      .i_input_saturated  (input_saturated),
      .i_reserve          (reserve),
      .i_reserve_carry    (reserve_carry),
      .i_overflow         (overflow),
      .i_line_drop        (line_drop),
      .i_write_valid      (write_valid),
      .i_write_ctx        (write_ctx),
      .i_issue            (issue),
      .i_issue_header     (issue_header),
      .i_issue_ctx        (issue_ctx),
      .i_issue_length     (issue_length),
      .i_response_valid   (response_valid),
      .i_response_ctx     (response_ctx),
      .i_response_header  (response_header),
      .i_response_error   (response_error),
      .i_header_ctx       (header_read_ctx),
      .i_header_beat      (header_read_beat),
      .o_header_data      (header_data),
      .i_window_status    (i_window_status),
      .i_window_final     (i_window_final),
      .o_ctx_valid        (ctx_valid),
      .o_ctx_input_done   (ctx_input_done),
      .o_ctx_beats_final  (ctx_beats_final),
      .o_ctx_final        (ctx_final),
      .o_ctx_header_issued(ctx_header_issued),
      .o_ctx_reserved     (ctx_reserved),
      .o_ctx_written      (ctx_written),
      .o_ctx_issued       (ctx_issued),
      .o_ctx_outstanding  (ctx_outstanding),
      .o_ctx_page         (ctx_page),
      .o_any_ctx          (any_ctx),
      .o_publish          (publish),
      .i_ring_slots       (i_ring_slots),
      .i_ring_clear       (i_ring_clear),
      .o_ring_producer    (o_ring_producer),
      .o_record_done      (o_record_done),
      .o_line_drop_event  (o_line_drop_event),
      .o_bus_error_event  (o_bus_error_event),
      .o_header_error     (o_header_error),
      .o_header_error_slot(o_header_error_slot)
  );

  assign o_dma_idle = !any_ctx && !any_record[0] && !any_record[1] && !input_valid[0] && !input_valid[1] &&
      !write_pending[0] && !write_pending[1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_clear_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ring_clear |-> o_dma_idle);
`endif

endmodule
