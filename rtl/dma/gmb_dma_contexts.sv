// ============================================================================
// gmb_dma_contexts.sv  Record contexts, headers and ring producer
// ============================================================================

module gmb_dma_contexts
  import gmb_pkg::*;
#(
    parameter  int CONTEXT_WIDTH    = $clog2(DMA_CONTEXTS),
    parameter  int BEAT_COUNT_WIDTH = 13,
    parameter  int LENGTH_WIDTH     = 5,
    localparam int NUM_CONTEXTS     = 2 ** CONTEXT_WIDTH,
    localparam int INDEX_WIDTH      = 16,
    localparam int PAGE_SHIFT       = 12,
    localparam int PAGE_WIDTH       = AXI_ADDR_WIDTH - PAGE_SHIFT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation and the fields of the new record, per lane
    input logic                                  i_allocate       [NUM_LANES],
    input logic                                  i_alloc_fits     [NUM_LANES],
    input logic          [    CONTEXT_WIDTH-1:0] i_alloc_ctx      [NUM_LANES],
    input logic          [      INDEX_WIDTH-1:0] i_alloc_slot     [NUM_LANES],
    input logic          [       PAGE_WIDTH-1:0] i_alloc_page     [NUM_LANES],
    input window_id_t                            i_alloc_window   [NUM_LANES],
    input logic          [      FRAME_WIDTH-1:0] i_alloc_frame    [NUM_LANES],
    input logic          [   TX_INDEX_WIDTH-1:0] i_alloc_tx_index [NUM_LANES],
    input logic          [HEADER_LINE_WIDTH-1:0] i_alloc_line     [NUM_LANES],
    input logic                                  i_alloc_overlap  [NUM_LANES],
    input logic                                  i_alloc_format16 [NUM_LANES],
    input logic                                  i_alloc_iq       [NUM_LANES],
    input logic          [   IQ_DECIM_WIDTH-1:0] i_alloc_decim    [NUM_LANES],
    input logic          [                 15:0] i_alloc_direction[NUM_LANES],
    input sine_t                                 i_alloc_angle    [NUM_LANES],
    input sample_index_t                         i_alloc_length   [NUM_LANES],
    input lane_fields_t                          i_alloc_fields   [NUM_LANES],

    // Packed samples and line FIFO writes, per lane
    input logic                        i_input_valid     [NUM_LANES],
    input logic                        i_input_has_ctx   [NUM_LANES],
    input logic    [CONTEXT_WIDTH-1:0] i_input_ctx       [NUM_LANES],
    input logic                        i_input_last      [NUM_LANES],
    input status_t                     i_input_status    [NUM_LANES],
    input logic                        i_input_incomplete[NUM_LANES],
    input logic                        i_input_saturated [NUM_LANES],
    input logic                        i_reserve         [NUM_LANES],
    input logic                        i_reserve_carry   [NUM_LANES],
    input logic                        i_overflow        [NUM_LANES],
    input logic                        i_line_drop       [NUM_LANES],
    input logic                        i_write_valid     [NUM_LANES],
    input logic    [CONTEXT_WIDTH-1:0] i_write_ctx       [NUM_LANES],

    // Issued bursts and their responses
    input logic                     i_issue,
    input logic                     i_issue_header,
    input logic [CONTEXT_WIDTH-1:0] i_issue_ctx,
    input logic [ LENGTH_WIDTH-1:0] i_issue_length,
    input logic                     i_response_valid,
    input logic [CONTEXT_WIDTH-1:0] i_response_ctx,
    input logic                     i_response_header,
    input logic                     i_response_error,

    // Header beats for the write channel
    input  logic [ CONTEXT_WIDTH-1:0] i_header_ctx,
    input  logic                      i_header_beat,
    output logic [AXI_DATA_WIDTH-1:0] o_header_data,

    // Window status, indexed by window id
    input status_t       i_window_status[4],
    input logic    [3:0] i_window_final,

    // Context state for the planner
    output logic                        o_ctx_valid        [NUM_CONTEXTS],
    output logic                        o_ctx_input_done   [NUM_CONTEXTS],
    output logic                        o_ctx_beats_final  [NUM_CONTEXTS],
    output logic                        o_ctx_final        [NUM_CONTEXTS],
    output logic                        o_ctx_header_issued[NUM_CONTEXTS],
    output logic [BEAT_COUNT_WIDTH-1:0] o_ctx_reserved     [NUM_CONTEXTS],
    output logic [BEAT_COUNT_WIDTH-1:0] o_ctx_written      [NUM_CONTEXTS],
    output logic [BEAT_COUNT_WIDTH-1:0] o_ctx_issued       [NUM_CONTEXTS],
    output logic [    LENGTH_WIDTH-1:0] o_ctx_outstanding  [NUM_CONTEXTS],
    output logic [      PAGE_WIDTH-1:0] o_ctx_page         [NUM_CONTEXTS],
    output logic                        o_any_ctx,
    output logic                        o_publish,

    // Ring producer and events
    input  logic [15:0] i_ring_slots,
    input  logic        i_ring_clear,
    output logic [15:0] o_ring_producer,
    output logic        o_record_done,
    output logic        o_line_drop_event,
    output logic        o_bus_error_event,
    output logic        o_header_error,
    output logic [15:0] o_header_error_slot
);

  localparam int NUM_GROUPS = NUM_CONTEXTS / CONTEXT_GROUP;
  localparam int PENDING_WIDTH = 5;

  typedef logic [CONTEXT_WIDTH-1:0] context_t;
  typedef logic [BEAT_COUNT_WIDTH-1:0] beats_t;
  typedef logic [PENDING_WIDTH-1:0] pending_t;

  typedef struct packed {
    logic [INDEX_WIDTH-1:0]       slot;
    logic [FRAME_WIDTH-1:0]       frame;
    logic [TX_INDEX_WIDTH-1:0]    tx_index;
    logic [HEADER_LINE_WIDTH-1:0] line;
    logic                         overlap;
    logic                         format16;
    logic                         iq;
    logic [IQ_DECIM_WIDTH-1:0]    decim;
    logic [15:0]                  direction;
    sine_t                        angle;
    sample_index_t                length;
    lane_fields_t                 fields;
  } header_fields_t;

  // Record contexts, allocated and published in order
  logic                              ctx_valid         [NUM_CONTEXTS];
  logic                              ctx_input_done    [NUM_CONTEXTS];
  logic                              ctx_beats_final   [NUM_CONTEXTS];
  logic                              ctx_header_issued [NUM_CONTEXTS];
  logic                              ctx_complete      [NUM_CONTEXTS];
  logic                              ctx_final         [NUM_CONTEXTS];
  status_t                           ctx_status        [NUM_CONTEXTS];
  logic                              ctx_saturated     [NUM_CONTEXTS];
  logic                              ctx_incomplete    [NUM_CONTEXTS];
  window_id_t                        ctx_window        [NUM_CONTEXTS];
  beats_t                            ctx_reserved      [NUM_CONTEXTS];
  beats_t                            ctx_written       [NUM_CONTEXTS];
  beats_t                            ctx_issued        [NUM_CONTEXTS];
  logic           [LENGTH_WIDTH-1:0] ctx_outstanding   [NUM_CONTEXTS];
  logic           [  PAGE_WIDTH-1:0] ctx_page          [NUM_CONTEXTS];
  header_fields_t                    ctx_fields        [NUM_CONTEXTS];
  context_t                          publish_ctx_r;
  logic           [ INDEX_WIDTH-1:0] producer_r;

  // ==========================================================================
  // Header beats
  // ==========================================================================

  header_fields_t                    header_fields;
  status_t                           header_status;
  logic                              header_saturated;
  logic                              header_incomplete;
  sample_index_t                     header_length;
  logic           [            31:0] header_samples;

  // An IQ record holds M = W >> c complex samples
  assign header_fields = ctx_fields[i_header_ctx];
  assign header_status = ctx_status[i_header_ctx];
  assign header_saturated = ctx_saturated[i_header_ctx];
  assign header_incomplete = ctx_incomplete[i_header_ctx];
  assign header_length = header_fields.iq ? header_fields.length >> header_fields.decim :
      header_fields.length;
  assign header_samples = (header_status[ST_DROPPED] || header_status[ST_NO_FIT]) ? '0 :
      32'(header_length);

  always_comb begin
    if (!i_header_beat) begin
      o_header_data = {
        (32 - ST_INCOMPLETE - 1)'(0),
        header_incomplete,
        header_saturated,
        header_status,
        8'(header_fields.fields.contrib),
        (8 - IQ_DECIM_WIDTH - 1)'(0),
        header_fields.decim,
        header_fields.iq,
        header_fields.angle,
        header_fields.direction,
        4'd0,
        header_fields.fields.diverging,
        header_fields.fields.compound,
        header_fields.format16,
        header_fields.overlap,
        8'(header_fields.line),
        16'(header_fields.tx_index),
        header_fields.frame
      };
    end else begin
      o_header_data = {
        24'h00_0000,
        8'(header_fields.fields.lines),
        32'(header_fields.slot),
        32'(header_fields.length),
        header_samples
      };
    end
  end

  // ==========================================================================
  // Context events
  // ==========================================================================

  // A window's own lines can leave the corrector before a later line of its
  // last sample meets a tag mismatch, so a record of them takes the window
  // status again once the window control marks it final, and its header
  // waits for that. Stored lines and partials keep their own status.
  localparam status_t WINDOW_STATUS =
      status_t'((1 << ST_MISSING_SAMPLE) | (1 << ST_WINDOW_FAULT) | (1 << ST_TAG_ERROR));

  logic here_alloc   [NUM_CONTEXTS];
  logic here_input   [NUM_CONTEXTS];
  logic here_write   [NUM_CONTEXTS];
  logic here_issue   [NUM_CONTEXTS];
  logic here_response[NUM_CONTEXTS];
  logic here_publish [NUM_CONTEXTS];
  logic take_final   [NUM_CONTEXTS];
  logic alloc_lane   [NUM_CONTEXTS];
  logic input_lane   [NUM_CONTEXTS];
  logic ctx_event    [NUM_CONTEXTS];

  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      logic alloc_0;
      logic alloc_1;
      logic input_0;
      logic input_1;

      alloc_0 = i_allocate[0] && (i_alloc_ctx[0] == context_t'(c));
      alloc_1 = i_allocate[1] && (i_alloc_ctx[1] == context_t'(c));
      input_0 = i_input_valid[0] && i_input_has_ctx[0] && (i_input_ctx[0] == context_t'(c));
      input_1 = i_input_valid[1] && i_input_has_ctx[1] && (i_input_ctx[1] == context_t'(c));

      here_alloc[c] = alloc_0 || alloc_1;
      alloc_lane[c] = alloc_1;
      here_input[c] = input_0 || input_1;
      input_lane[c] = input_1;
      here_write[c]    = (i_write_valid[0] && (i_write_ctx[0] == context_t'(c))) ||
          (i_write_valid[1] && (i_write_ctx[1] == context_t'(c)));
      here_issue[c] = i_issue && (i_issue_ctx == context_t'(c));
      here_response[c] = i_response_valid && (i_response_ctx == context_t'(c));
      here_publish[c] = ctx_valid[c] && ctx_complete[c] && (publish_ctx_r == context_t'(c));
      take_final[c] = ctx_valid[c] && !ctx_final[c] && i_window_final[ctx_window[c]];
      ctx_event[c]     = here_alloc[c] || here_input[c] || here_write[c] || here_issue[c] ||
          here_response[c] || here_publish[c] || take_final[c];
    end
  end

  // ==========================================================================
  // Context clocks
  // ==========================================================================

  // Contexts are clocked in groups of eight, each group only in a cycle
  // with an event of one of its contexts, and every update below is made
  // under one of those events.
  logic group_clk[NUM_GROUPS];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic group_event;

    always_comb begin
      group_event = 1'b0;
      for (int c = g * CONTEXT_GROUP; c < (g + 1) * CONTEXT_GROUP; c++) begin
        group_event = group_event || ctx_event[c];
      end
    end

    gmb_clock_gate u_gate (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (group_event),
        .o_gclk (group_clk[g])
    );
  end

  // ==========================================================================
  // Contexts
  // ==========================================================================

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_context
    localparam int GROUP = c / CONTEXT_GROUP;

    logic                              valid_r;
    logic                              input_done_r;
    logic                              beats_final_r;
    logic                              header_issued_r;
    logic                              complete_r;
    logic                              final_r;
    status_t                           status_r;
    logic                              saturated_r;
    logic                              incomplete_r;
    window_id_t                        window_r;
    beats_t                            reserved_r;
    beats_t                            written_r;
    beats_t                            issued_r;
    logic           [LENGTH_WIDTH-1:0] outstanding_r;
    logic           [  PAGE_WIDTH-1:0] page_r;
    header_fields_t                    fields_r;
    logic                              lane;
    logic                              in_lane;
    status_t                           window_status;

    assign lane          = alloc_lane[c];
    assign in_lane       = input_lane[c];
    assign window_status = i_window_status[window_r] & WINDOW_STATUS;

    always_ff @(posedge group_clk[GROUP]) begin
      if (!i_rst_n) begin
        valid_r         <= 1'b0;
        input_done_r    <= 1'b0;
        beats_final_r   <= 1'b0;
        header_issued_r <= 1'b0;
        complete_r      <= 1'b0;
        final_r         <= 1'b0;
        status_r        <= '0;
        saturated_r     <= 1'b0;
        incomplete_r    <= 1'b0;
        reserved_r      <= '0;
        written_r       <= '0;
        issued_r        <= '0;
        outstanding_r   <= '0;
      end else if (here_alloc[c]) begin
        valid_r         <= 1'b1;
        input_done_r    <= 1'b0;
        beats_final_r   <= !i_alloc_fits[lane];
        header_issued_r <= 1'b0;
        complete_r      <= 1'b0;
        final_r         <= i_alloc_fields[lane].stored;
        status_r        <= i_alloc_fits[lane] ? '0 : status_t'(1 << ST_NO_FIT);
        saturated_r     <= 1'b0;
        incomplete_r    <= 1'b0;
        reserved_r      <= '0;
        written_r       <= '0;
        issued_r        <= '0;
        outstanding_r   <= '0;
      end else begin
        logic input_here;
        logic overflow_here;
        logic last_here;
        logic data_issue;
        logic data_response;

        input_here    = here_input[c];
        overflow_here = input_here && i_overflow[in_lane];
        last_here     = input_here && i_input_last[in_lane];
        data_issue    = here_issue[c] && !i_issue_header;
        data_response = here_response[c] && !i_response_header;

        // Input side
        if (input_here && i_reserve[in_lane]) begin
          reserved_r <= reserved_r + (i_reserve_carry[in_lane] ? beats_t'(2) : beats_t'(1));
        end
        if (input_here && i_input_saturated[in_lane]) begin
          saturated_r <= 1'b1;
        end
        if (last_here && i_input_incomplete[in_lane]) begin
          incomplete_r <= 1'b1;
        end
        if (overflow_here || last_here) begin
          beats_final_r <= 1'b1;
        end
        if (last_here) begin
          input_done_r <= 1'b1;
        end
        if (here_write[c]) begin
          written_r <= written_r + 1'b1;
        end

        // Bursts and responses
        if (here_issue[c] && i_issue_header) begin
          header_issued_r <= 1'b1;
        end
        if (data_issue) begin
          issued_r <= issued_r + beats_t'(i_issue_length);
        end
        if (data_issue && !data_response) begin
          outstanding_r <= outstanding_r + 1'b1;
        end else if (!data_issue && data_response) begin
          outstanding_r <= outstanding_r - 1'b1;
        end
        if (here_response[c] && i_response_header) begin
          complete_r <= 1'b1;
        end
        if (take_final[c]) begin
          final_r <= 1'b1;
        end

        if (overflow_here || last_here || take_final[c] || (data_response && i_response_error)) begin
          status_r <= status_r |
              (overflow_here ? status_t'(1 << ST_DROPPED) : '0) |
              (last_here ? i_input_status[in_lane] : '0) |
              (take_final[c] ? window_status : '0) |
              ((data_response && i_response_error) ? status_t'(1 << ST_BUS_ERROR) : '0);
        end

        if (here_publish[c]) begin
          valid_r <= 1'b0;
        end
      end
    end

    always_ff @(posedge group_clk[GROUP]) begin
      if (here_alloc[c]) begin
        window_r <= i_alloc_window[lane];
        page_r <= i_alloc_page[lane];
        fields_r <= '{
            slot: i_alloc_slot[lane],
            frame: i_alloc_frame[lane],
            tx_index: i_alloc_tx_index[lane],
            line: i_alloc_line[lane],
            overlap: i_alloc_overlap[lane],
            format16: i_alloc_format16[lane],
            iq: i_alloc_iq[lane],
            decim: i_alloc_iq[lane] ? i_alloc_decim[lane] : '0,
            direction: i_alloc_direction[lane],
            angle: i_alloc_angle[lane],
            length: i_alloc_length[lane],
            fields: i_alloc_fields[lane]
        };
      end
    end

    assign ctx_valid[c] = valid_r;
    assign ctx_input_done[c] = input_done_r;
    assign ctx_beats_final[c] = beats_final_r;
    assign ctx_header_issued[c] = header_issued_r;
    assign ctx_complete[c] = complete_r;
    assign ctx_final[c] = final_r;
    assign ctx_status[c] = status_r;
    assign ctx_saturated[c] = saturated_r;
    assign ctx_incomplete[c] = incomplete_r;
    assign ctx_window[c] = window_r;
    assign ctx_reserved[c] = reserved_r;
    assign ctx_written[c] = written_r;
    assign ctx_issued[c] = issued_r;
    assign ctx_outstanding[c] = outstanding_r;
    assign ctx_page[c] = page_r;
    assign ctx_fields[c] = fields_r;
  end

  // ==========================================================================
  // Ring producer and events
  // ==========================================================================

  logic publish;

  assign publish   = ctx_valid[publish_ctx_r] && ctx_complete[publish_ctx_r];
  assign o_publish = publish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      publish_ctx_r <= '0;
      producer_r    <= '0;
    end else begin
      if (publish) begin
        publish_ctx_r <= publish_ctx_r + 1'b1;
        producer_r    <= (producer_r + 1'b1 == i_ring_slots) ? '0 : producer_r + 1'b1;
      end

      // Geometry writes are accepted only while the DMA is idle
      if (i_ring_clear) begin
        producer_r <= '0;
      end
    end
  end

  // Both lanes can drop a line in one cycle, so drops wait in a count and
  // leave one per cycle. A single drop leaves in the next cycle.
  pending_t       pending_r;
  logic     [1:0] drops;
  logic           drop_out;

  assign drops    = 2'(i_line_drop[0]) + 2'(i_line_drop[1]);
  assign drop_out = (pending_r != '0) || (drops != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + pending_t'(drops) - pending_t'(drop_out);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_record_done       <= 1'b0;
      o_line_drop_event   <= 1'b0;
      o_bus_error_event   <= 1'b0;
      o_header_error      <= 1'b0;
      o_header_error_slot <= '0;
    end else begin
      o_record_done     <= publish;
      o_line_drop_event <= drop_out;
      o_bus_error_event <= i_response_valid && i_response_error;
      o_header_error    <= i_response_valid && i_response_error && i_response_header;
      if (i_response_valid && i_response_error && i_response_header) begin
        o_header_error_slot <= ctx_fields[i_response_ctx].slot;
      end
    end
  end

  logic any_ctx;

  always_comb begin
    any_ctx = 1'b0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      any_ctx = any_ctx || ctx_valid[c];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_ctx_valid         = ctx_valid;
  assign o_ctx_input_done    = ctx_input_done;
  assign o_ctx_beats_final   = ctx_beats_final;
  assign o_ctx_final         = ctx_final;
  assign o_ctx_header_issued = ctx_header_issued;
  assign o_ctx_reserved      = ctx_reserved;
  assign o_ctx_written       = ctx_written;
  assign o_ctx_issued        = ctx_issued;
  assign o_ctx_outstanding   = ctx_outstanding;
  assign o_ctx_page          = ctx_page;
  assign o_any_ctx           = any_ctx;
  assign o_ring_producer     = producer_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_response_for_live_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_response_valid |-> ctx_valid[i_response_ctx]);

  a_allocate_free_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_allocate[0] |-> !ctx_valid[i_alloc_ctx[0]]) and (i_allocate[1] |-> !ctx_valid[i_alloc_ctx[1]]));

  a_lanes_take_two_contexts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_allocate[0] && i_allocate[1] |-> i_alloc_ctx[0] != i_alloc_ctx[1]);

  a_inputs_in_different_contexts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_input_valid[0] && i_input_has_ctx[0] && i_input_valid[1] && i_input_has_ctx[1] |->
      i_input_ctx[0] != i_input_ctx[1]);

  a_pending_drops_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pending_r) < 16);

  a_never_publish_past_allocation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      publish |-> producer_r != i_alloc_slot[0]);
`endif

endmodule
