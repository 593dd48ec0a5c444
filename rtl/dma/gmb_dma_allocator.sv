// ============================================================================
// gmb_dma_allocator.sv  Ring slots and record contexts of both lanes
// ============================================================================

module gmb_dma_allocator
  import gmb_pkg::*;
#(
    parameter  int CONTEXT_WIDTH = $clog2(DMA_CONTEXTS),
    localparam int INDEX_WIDTH   = 16,
    localparam int PAGE_SHIFT    = 12,
    localparam int PAGE_WIDTH    = AXI_ADDR_WIDTH - PAGE_SHIFT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Open tokens of both lanes
    input logic                               i_line_valid   [NUM_LANES],
    input logic                               i_line_open    [NUM_LANES],
    input logic                               i_line_format16[NUM_LANES],
    input logic                               i_line_iq      [NUM_LANES],
    input logic          [IQ_DECIM_WIDTH-1:0] i_line_decim   [NUM_LANES],
    input sample_index_t                      i_line_length  [NUM_LANES],
    input lane_fields_t                       i_line_fields  [NUM_LANES],

    // Ring
    input logic [AXI_ADDR_WIDTH-1:0] i_ring_base,
    input logic [              15:0] i_ring_slots,
    input logic [               4:0] i_ring_slot_shift,
    input logic [              15:0] i_ring_consumer,
    input logic                      i_ring_clear,

    // Contexts
    input logic i_publish,

    // Allocation of each lane
    output logic                     o_allocate[NUM_LANES],
    output logic                     o_fits    [NUM_LANES],
    output logic [CONTEXT_WIDTH-1:0] o_ctx     [NUM_LANES],
    output logic [  INDEX_WIDTH-1:0] o_slot    [NUM_LANES],
    output logic [   PAGE_WIDTH-1:0] o_page    [NUM_LANES]
);

  localparam int AHEAD = 3;
  localparam int COUNT_WIDTH = CONTEXT_WIDTH + 1;
  localparam int LIMIT_WIDTH = SAMPLE_INDEX_WIDTH + 2 ** IQ_DECIM_WIDTH - 1;

  typedef logic [CONTEXT_WIDTH-1:0] context_t;
  typedef logic [INDEX_WIDTH-1:0] slot_t;
  typedef logic [PAGE_WIDTH-1:0] page_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [LIMIT_WIDTH-1:0] limit_t;

  // ==========================================================================
  // Ring geometry and fit limits
  // ==========================================================================

  // Length limits of the four formats, as in release 1.1. The data bytes
  // fit when at most 2^shift - 32, and an IQ line, whose W is a multiple of
  // D, fits when W is at most D times the limit of D = 1. The divides are of
  // constants.
  function automatic limit_t slot_limit(input logic [4:0] shift, input int sample_bytes);
    case (shift)
      5'd12:   return limit_t'((2 ** 12 - HEADER_BYTES) / sample_bytes);
      5'd13:   return limit_t'((2 ** 13 - HEADER_BYTES) / sample_bytes);
      5'd14:   return limit_t'((2 ** 14 - HEADER_BYTES) / sample_bytes);
      5'd15:   return limit_t'((2 ** 15 - HEADER_BYTES) / sample_bytes);
      5'd16:   return limit_t'((2 ** 16 - HEADER_BYTES) / sample_bytes);
      default: return '1;
    endcase
  endfunction

  page_t  base_page_r;
  page_t  slot_pages_r;
  limit_t limit_rf24_r;
  limit_t limit_rf16_r;
  limit_t limit_iq24_r;
  limit_t limit_iq16_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear) begin
      base_page_r  <= i_ring_base[AXI_ADDR_WIDTH-1:PAGE_SHIFT];
      slot_pages_r <= PAGE_WIDTH'(1) << (i_ring_slot_shift - 5'(PAGE_SHIFT));
      limit_rf24_r <= slot_limit(i_ring_slot_shift, OUT_WIDTH / 8);
      limit_rf16_r <= slot_limit(i_ring_slot_shift, OUT16_WIDTH / 8);
      limit_iq24_r <= slot_limit(i_ring_slot_shift, 2 * OUT_WIDTH / 8);
      limit_iq16_r <= slot_limit(i_ring_slot_shift, 2 * OUT16_WIDTH / 8);
    end
  end

  logic fits[NUM_LANES];

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      limit_t format_limit;
      limit_t length_limit;

      if (i_line_iq[lane]) begin
        format_limit = i_line_format16[lane] ? limit_iq16_r : limit_iq24_r;
        length_limit = format_limit << i_line_decim[lane];
      end else begin
        format_limit = i_line_format16[lane] ? limit_rf16_r : limit_rf24_r;
        length_limit = format_limit;
      end
      fits[lane] = LIMIT_WIDTH'(i_line_length[lane]) <= length_limit;
    end
  end

  // ==========================================================================
  // Next slots
  // ==========================================================================

  // The next three slots and their page offsets are kept in registers, so
  // that two allocations in one cycle need no add in series. Slot k + 1 is
  // free when slot k + 2 is not the consumer's.
  slot_t    slot_r      [AHEAD];
  page_t    offset_r    [AHEAD];
  context_t alloc_ctx_r;
  count_t   in_use_r;

  function automatic slot_t wrap(input logic [INDEX_WIDTH:0] slot, input slot_t slots);
    if (slot >= {1'b0, slots}) begin
      return slot_t'(slot - {1'b0, slots});
    end
    return slot_t'(slot);
  endfunction

  // Slot and page offset k places after a slot, k of 1 or 2
  slot_t ahead_slot  [1:2];
  page_t ahead_offset[1:2];

  always_comb begin
    for (int step = 1; step <= 2; step++) begin
      logic [INDEX_WIDTH:0] raw;

      raw = {1'b0, slot_r[AHEAD-1]} + (INDEX_WIDTH + 1)'(step);
      ahead_slot[step] = wrap(raw, i_ring_slots);
      if (ahead_slot[step] == '0) begin
        ahead_offset[step] = '0;
      end else if (32'(ahead_slot[step]) < step) begin
        ahead_offset[step] = slot_pages_r;
      end else begin
        ahead_offset[step] = offset_r[AHEAD-1] + (step == 2 ? slot_pages_r << 1 : slot_pages_r);
      end
    end
  end

  // ==========================================================================
  // Allocation
  // ==========================================================================

  // Lane 0 takes the next slot and context. Lane 1 takes the ones after, or
  // the same ones when lane 0 does not allocate, and counts lane 0's
  // allocation against its limit.
  logic   allocate_0;
  logic   allocate_1;
  count_t limit      [NUM_LANES];

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      limit[lane] = (i_line_fields[lane].lines == '0) ? count_t'(FOUR_LINE_CONTEXTS) :
          count_t'(DMA_CONTEXTS);
    end
  end

  assign allocate_0 = i_line_valid[0] && i_line_open[0] && (slot_r[1] != i_ring_consumer) &&
      (in_use_r < limit[0]);
  assign allocate_1 = i_line_valid[1] && i_line_open[1] &&
      ((allocate_0 ? slot_r[2] : slot_r[1]) != i_ring_consumer) &&
      ((in_use_r + count_t'(allocate_0)) < limit[1]);

  logic [1:0] allocations;

  assign allocations = 2'(allocate_0) + 2'(allocate_1);

  // The first three slots of a ring, taken with the geometry
  page_t clear_pages;
  slot_t clear_slot_1;
  slot_t clear_slot_2;
  slot_t clear_slot[AHEAD];

  assign clear_pages   = PAGE_WIDTH'(1) << (i_ring_slot_shift - 5'(PAGE_SHIFT));
  assign clear_slot_1  = wrap((INDEX_WIDTH + 1)'(1), i_ring_slots);
  assign clear_slot_2  = wrap({1'b0, clear_slot_1} + (INDEX_WIDTH + 1)'(1), i_ring_slots);
  assign clear_slot[0] = '0;
  assign clear_slot[1] = clear_slot_1;
  assign clear_slot[2] = clear_slot_2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear) begin
      // Geometry writes are accepted only while the DMA is idle
      for (int place = 0; place < AHEAD; place++) begin
        slot_r[place] <= clear_slot[place];
        offset_r[place] <= (clear_slot[place] == '0) ? '0 :
            (clear_slot[place] == slot_t'(1)) ? clear_pages : clear_pages << 1;
      end
    end else if (allocations == 2'd1) begin
      slot_r[0]   <= slot_r[1];
      offset_r[0] <= offset_r[1];
      slot_r[1]   <= slot_r[2];
      offset_r[1] <= offset_r[2];
      slot_r[2]   <= ahead_slot[1];
      offset_r[2] <= ahead_offset[1];
    end else if (allocations == 2'd2) begin
      slot_r[0]   <= slot_r[2];
      offset_r[0] <= offset_r[2];
      slot_r[1]   <= ahead_slot[1];
      offset_r[1] <= ahead_offset[1];
      slot_r[2]   <= ahead_slot[2];
      offset_r[2] <= ahead_offset[2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ctx_r <= '0;
      in_use_r    <= '0;
    end else begin
      alloc_ctx_r <= alloc_ctx_r + CONTEXT_WIDTH'(allocations);
      in_use_r    <= in_use_r + count_t'(allocations) - count_t'(i_publish);
    end
  end

  // The ring base is page aligned
  logic unused_base;

  assign unused_base   = ^i_ring_base[PAGE_SHIFT-1:0];

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_allocate[0] = allocate_0;
  assign o_allocate[1] = allocate_1;
  assign o_fits[0]     = fits[0];
  assign o_fits[1]     = fits[1];
  assign o_ctx[0]      = alloc_ctx_r;
  assign o_ctx[1]      = alloc_ctx_r + CONTEXT_WIDTH'(allocate_0);
  assign o_slot[0]     = slot_r[0];
  assign o_slot[1]     = allocate_0 ? slot_r[1] : slot_r[0];
  assign o_page[0]     = base_page_r + offset_r[0];
  assign o_page[1]     = base_page_r + (allocate_0 ? offset_r[1] : offset_r[0]);

endmodule
