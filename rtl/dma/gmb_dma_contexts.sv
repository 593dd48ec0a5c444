// ============================================================================
// gmb_dma_contexts.sv  Record contexts, headers and ring producer
// ============================================================================

module gmb_dma_contexts
  import gmb_pkg::*;
#(
    parameter  int RECORD_WIDTH     = 3,
    parameter  int CONTEXT_WIDTH    = 3,
    parameter  int BEAT_COUNT_WIDTH = 12,
    parameter  int LENGTH_WIDTH     = 5,
    localparam int NUM_CONTEXTS     = 2 ** CONTEXT_WIDTH,
    localparam int INDEX_WIDTH      = 16,
    localparam int PAGE_SHIFT       = 12,
    localparam int PAGE_WIDTH       = AXI_ADDR_WIDTH - PAGE_SHIFT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation and the fields of the new record
    input logic                               i_allocate,
    input logic                               i_alloc_fits,
    input logic          [  RECORD_WIDTH-1:0] i_alloc_record,
    input logic          [ CONTEXT_WIDTH-1:0] i_alloc_ctx,
    input logic          [   INDEX_WIDTH-1:0] i_alloc_slot,
    input logic          [    PAGE_WIDTH-1:0] i_alloc_page,
    input window_id_t                         i_alloc_window,
    input logic          [   FRAME_WIDTH-1:0] i_alloc_frame,
    input logic          [TX_INDEX_WIDTH-1:0] i_alloc_tx_index,
    input logic          [    LINE_WIDTH-1:0] i_alloc_line,
    input logic                               i_alloc_overlap,
    input logic                               i_alloc_format16,
    input logic                               i_alloc_iq,
    input logic          [IQ_DECIM_WIDTH-1:0] i_alloc_decim,
    input logic          [              15:0] i_alloc_direction,
    input sine_t                              i_alloc_angle,
    input sample_index_t                      i_alloc_length,

    // Packed samples and line FIFO writes
    input logic                        i_input_valid,
    input logic                        i_input_has_ctx,
    input logic    [CONTEXT_WIDTH-1:0] i_input_ctx,
    input logic                        i_input_last,
    input status_t                     i_input_status,
    input logic                        i_input_saturated,
    input logic                        i_reserve,
    input logic                        i_reserve_carry,
    input logic                        i_overflow,
    input logic                        i_line_drop,
    input logic                        i_write_valid,
    input logic    [CONTEXT_WIDTH-1:0] i_write_ctx,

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

  typedef logic [CONTEXT_WIDTH-1:0] context_t;
  typedef logic [BEAT_COUNT_WIDTH-1:0] beats_t;

  typedef struct packed {
    logic [INDEX_WIDTH-1:0]    slot;
    logic [FRAME_WIDTH-1:0]    frame;
    logic [TX_INDEX_WIDTH-1:0] tx_index;
    logic [LINE_WIDTH-1:0]     line;
    logic                      overlap;
    logic                      format16;
    logic                      iq;
    logic [IQ_DECIM_WIDTH-1:0] decim;
    logic [15:0]               direction;
    sine_t                     angle;
    sample_index_t             length;
  } header_fields_t;

  // Record contexts, allocated and published in order
  logic                              ctx_valid_r        [NUM_CONTEXTS];
  logic                              ctx_input_done_r   [NUM_CONTEXTS];
  logic                              ctx_beats_final_r  [NUM_CONTEXTS];
  logic                              ctx_header_issued_r[NUM_CONTEXTS];
  logic                              ctx_complete_r     [NUM_CONTEXTS];
  logic                              ctx_final_r        [NUM_CONTEXTS];
  status_t                           ctx_status_r       [NUM_CONTEXTS];
  logic                              ctx_saturated_r    [NUM_CONTEXTS];
  window_id_t                        ctx_window_r       [NUM_CONTEXTS];
  beats_t                            ctx_reserved_r     [NUM_CONTEXTS];
  beats_t                            ctx_written_r      [NUM_CONTEXTS];
  beats_t                            ctx_issued_r       [NUM_CONTEXTS];
  logic           [LENGTH_WIDTH-1:0] ctx_outstanding_r  [NUM_CONTEXTS];
  logic           [  PAGE_WIDTH-1:0] ctx_page_r         [NUM_CONTEXTS];
  header_fields_t                    ctx_fields_r       [NUM_CONTEXTS];
  context_t                          publish_ctx_r;
  logic           [ INDEX_WIDTH-1:0] producer_r;

  // ==========================================================================
  // Header beats
  // ==========================================================================

  header_fields_t                    header_fields;
  status_t                           header_status;
  logic                              header_saturated;
  sample_index_t                     header_length;
  logic           [            31:0] header_samples;

  // An IQ record holds M = W >> c complex samples
  assign header_fields = ctx_fields_r[i_header_ctx];
  assign header_status = ctx_status_r[i_header_ctx];
  assign header_saturated = ctx_saturated_r[i_header_ctx];
  assign header_length = header_fields.iq ? header_fields.length >> header_fields.decim :
      header_fields.length;
  assign header_samples = (header_status[ST_DROPPED] || header_status[ST_NO_FIT]) ? '0 :
      32'(header_length);

  always_comb begin
    if (!i_header_beat) begin
      o_header_data = {
        (32 - ST_SATURATED - 1)'(0),
        header_saturated,
        header_status,
        8'h00,
        (8 - IQ_DECIM_WIDTH - 1)'(0),
        header_fields.decim,
        header_fields.iq,
        header_fields.angle,
        header_fields.direction,
        6'd0,
        header_fields.format16,
        header_fields.overlap,
        8'(header_fields.line),
        16'(header_fields.tx_index),
        header_fields.frame
      };
    end else begin
      o_header_data = {
        32'h0000_0000, 32'(header_fields.slot), 32'(header_fields.length), header_samples
      };
    end
  end

  // ==========================================================================
  // Contexts
  // ==========================================================================

  // A window's lines can leave the corrector before a later line of its last
  // sample meets a tag mismatch, so a record of the window's own lines takes
  // the window status again once the window control marks it final, and its
  // header waits for that. The final status holds until the identifier is
  // reused, which cannot happen before the record has taken it, however
  // long the header waits for memory. Stored lines keep their own status.
  localparam status_t WINDOW_STATUS =
      status_t'((1 << ST_MISSING_SAMPLE) | (1 << ST_WINDOW_FAULT) | (1 << ST_TAG_ERROR));

  status_t window_status[NUM_CONTEXTS];
  logic    window_final [NUM_CONTEXTS];

  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      window_status[c] = i_window_status[ctx_window_r[c]] & WINDOW_STATUS;
      window_final[c]  = i_window_final[ctx_window_r[c]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        ctx_valid_r[c]         <= 1'b0;
        ctx_input_done_r[c]    <= 1'b0;
        ctx_beats_final_r[c]   <= 1'b0;
        ctx_header_issued_r[c] <= 1'b0;
        ctx_complete_r[c]      <= 1'b0;
        ctx_final_r[c]         <= 1'b0;
        ctx_status_r[c]        <= '0;
        ctx_saturated_r[c]     <= 1'b0;
        ctx_reserved_r[c]      <= '0;
        ctx_written_r[c]       <= '0;
        ctx_issued_r[c]        <= '0;
        ctx_outstanding_r[c]   <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        logic here_alloc;
        logic here_input;
        logic here_write;
        logic here_issue;
        logic here_response;
        logic here_publish;
        logic take_final;

        here_alloc    = i_allocate && (i_alloc_ctx == context_t'(c));
        here_input    = i_input_valid && i_input_has_ctx && (i_input_ctx == context_t'(c));
        here_write    = i_write_valid && (i_write_ctx == context_t'(c));
        here_issue    = i_issue && (i_issue_ctx == context_t'(c));
        here_response = i_response_valid && (i_response_ctx == context_t'(c));
        here_publish  = ctx_valid_r[c] && ctx_complete_r[c] && (publish_ctx_r == context_t'(c));
        take_final    = ctx_valid_r[c] && !ctx_final_r[c] && window_final[c];

        if (here_alloc) begin
          ctx_valid_r[c]         <= 1'b1;
          ctx_input_done_r[c]    <= 1'b0;
          ctx_beats_final_r[c]   <= !i_alloc_fits;
          ctx_header_issued_r[c] <= 1'b0;
          ctx_complete_r[c]      <= 1'b0;
          ctx_final_r[c]         <= !(32'(i_alloc_record) < NUM_LINES);
          ctx_status_r[c]        <= i_alloc_fits ? '0 : status_t'(1 << ST_NO_FIT);
          ctx_saturated_r[c]     <= 1'b0;
          ctx_reserved_r[c]      <= '0;
          ctx_written_r[c]       <= '0;
          ctx_issued_r[c]        <= '0;
          ctx_outstanding_r[c]   <= '0;
        end else begin
          // Input side
          if (here_input && i_reserve) begin
            ctx_reserved_r[c] <= ctx_reserved_r[c] + (i_reserve_carry ? beats_t'(2) : beats_t'(1));
          end
          if (here_input && i_input_saturated) begin
            ctx_saturated_r[c] <= 1'b1;
          end
          if (here_input && (i_overflow || i_input_last)) begin
            ctx_beats_final_r[c] <= 1'b1;
          end
          if (here_input && i_input_last) begin
            ctx_input_done_r[c] <= 1'b1;
          end
          if (here_write) begin
            ctx_written_r[c] <= ctx_written_r[c] + 1'b1;
          end

          // Bursts and responses
          if (here_issue && i_issue_header) begin
            ctx_header_issued_r[c] <= 1'b1;
          end
          if (here_issue && !i_issue_header) begin
            ctx_issued_r[c] <= ctx_issued_r[c] + beats_t'(i_issue_length);
          end
          if ((here_issue && !i_issue_header) && !(here_response && !i_response_header)) begin
            ctx_outstanding_r[c] <= ctx_outstanding_r[c] + 1'b1;
          end else if (!(here_issue && !i_issue_header) && (here_response && !i_response_header)) begin
            ctx_outstanding_r[c] <= ctx_outstanding_r[c] - 1'b1;
          end
          if (here_response && i_response_header) begin
            ctx_complete_r[c] <= 1'b1;
          end
          if (take_final) begin
            ctx_final_r[c] <= 1'b1;
          end

          if ((here_input && (i_overflow || i_input_last)) || take_final ||
              (here_response && !i_response_header && i_response_error)) begin
            ctx_status_r[c] <= ctx_status_r[c] |
                ((here_input && i_overflow) ? status_t'(1 << ST_DROPPED) : '0) |
                ((here_input && i_input_last) ? i_input_status : '0) |
                (take_final ? window_status[c] : '0) |
                ((here_response && !i_response_header && i_response_error) ? status_t'(1 << ST_BUS_ERROR) : '0);
          end

          if (here_publish) begin
            ctx_valid_r[c] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_allocate) begin
      ctx_window_r[i_alloc_ctx] <= i_alloc_window;
      ctx_page_r[i_alloc_ctx] <= i_alloc_page;
      ctx_fields_r[i_alloc_ctx] <= '{
          slot: i_alloc_slot,
          frame: i_alloc_frame,
          tx_index: i_alloc_tx_index,
          line: i_alloc_line,
          overlap: i_alloc_overlap,
          format16: i_alloc_format16,
          iq: i_alloc_iq,
          decim: i_alloc_iq ? i_alloc_decim : '0,
          direction: i_alloc_direction,
          angle: i_alloc_angle,
          length: i_alloc_length
      };
    end
  end

  // ==========================================================================
  // Ring producer and events
  // ==========================================================================

  logic publish;

  assign publish = ctx_valid_r[publish_ctx_r] && ctx_complete_r[publish_ctx_r];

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_record_done       <= 1'b0;
      o_line_drop_event   <= 1'b0;
      o_bus_error_event   <= 1'b0;
      o_header_error      <= 1'b0;
      o_header_error_slot <= '0;
    end else begin
      o_record_done     <= publish;
      o_line_drop_event <= i_line_drop;
      o_bus_error_event <= i_response_valid && i_response_error;
      o_header_error    <= i_response_valid && i_response_error && i_response_header;
      if (i_response_valid && i_response_error && i_response_header) begin
        o_header_error_slot <= ctx_fields_r[i_response_ctx].slot;
      end
    end
  end

  logic any_ctx;

  always_comb begin
    any_ctx = 1'b0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      any_ctx = any_ctx || ctx_valid_r[c];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_ctx_valid         = ctx_valid_r;
  assign o_ctx_input_done    = ctx_input_done_r;
  assign o_ctx_beats_final   = ctx_beats_final_r;
  assign o_ctx_final         = ctx_final_r;
  assign o_ctx_header_issued = ctx_header_issued_r;
  assign o_ctx_reserved      = ctx_reserved_r;
  assign o_ctx_written       = ctx_written_r;
  assign o_ctx_issued        = ctx_issued_r;
  assign o_ctx_outstanding   = ctx_outstanding_r;
  assign o_ctx_page          = ctx_page_r;
  assign o_any_ctx           = any_ctx;
  assign o_ring_producer     = producer_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_response_for_live_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_response_valid |-> ctx_valid_r[i_response_ctx]);

  a_never_publish_past_allocation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) publish |-> producer_r != i_alloc_slot);
`endif

endmodule
