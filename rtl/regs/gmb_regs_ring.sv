// ============================================================================
// gmb_regs_ring.sv  Ring geometry registers and their range checks
// ============================================================================

module gmb_regs_ring
  import gmb_pkg::*;
  import gmb_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register write in progress
    input  logic [15:0] i_write_addr,
    input  logic [31:0] i_write_data,
    input  logic [ 3:0] i_write_strb,
    input  logic        i_write_effect,
    output logic        o_ring_address,
    output logic        o_ring_value_ok,

    // Header errors of the DMA
    input logic        i_header_error,
    input logic [15:0] i_header_error_slot,

    // Register values
    output logic [31:0] o_ring_base_lo,
    output logic [ 7:0] o_ring_base_hi,
    output logic [15:0] o_ring_slots,
    output logic [ 4:0] o_ring_slot_shift,
    output logic [15:0] o_ring_consumer,
    output logic [15:0] o_ring_err_slot,
    output logic        o_ring_err_valid,
    output logic        o_ring_clear
);

  // Ring geometry ranges
  localparam int RING_PAGE_SHIFT = 12;
  localparam logic [15:0] RING_MIN_SLOTS = 16'd2;
  localparam logic [4:0] RING_MIN_SHIFT = 5'd12;
  localparam logic [4:0] RING_MAX_SHIFT = 5'd17;
  localparam int RING_PAGE_WIDTH = AXI_ADDR_WIDTH - RING_PAGE_SHIFT;
  localparam int RING_SPAN_WIDTH = RING_PAGE_WIDTH + 1;
  localparam logic [RING_SPAN_WIDTH-1:0] RING_ALL_PAGES = RING_SPAN_WIDTH'(1) << RING_PAGE_WIDTH;

  logic [31:0] ring_base_lo_r;
  logic [ 7:0] ring_base_hi_r;
  logic [15:0] ring_slots_r;
  logic [ 4:0] ring_shift_r;
  logic [15:0] ring_consumer_r;
  logic [15:0] ring_err_slot_r;
  logic        ring_err_valid_r;
  logic        ring_clear_r;

  // ==========================================================================
  // Geometry checks
  // ==========================================================================

  logic [31:0] base_lo_merged;
  logic [ 7:0] base_hi_merged;
  logic [15:0] slots_merged;
  logic [ 4:0] shift_merged;
  logic        ring_in_range;
  logic        ring_in_space;

  // Ring size in pages, slots << (shift - 12)
  function automatic logic [RING_SPAN_WIDTH-1:0] ring_pages(input logic [15:0] slots,
                                                            input logic [4:0] shift);
    logic [RING_SPAN_WIDTH-1:0] pages;
    case (shift)
      5'd12:   pages = RING_SPAN_WIDTH'(slots);
      5'd13:   pages = RING_SPAN_WIDTH'({slots, 1'b0});
      5'd14:   pages = RING_SPAN_WIDTH'({slots, 2'b0});
      5'd15:   pages = RING_SPAN_WIDTH'({slots, 3'b0});
      5'd16:   pages = RING_SPAN_WIDTH'({slots, 4'b0});
      5'd17:   pages = RING_SPAN_WIDTH'({slots, 5'b0});
      default: pages = '0;
    endcase
    return pages;
  endfunction

  // The ring must end at or below 2^40. The room above the base and the
  // highest base page are registered from the geometry, so a write compares
  // its merged value against a register instead of adding on the port path.
  // Ring writes are at least two cycles apart, because the response of one
  // is given before the next is taken.
  logic [RING_SPAN_WIDTH-1:0] ring_room_r;
  logic [RING_SPAN_WIDTH-1:0] ring_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_room_r  <= RING_ALL_PAGES;
      ring_limit_r <= RING_ALL_PAGES;
    end else begin
      ring_room_r  <= RING_ALL_PAGES - {1'b0, ring_base_hi_r, ring_base_lo_r[31:RING_PAGE_SHIFT]};
      ring_limit_r <= RING_ALL_PAGES - ring_pages(ring_slots_r, ring_shift_r);
    end
  end

  // Each register's value and checks are formed from the write data alone,
  // in parallel with the address decode, which only selects the result.
  assign base_lo_merged = merge(ring_base_lo_r, i_write_data, i_write_strb);
  assign base_hi_merged = 8'(merge(32'(ring_base_hi_r), i_write_data, i_write_strb));
  assign slots_merged   = 16'(merge(32'(ring_slots_r), i_write_data, i_write_strb));
  assign shift_merged   = 5'(merge(32'(ring_shift_r), i_write_data, i_write_strb));

  logic base_lo_in_space;
  logic base_hi_in_space;
  logic slots_in_space;
  logic shift_in_space;

  assign base_lo_in_space = {1'b0, ring_base_hi_r, base_lo_merged[31:RING_PAGE_SHIFT]} <= ring_limit_r;
  assign base_hi_in_space = {1'b0, base_hi_merged, ring_base_lo_r[31:RING_PAGE_SHIFT]} <= ring_limit_r;
  assign slots_in_space = ring_pages(slots_merged, ring_shift_r) <= ring_room_r;
  assign shift_in_space = ring_pages(ring_slots_r, shift_merged) <= ring_room_r;

  always_comb begin
    case (i_write_addr)
      A_RING_BASE_LO: begin
        ring_in_range = (base_lo_merged[RING_PAGE_SHIFT-1:0] == '0);
        ring_in_space = base_lo_in_space;
      end
      A_RING_BASE_HI: begin
        ring_in_range = 1'b1;
        ring_in_space = base_hi_in_space;
      end
      A_RING_SLOTS: begin
        ring_in_range = (slots_merged >= RING_MIN_SLOTS);
        ring_in_space = slots_in_space;
      end
      A_RING_SLOT_SHIFT: begin
        ring_in_range = (shift_merged >= RING_MIN_SHIFT) && (shift_merged <= RING_MAX_SHIFT);
        ring_in_space = shift_in_space;
      end
      default: begin
        ring_in_range = 1'b1;
        ring_in_space = 1'b1;
      end
    endcase
  end

  assign o_ring_address  = (i_write_addr >= A_RING_BASE_LO) && (i_write_addr <= A_RING_SLOT_SHIFT);
  assign o_ring_value_ok = ring_in_range && ring_in_space;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic ring_write;

  assign ring_write = i_write_effect && o_ring_address && o_ring_value_ok;

  // Registered so that no path runs from the register port into the DMA.
  // The producer index therefore clears one cycle after the write and reads
  // as 0 in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_clear_r <= 1'b0;
    end else begin
      ring_clear_r <= ring_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_base_lo_r   <= '0;
      ring_base_hi_r   <= '0;
      ring_slots_r     <= '0;
      ring_shift_r     <= 5'd16;
      ring_consumer_r  <= '0;
      ring_err_slot_r  <= '0;
      ring_err_valid_r <= 1'b0;
    end else begin
      if (ring_write && i_write_addr == A_RING_BASE_LO) begin
        ring_base_lo_r <= base_lo_merged;
      end
      if (ring_write && i_write_addr == A_RING_BASE_HI) begin
        ring_base_hi_r <= base_hi_merged;
      end
      if (ring_write && i_write_addr == A_RING_SLOTS) begin
        ring_slots_r <= slots_merged;
      end
      if (ring_write && i_write_addr == A_RING_SLOT_SHIFT) begin
        ring_shift_r <= shift_merged;
      end

      if (ring_write) begin
        ring_consumer_r <= '0;
      end else if (i_write_effect && i_write_addr == A_RING_CONSUMER) begin
        ring_consumer_r <= 16'(merge(32'(ring_consumer_r), i_write_data, i_write_strb));
      end

      if (i_header_error) begin
        ring_err_slot_r  <= i_header_error_slot;
        ring_err_valid_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_ring_base_lo    = ring_base_lo_r;
  assign o_ring_base_hi    = ring_base_hi_r;
  assign o_ring_slots      = ring_slots_r;
  assign o_ring_slot_shift = ring_shift_r;
  assign o_ring_consumer   = ring_consumer_r;
  assign o_ring_err_slot   = ring_err_slot_r;
  assign o_ring_err_valid  = ring_err_valid_r;
  assign o_ring_clear      = ring_clear_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ring_writes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_write |=> !ring_write);

  a_ring_in_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_pages(
      ring_slots_r, ring_shift_r
  ) + {1'b0, ring_base_hi_r, ring_base_lo_r[31:RING_PAGE_SHIFT]} <= RING_ALL_PAGES);
`endif

endmodule
