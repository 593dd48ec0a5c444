// ============================================================================
// gmb_dma_planner.sv  Burst and header planning of the output DMA
// ============================================================================

module gmb_dma_planner
  import gmb_pkg::*;
#(
    parameter  int REGION_WIDTH     = $clog2(DMA_REGIONS),
    parameter  int CONTEXT_WIDTH    = $clog2(DMA_CONTEXTS),
    parameter  int BEAT_COUNT_WIDTH = 13,
    parameter  int LENGTH_WIDTH     = 5,
    localparam int NUM_REGIONS      = DMA_REGIONS,
    localparam int NUM_CONTEXTS     = 2 ** CONTEXT_WIDTH,
    localparam int PAGE_SHIFT       = 12,
    localparam int PAGE_WIDTH       = AXI_ADDR_WIDTH - PAGE_SHIFT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Regions of the line FIFO
    input logic                     i_region_busy[NUM_REGIONS],
    input logic [CONTEXT_WIDTH-1:0] i_region_head[NUM_REGIONS],

    // Record contexts
    input logic                        i_ctx_valid        [NUM_CONTEXTS],
    input logic                        i_ctx_input_done   [NUM_CONTEXTS],
    input logic                        i_ctx_beats_final  [NUM_CONTEXTS],
    input logic                        i_ctx_final        [NUM_CONTEXTS],
    input logic                        i_ctx_header_issued[NUM_CONTEXTS],
    input logic [BEAT_COUNT_WIDTH-1:0] i_ctx_reserved     [NUM_CONTEXTS],
    input logic [BEAT_COUNT_WIDTH-1:0] i_ctx_written      [NUM_CONTEXTS],
    input logic [BEAT_COUNT_WIDTH-1:0] i_ctx_issued       [NUM_CONTEXTS],
    input logic [    LENGTH_WIDTH-1:0] i_ctx_outstanding  [NUM_CONTEXTS],
    input logic [      PAGE_WIDTH-1:0] i_ctx_page         [NUM_CONTEXTS],

    // Next burst or header
    output logic                      o_region_done  [NUM_REGIONS],
    output logic                      o_issue_valid,
    input  logic                      i_issue_ready,
    output logic                      o_issue_header,
    output logic [  REGION_WIDTH-1:0] o_issue_region,
    output logic [ CONTEXT_WIDTH-1:0] o_issue_context,
    output logic [  LENGTH_WIDTH-1:0] o_issue_length,
    output logic [AXI_ADDR_WIDTH-1:0] o_issue_address
);

  localparam int BEAT_SHIFT = 4;
  localparam int BEATS_PER_PAGE = 2 ** (PAGE_SHIFT - BEAT_SHIFT);
  localparam int HEADER_BEATS = HEADER_BYTES / (AXI_DATA_WIDTH / 8);
  localparam int SLOT_OFFSET_WIDTH = BEAT_COUNT_WIDTH + BEAT_SHIFT;

  typedef logic [CONTEXT_WIDTH-1:0] context_t;
  typedef logic [BEAT_COUNT_WIDTH-1:0] beats_t;

  logic                          issue;

  logic                          plan_valid_r        [ NUM_REGIONS];
  logic     [  LENGTH_WIDTH-1:0] plan_length_r       [ NUM_REGIONS];
  logic     [AXI_ADDR_WIDTH-1:0] plan_address_r      [ NUM_REGIONS];
  context_t                      plan_ctx_r          [ NUM_REGIONS];
  logic                          header_plan_valid_r;
  context_t                      header_plan_ctx_r;

  // ==========================================================================
  // Next burst of each context
  // ==========================================================================

  // Every context forms its next burst from its own counters, and a region
  // only selects the burst of its head context. The head is a port with the
  // input budget of the constraints, so no add may follow its select.
  logic                          ctx_ready           [NUM_CONTEXTS];
  logic                          ctx_done            [NUM_CONTEXTS];
  logic     [  LENGTH_WIDTH-1:0] ctx_length          [NUM_CONTEXTS];
  logic     [AXI_ADDR_WIDTH-1:0] ctx_address         [NUM_CONTEXTS];

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_context
    beats_t                           available;
    beats_t                           page_beat;
    logic   [PAGE_SHIFT-BEAT_SHIFT:0] to_page_end;
    logic   [       LENGTH_WIDTH-1:0] cap;
    logic                             flush;
    logic   [  SLOT_OFFSET_WIDTH-1:0] offset;

    assign available = i_ctx_written[c] - i_ctx_issued[c];
    assign page_beat = i_ctx_issued[c] + beats_t'(HEADER_BEATS);
    assign to_page_end = (PAGE_SHIFT - BEAT_SHIFT + 1)'(BEATS_PER_PAGE) -
        (PAGE_SHIFT - BEAT_SHIFT + 1)'(page_beat[PAGE_SHIFT-BEAT_SHIFT-1:0]);
    assign cap         = (to_page_end < (PAGE_SHIFT - BEAT_SHIFT + 1)'(MAX_BURST_BEATS)) ?
        LENGTH_WIDTH'(to_page_end) : LENGTH_WIDTH'(MAX_BURST_BEATS);
    assign flush = i_ctx_beats_final[c] && (i_ctx_reserved[c] == i_ctx_written[c]);
    assign offset = SLOT_OFFSET_WIDTH'(page_beat) << BEAT_SHIFT;

    assign ctx_length[c] = (flush && available < beats_t'(cap)) ? LENGTH_WIDTH'(available) : cap;
    assign ctx_ready[c] = flush ? (available != '0) : (available >= beats_t'(cap));
    assign ctx_done[c] = i_ctx_beats_final[c] && (i_ctx_issued[c] == i_ctx_reserved[c]);
    assign ctx_address[c] = {
      i_ctx_page[c] + PAGE_WIDTH'(offset[SLOT_OFFSET_WIDTH-1:PAGE_SHIFT]), offset[PAGE_SHIFT-1:0]
    };
  end

  // ==========================================================================
  // Region plans
  // ==========================================================================

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_plan
    context_t head;
    logic     ready;

    assign head = i_region_head[r];
    assign ready = i_region_busy[r] && ctx_ready[head];

    assign o_region_done[r] = i_region_busy[r] && ctx_done[head];

    // A plan is one cycle old when it issues, so a region that issued
    // sits out the next cycle.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        plan_valid_r[r] <= 1'b0;
      end else begin
        plan_valid_r[r] <= ready && !(issue && !o_issue_header && o_issue_region == REGION_WIDTH'(r));
      end
    end

    always_ff @(posedge i_clk) begin
      if (ready) begin
        plan_length_r[r]  <= ctx_length[head];
        plan_ctx_r[r]     <= head;
        plan_address_r[r] <= ctx_address[head];
      end
    end
  end

  // Header once every data write of the record has its response
  logic     header_ready;
  context_t header_ctx;

  always_comb begin
    header_ready = 1'b0;
    header_ctx   = '0;
    for (int c = NUM_CONTEXTS - 1; c >= 0; c--) begin
      if (i_ctx_valid[c] && i_ctx_input_done[c] && i_ctx_beats_final[c] && i_ctx_final[c] &&
          !i_ctx_header_issued[c] && (i_ctx_issued[c] == i_ctx_reserved[c]) &&
          (i_ctx_outstanding[c] == '0)) begin
        header_ready = 1'b1;
        header_ctx   = context_t'(c);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_plan_valid_r <= 1'b0;
      header_plan_ctx_r   <= '0;
    end else begin
      header_plan_valid_r <= header_ready && !(issue && o_issue_header);
      if (header_ready) begin
        header_plan_ctx_r <= header_ctx;
      end
    end
  end

  // Issue, headers first, then regions in fixed order
  always_comb begin
    o_issue_valid   = header_plan_valid_r;
    o_issue_header  = header_plan_valid_r;
    o_issue_region  = '0;
    o_issue_context = header_plan_ctx_r;
    o_issue_length  = LENGTH_WIDTH'(HEADER_BEATS);
    o_issue_address = {i_ctx_page[header_plan_ctx_r], {PAGE_SHIFT{1'b0}}};
    if (!header_plan_valid_r) begin
      for (int r = NUM_REGIONS - 1; r >= 0; r--) begin
        if (plan_valid_r[r]) begin
          o_issue_valid   = 1'b1;
          o_issue_region  = REGION_WIDTH'(r);
          o_issue_context = plan_ctx_r[r];
          o_issue_length  = plan_length_r[r];
          o_issue_address = plan_address_r[r];
        end
      end
    end
  end

  assign issue = o_issue_valid && i_issue_ready;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_header_after_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && o_issue_header |-> i_ctx_final[o_issue_context]);

  a_plan_of_busy_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && !o_issue_header |-> i_region_busy[o_issue_region]);
`endif

endmodule
