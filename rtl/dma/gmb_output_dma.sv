// ============================================================================
// gmb_output_dma.sv  Line records into the host ring
// ============================================================================

module gmb_output_dma
  import gmb_pkg::*;
#(
    parameter int RECORD_WIDTH = $clog2(LINE_RECORDS)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Line samples from the corrector
    input  logic                               i_line_valid,
    input  logic          [  RECORD_WIDTH-1:0] i_line_record,
    input  logic                               i_line_first,
    input  logic                               i_line_last,
    input  out_t                               i_line_value,
    input  logic                               i_line_format16,
    input  window_id_t                         i_line_window,
    input  logic          [   FRAME_WIDTH-1:0] i_line_frame,
    input  logic          [TX_INDEX_WIDTH-1:0] i_line_tx_index,
    input  logic          [    LINE_WIDTH-1:0] i_line_number,
    input  logic                               i_line_overlap,
    input  logic          [              15:0] i_line_direction,
    input  sine_t                              i_line_angle,
    input  sample_index_t                      i_line_length,
    input  status_t                            i_line_status,
    // Window status, indexed by window id
    input  status_t                            i_window_status    [4],
    input  logic          [               3:0] i_window_final,
    // AXI4 write channels
    output logic          [  AXI_ID_WIDTH-1:0] o_axi_awid,
    output logic          [AXI_ADDR_WIDTH-1:0] o_axi_awaddr,
    output logic          [               7:0] o_axi_awlen,
    output logic          [               2:0] o_axi_awsize,
    output logic          [               1:0] o_axi_awburst,
    output logic                               o_axi_awlock,
    output logic          [               3:0] o_axi_awcache,
    output logic          [               2:0] o_axi_awprot,
    output logic                               o_axi_awvalid,
    input  logic                               i_axi_awready,
    output logic          [AXI_DATA_WIDTH-1:0] o_axi_wdata,
    output logic          [              15:0] o_axi_wstrb,
    output logic                               o_axi_wlast,
    output logic                               o_axi_wvalid,
    input  logic                               i_axi_wready,
    input  logic          [  AXI_ID_WIDTH-1:0] i_axi_bid,
    input  logic          [               1:0] i_axi_bresp,
    input  logic                               i_axi_bvalid,
    output logic                               o_axi_bready,
    // Ring
    input  logic          [AXI_ADDR_WIDTH-1:0] i_ring_base,
    input  logic          [              15:0] i_ring_slots,
    input  logic          [               4:0] i_ring_slot_shift,
    input  logic          [              15:0] i_ring_consumer,
    input  logic                               i_ring_clear,
    output logic          [              15:0] o_ring_producer,
    output logic                               o_dma_idle,
    // Events
    output logic                               o_record_done,
    output logic                               o_line_drop_event,
    output logic                               o_bus_error_event,
    output logic                               o_header_error,
    output logic          [              15:0] o_header_error_slot
);

  localparam int NUM_RECORDS = LINE_RECORDS;
  localparam int RECORD_ENTRIES = 2 ** RECORD_WIDTH;
  localparam int NUM_CONTEXTS = 8;
  localparam int CONTEXT_WIDTH = $clog2(NUM_CONTEXTS);
  localparam int BEAT_COUNT_WIDTH = 12;
  localparam int INDEX_WIDTH = 16;
  localparam int PAGE_SHIFT = 12;
  localparam int PAGE_WIDTH = AXI_ADDR_WIDTH - PAGE_SHIFT;
  localparam int BEAT_SHIFT = 4;
  localparam int HEADER_BEATS = HEADER_BYTES / (AXI_DATA_WIDTH / 8);
  localparam int LENGTH_WIDTH = 5;

  typedef logic [CONTEXT_WIDTH-1:0] context_t;
  typedef logic [BEAT_COUNT_WIDTH-1:0] beats_t;

  typedef struct packed {
    logic [INDEX_WIDTH-1:0]    slot;
    logic [FRAME_WIDTH-1:0]    frame;
    logic [TX_INDEX_WIDTH-1:0] tx_index;
    logic [LINE_WIDTH-1:0]     line;
    logic                      overlap;
    logic                      format16;
    logic [15:0]               direction;
    sine_t                     angle;
    sample_index_t             length;
  } header_fields_t;

  // ==========================================================================
  // State
  // ==========================================================================

  // Record contexts, allocated and published in order
  logic                              ctx_valid_r        [  NUM_CONTEXTS];
  logic                              ctx_input_done_r   [  NUM_CONTEXTS];
  logic                              ctx_beats_final_r  [  NUM_CONTEXTS];
  logic                              ctx_header_issued_r[  NUM_CONTEXTS];
  logic                              ctx_complete_r     [  NUM_CONTEXTS];
  logic                              ctx_final_r        [  NUM_CONTEXTS];
  status_t                           ctx_status_r       [  NUM_CONTEXTS];
  window_id_t                        ctx_window_r       [  NUM_CONTEXTS];
  beats_t                            ctx_reserved_r     [  NUM_CONTEXTS];
  beats_t                            ctx_written_r      [  NUM_CONTEXTS];
  beats_t                            ctx_issued_r       [  NUM_CONTEXTS];
  logic           [LENGTH_WIDTH-1:0] ctx_outstanding_r  [  NUM_CONTEXTS];
  logic           [  PAGE_WIDTH-1:0] ctx_page_r         [  NUM_CONTEXTS];
  header_fields_t                    ctx_fields_r       [  NUM_CONTEXTS];
  context_t                          alloc_ctx_r;
  context_t                          publish_ctx_r;
  logic           [ INDEX_WIDTH-1:0] alloc_slot_r;
  logic           [ INDEX_WIDTH-1:0] producer_r;

  // Per-record input state
  logic                              rec_active_r       [RECORD_ENTRIES];
  logic                              rec_has_ctx_r      [RECORD_ENTRIES];
  logic                              rec_discard_r      [RECORD_ENTRIES];
  logic                              rec_format16_r     [RECORD_ENTRIES];
  context_t                          rec_ctx_r          [RECORD_ENTRIES];


  // ==========================================================================
  // Allocation
  // ==========================================================================

  logic           [RECORD_WIDTH-1:0] in_record;
  logic                              in_format16;
  logic           [ INDEX_WIDTH-1:0] next_alloc_slot;
  logic                              slot_free;
  logic                              allocate;
  logic                              fits;
  beats_t                            total_beats;
  beats_t                            fit_limit;
  logic           [  PAGE_WIDTH-1:0] slot_page;
  logic           [   OUT16_WIDTH:0] rounded;
  logic           [ OUT16_WIDTH-1:0] value16;
  logic signed    [   OUT_WIDTH+1:0] round_sum;

  assign in_record       = i_line_record;
  assign in_format16     = i_line_first ? i_line_format16 : rec_format16_r[in_record];
  assign next_alloc_slot = (alloc_slot_r + 1'b1 == i_ring_slots) ? '0 : alloc_slot_r + 1'b1;
  assign slot_free       = (next_alloc_slot != i_ring_consumer) && !ctx_valid_r[alloc_ctx_r];
  assign allocate        = i_line_valid && i_line_first && slot_free;

  // A lone sample flagged DROPPED opens a record with no data. The corrector
  // sends one for each stored line dropped on a length mismatch.
  logic in_empty;

  assign in_empty = i_line_first && i_line_last && i_line_status[ST_DROPPED];

  // Record size in beats, 2 W bytes or 3 W bytes rounded up to a beat
  always_comb begin
    if (i_line_format16) begin
      total_beats = beats_t'(i_line_length >> 3);
    end else begin
      total_beats = beats_t'(((17)'(i_line_length) * 17'd3 + 17'd15) >> BEAT_SHIFT);
    end

    case (i_ring_slot_shift)
      5'd12:   fit_limit = beats_t'(2 ** (12 - BEAT_SHIFT) - HEADER_BEATS);
      5'd13:   fit_limit = beats_t'(2 ** (13 - BEAT_SHIFT) - HEADER_BEATS);
      5'd14:   fit_limit = beats_t'(2 ** (14 - BEAT_SHIFT) - HEADER_BEATS);
      5'd15:   fit_limit = beats_t'(2 ** (15 - BEAT_SHIFT) - HEADER_BEATS);
      default: fit_limit = '1;
    endcase
  end

  // Ring geometry, taken at reset and at every geometry write, which the
  // registers accept only while the DMA is idle. The slot page then follows
  // the allocation index by one add, so no port reaches the context pages.
  logic   [PAGE_WIDTH-1:0] base_page_r;
  logic   [PAGE_WIDTH-1:0] slot_pages_r;
  logic   [PAGE_WIDTH-1:0] slot_offset_r;
  beats_t                  fit_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear) begin
      base_page_r  <= i_ring_base[AXI_ADDR_WIDTH-1:PAGE_SHIFT];
      slot_pages_r <= PAGE_WIDTH'(1) << (i_ring_slot_shift - 5'(PAGE_SHIFT));
      fit_limit_r  <= fit_limit;
    end
  end

  assign fits = (total_beats <= fit_limit_r);
  assign slot_page = base_page_r + slot_offset_r;

  // 16-bit rounding, sat_16((out + 128) >>> 8)
  assign round_sum = (OUT_WIDTH + 2)'($signed(i_line_value)) + (OUT_WIDTH + 2)'(128);
  assign rounded = (OUT16_WIDTH + 1)'(round_sum >>> 8);
  assign value16   = (rounded[OUT16_WIDTH] == rounded[OUT16_WIDTH-1]) ? rounded[OUT16_WIDTH-1:0] :
      {rounded[OUT16_WIDTH], {(OUT16_WIDTH - 1) {!rounded[OUT16_WIDTH]}}};

  // ==========================================================================
  // Packing stage
  // ==========================================================================

  logic                        s2_valid_r;
  logic     [RECORD_WIDTH-1:0] s2_record_r;
  logic                        s2_first_r;
  logic                        s2_last_r;
  logic                        s2_format16_r;
  out_t                        s2_value_r;
  logic                        s2_keep_r;
  logic                        s2_has_ctx_r;
  logic                        s2_drop_first_r;
  context_t                    s2_ctx_r;
  status_t                     s2_status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= i_line_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_line_valid) begin
      s2_record_r   <= in_record;
      s2_first_r    <= i_line_first;
      s2_last_r     <= i_line_last;
      s2_format16_r <= in_format16;
      s2_value_r    <= in_format16 ? out_t'(value16) : i_line_value;
      s2_status_r   <= i_line_status;
      if (i_line_first) begin
        s2_keep_r       <= allocate && fits && !in_empty;
        s2_has_ctx_r    <= allocate;
        s2_drop_first_r <= !(allocate && fits) || in_empty;
        s2_ctx_r        <= alloc_ctx_r;
      end else begin
        s2_keep_r       <= rec_has_ctx_r[in_record] && !rec_discard_r[in_record];
        s2_has_ctx_r    <= rec_has_ctx_r[in_record];
        s2_drop_first_r <= 1'b0;
        s2_ctx_r        <= rec_ctx_r[in_record];
      end
    end
  end

  logic                      packer_emit[RECORD_ENTRIES];
  logic [AXI_DATA_WIDTH-1:0] packer_beat[RECORD_ENTRIES];

  for (genvar r = NUM_RECORDS; r < RECORD_ENTRIES; r++) begin : g_spare_packer
    assign packer_emit[r] = 1'b0;
    assign packer_beat[r] = '0;
  end

  for (genvar r = 0; r < NUM_RECORDS; r++) begin : g_packer
    gmb_dma_packer u_packer (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (s2_valid_r && s2_keep_r && (s2_record_r == RECORD_WIDTH'(r))),
        .i_first   (s2_first_r),
        .i_last    (s2_last_r),
        .i_format16(s2_format16_r),
        .i_value   (s2_value_r),
        .o_emit    (packer_emit[r]),
        .o_beat    (packer_beat[r])
    );
  end

  logic emit;
  logic reserve;
  logic overflow;

  assign emit     = packer_emit[s2_record_r];
  assign overflow = emit && !reserve;

  // ==========================================================================
  // Line FIFO
  // ==========================================================================

  logic                          write_valid;
  context_t                      write_ctx;
  logic                          read_valid;
  logic     [  RECORD_WIDTH-1:0] read_region;
  logic                          read_grant;
  logic     [AXI_DATA_WIDTH-1:0] read_data;
  logic                          region_busy [NUM_RECORDS];
  logic                          region_done [NUM_RECORDS];
  context_t                      region_head [NUM_RECORDS];

  gmb_dma_line_fifo #(
      .RECORD_WIDTH (RECORD_WIDTH),
      .CONTEXT_WIDTH(CONTEXT_WIDTH)
  ) u_regions (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_beat_valid    (emit),
      .i_beat_region   (s2_record_r),
      .i_beat_data     (packer_beat[s2_record_r]),
      .i_beat_context  (s2_ctx_r),
      .o_reserve       (reserve),
      .o_write_valid   (write_valid),
      .o_write_context (write_ctx),
      .i_append        (allocate && fits),
      .i_append_region (in_record),
      .i_append_context(alloc_ctx_r),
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

  logic                          issue_valid;
  logic                          issue_ready;
  logic                          issue;
  logic                          issue_header;
  logic     [  RECORD_WIDTH-1:0] issue_region;
  context_t                      issue_ctx;
  logic     [  LENGTH_WIDTH-1:0] issue_length;
  logic     [AXI_ADDR_WIDTH-1:0] issue_address;

  gmb_dma_planner #(
      .RECORD_WIDTH    (RECORD_WIDTH),
      .CONTEXT_WIDTH   (CONTEXT_WIDTH),
      .BEAT_COUNT_WIDTH(BEAT_COUNT_WIDTH),
      .LENGTH_WIDTH    (LENGTH_WIDTH)
  ) u_planner (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_region_busy      (region_busy),
      .i_region_head      (region_head),
      .i_ctx_valid        (ctx_valid_r),
      .i_ctx_input_done   (ctx_input_done_r),
      .i_ctx_beats_final  (ctx_beats_final_r),
      .i_ctx_final        (ctx_final_r),
      .i_ctx_header_issued(ctx_header_issued_r),
      .i_ctx_reserved     (ctx_reserved_r),
      .i_ctx_written      (ctx_written_r),
      .i_ctx_issued       (ctx_issued_r),
      .i_ctx_outstanding  (ctx_outstanding_r),
      .i_ctx_page         (ctx_page_r),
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
      .REGION_WIDTH (RECORD_WIDTH),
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

  // Header beats
  header_fields_t        header_fields;
  status_t               header_status;
  logic           [31:0] header_samples;

  assign header_fields = ctx_fields_r[header_read_ctx];
  assign header_status = ctx_status_r[header_read_ctx];
  assign header_samples = (header_status[ST_DROPPED] || header_status[ST_NO_FIT]) ? '0 :
      32'(header_fields.length);

  always_comb begin
    if (!header_read_beat) begin
      header_data = {
        32'(header_status),
        16'h0000,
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
      header_data = {
        32'h0000_0000, 32'(header_fields.slot), 32'(header_fields.length), header_samples
      };
    end
  end

  // ==========================================================================
  // Records and contexts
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
      for (int r = 0; r < RECORD_ENTRIES; r++) begin
        rec_active_r[r]   <= 1'b0;
        rec_has_ctx_r[r]  <= 1'b0;
        rec_discard_r[r]  <= 1'b0;
        rec_format16_r[r] <= 1'b0;
        rec_ctx_r[r]      <= '0;
      end
    end else begin
      if (i_line_valid && i_line_first) begin
        rec_active_r[in_record]   <= 1'b1;
        rec_has_ctx_r[in_record]  <= allocate;
        rec_discard_r[in_record]  <= !(allocate && fits) || in_empty;
        rec_format16_r[in_record] <= in_format16;
        rec_ctx_r[in_record]      <= alloc_ctx_r;
      end
      if (i_line_valid && i_line_last) begin
        rec_active_r[in_record] <= 1'b0;
      end
      if (s2_valid_r && overflow) begin
        rec_discard_r[s2_record_r] <= 1'b1;
      end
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

        here_alloc    = allocate && (alloc_ctx_r == context_t'(c));
        here_input    = s2_valid_r && s2_has_ctx_r && (s2_ctx_r == context_t'(c));
        here_write    = write_valid && (write_ctx == context_t'(c));
        here_issue    = issue && (issue_ctx == context_t'(c));
        here_response = response_valid && (response_ctx == context_t'(c));
        here_publish  = ctx_valid_r[c] && ctx_complete_r[c] && (publish_ctx_r == context_t'(c));
        take_final    = ctx_valid_r[c] && !ctx_final_r[c] && window_final[c];

        if (here_alloc) begin
          ctx_valid_r[c]         <= 1'b1;
          ctx_input_done_r[c]    <= 1'b0;
          ctx_beats_final_r[c]   <= !fits;
          ctx_header_issued_r[c] <= 1'b0;
          ctx_complete_r[c]      <= 1'b0;
          ctx_final_r[c]         <= !(32'(in_record) < NUM_LINES);
          ctx_status_r[c]        <= fits ? '0 : status_t'(1 << ST_NO_FIT);
          ctx_reserved_r[c]      <= '0;
          ctx_written_r[c]       <= '0;
          ctx_issued_r[c]        <= '0;
          ctx_outstanding_r[c]   <= '0;
        end else begin
          // Input side
          if (here_input && reserve) begin
            ctx_reserved_r[c] <= ctx_reserved_r[c] + 1'b1;
          end
          if (here_input && (overflow || s2_last_r)) begin
            ctx_beats_final_r[c] <= 1'b1;
          end
          if (here_input && s2_last_r) begin
            ctx_input_done_r[c] <= 1'b1;
          end
          if (here_write) begin
            ctx_written_r[c] <= ctx_written_r[c] + 1'b1;
          end

          // Bursts and responses
          if (here_issue && issue_header) begin
            ctx_header_issued_r[c] <= 1'b1;
          end
          if (here_issue && !issue_header) begin
            ctx_issued_r[c] <= ctx_issued_r[c] + beats_t'(issue_length);
          end
          if ((here_issue && !issue_header) && !(here_response && !response_header)) begin
            ctx_outstanding_r[c] <= ctx_outstanding_r[c] + 1'b1;
          end else if (!(here_issue && !issue_header) && (here_response && !response_header)) begin
            ctx_outstanding_r[c] <= ctx_outstanding_r[c] - 1'b1;
          end
          if (here_response && response_header) begin
            ctx_complete_r[c] <= 1'b1;
          end
          if (take_final) begin
            ctx_final_r[c] <= 1'b1;
          end

          if ((here_input && (overflow || s2_last_r)) || take_final ||
              (here_response && !response_header && response_error)) begin
            ctx_status_r[c] <= ctx_status_r[c] |
                ((here_input && overflow) ? status_t'(1 << ST_DROPPED) : '0) |
                ((here_input && s2_last_r) ? s2_status_r : '0) |
                (take_final ? window_status[c] : '0) |
                ((here_response && !response_header && response_error) ? status_t'(1 << ST_BUS_ERROR) : '0);
          end

          if (here_publish) begin
            ctx_valid_r[c] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (allocate) begin
      ctx_window_r[alloc_ctx_r] <= i_line_window;
      ctx_page_r[alloc_ctx_r] <= slot_page;
      ctx_fields_r[alloc_ctx_r] <= '{
          slot: alloc_slot_r,
          frame: i_line_frame,
          tx_index: i_line_tx_index,
          line: i_line_number,
          overlap: i_line_overlap,
          format16: in_format16,
          direction: i_line_direction,
          angle: i_line_angle,
          length: i_line_length
      };
    end
  end

  // ==========================================================================
  // Ring indexes and events
  // ==========================================================================

  logic publish;

  assign publish = ctx_valid_r[publish_ctx_r] && ctx_complete_r[publish_ctx_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ctx_r   <= '0;
      publish_ctx_r <= '0;
      alloc_slot_r  <= '0;
      slot_offset_r <= '0;
      producer_r    <= '0;
    end else begin
      if (allocate) begin
        alloc_ctx_r   <= alloc_ctx_r + 1'b1;
        alloc_slot_r  <= next_alloc_slot;
        slot_offset_r <= (next_alloc_slot == '0) ? '0 : slot_offset_r + slot_pages_r;
      end
      if (publish) begin
        publish_ctx_r <= publish_ctx_r + 1'b1;
        producer_r    <= (producer_r + 1'b1 == i_ring_slots) ? '0 : producer_r + 1'b1;
      end

      // Geometry writes are accepted only while the DMA is idle
      if (i_ring_clear) begin
        alloc_slot_r  <= '0;
        slot_offset_r <= '0;
        producer_r    <= '0;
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
      o_line_drop_event <= s2_valid_r && (s2_drop_first_r || overflow);
      o_bus_error_event <= response_valid && response_error;
      o_header_error    <= response_valid && response_error && response_header;
      if (response_valid && response_error && response_header) begin
        o_header_error_slot <= ctx_fields_r[response_ctx].slot;
      end
    end
  end

  logic any_ctx;
  logic any_record;

  always_comb begin
    any_ctx    = 1'b0;
    any_record = 1'b0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      any_ctx = any_ctx || ctx_valid_r[c];
    end
    for (int r = 0; r < RECORD_ENTRIES; r++) begin
      any_record = any_record || rec_active_r[r];
    end
  end

  // The ring base is page aligned
  logic unused_base;
  assign unused_base     = ^i_ring_base[PAGE_SHIFT-1:0];

  assign o_ring_producer = producer_r;
  assign o_dma_idle      = !any_ctx && !any_record && !s2_valid_r && !write_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_record_opens_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid && i_line_first |-> !rec_active_r[i_line_record]);

  a_sample_in_open_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid && !i_line_first |-> rec_active_r[i_line_record]);

  a_record_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid |-> 32'(i_line_record) < NUM_RECORDS);

  a_response_for_live_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      response_valid |-> ctx_valid_r[response_ctx]);

  a_clear_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ring_clear |-> o_dma_idle);

  a_slot_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      allocate |-> slot_offset_r == PAGE_WIDTH'(alloc_slot_r) * slot_pages_r);

  a_never_publish_past_allocation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) publish |-> producer_r != alloc_slot_r);
`endif

endmodule
