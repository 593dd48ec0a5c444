// ============================================================================
// gmb_dma_line_fifo.sv  Line FIFO banks, regions and their record lists
// ============================================================================

module gmb_dma_line_fifo
  import gmb_pkg::*;
#(
    parameter  int RECORD_WIDTH  = $clog2(LANE_RECORDS),
    parameter  int CONTEXT_WIDTH = $clog2(DMA_CONTEXTS),
    parameter  int CARRY_WIDTH   = 32,
    localparam int REGION_WIDTH  = $clog2(DMA_REGIONS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_lane1_clk,

    // Completed beats of each lane's packers
    input  logic                      i_beat_valid   [NUM_LANES],
    input  logic [  RECORD_WIDTH-1:0] i_beat_record  [NUM_LANES],
    input  logic [AXI_DATA_WIDTH-1:0] i_beat_data    [NUM_LANES],
    input  logic [ CONTEXT_WIDTH-1:0] i_beat_context [NUM_LANES],
    input  logic                      i_carry_valid  [NUM_LANES],
    input  logic [   CARRY_WIDTH-1:0] i_carry_data   [NUM_LANES],
    output logic                      o_reserve      [NUM_LANES],
    output logic                      o_reserve_carry[NUM_LANES],
    output logic                      o_write_valid  [NUM_LANES],
    output logic [ CONTEXT_WIDTH-1:0] o_write_context[NUM_LANES],
    output logic                      o_write_pending[NUM_LANES],

    // Records opened in each lane and finished in each region
    input  logic                     i_append        [  NUM_LANES],
    input  logic [ RECORD_WIDTH-1:0] i_append_record [  NUM_LANES],
    input  logic [CONTEXT_WIDTH-1:0] i_append_context[  NUM_LANES],
    input  logic                     i_region_done   [DMA_REGIONS],
    output logic                     o_region_busy   [DMA_REGIONS],
    output logic [CONTEXT_WIDTH-1:0] o_region_head   [DMA_REGIONS],

    // Reads for the write channel
    input  logic                      i_read_valid,
    input  logic [  REGION_WIDTH-1:0] i_read_region,
    output logic                      o_read_grant,
    output logic [AXI_DATA_WIDTH-1:0] o_read_data
);

  localparam int NUM_CONTEXTS = 2 ** CONTEXT_WIDTH;
  localparam int FIFO_ADDR_WIDTH = $clog2(LINE_FIFO_ROWS);
  localparam int ROW_WIDTH = $clog2(LINE_FIFO_BANK_ROWS);
  localparam int NUM_FIFO_BANKS = LINE_FIFO_ROWS / LINE_FIFO_BANK_ROWS;
  localparam int FIFO_BANK_WIDTH = FIFO_ADDR_WIDTH - ROW_WIDTH;
  localparam int REGION_COUNT_WIDTH = $clog2(LINE_REGION_BEATS + 1);

  typedef logic [CONTEXT_WIDTH-1:0] context_t;
  typedef logic [FIFO_ADDR_WIDTH-1:0] fifo_addr_t;
  typedef logic [FIFO_BANK_WIDTH-1:0] fifo_bank_t;
  typedef logic [REGION_WIDTH-1:0] region_t;
  typedef logic [REGION_COUNT_WIDTH-1:0] region_count_t;

  // Region r of lane r / 8 starts at row 512 (r / 8) + 42 (r mod 8)
  function automatic fifo_addr_t region_base(input int region);
    return fifo_addr_t'(LANE_FIFO_BASE * (region / LANE_RECORDS) + LINE_REGION_BEATS * (region % LANE_RECORDS));
  endfunction

  function automatic fifo_addr_t region_advance(input fifo_addr_t pointer, input int region);
    return (pointer == region_base(region) + fifo_addr_t'(LINE_REGION_BEATS - 1)) ?
        region_base(region) : pointer + 1'b1;
  endfunction

  function automatic region_t lane_region(input int lane, input logic [RECORD_WIDTH-1:0] record);
    return region_t'(lane * LANE_RECORDS) + region_t'(record);
  endfunction

  // Regions, each a ring of beats and a list of the contexts with beats in it
  fifo_addr_t    write_ptr_r   [ DMA_REGIONS];
  fifo_addr_t    read_ptr_r    [ DMA_REGIONS];
  region_count_t region_count_r[ DMA_REGIONS];
  logic          region_busy_r [ DMA_REGIONS];
  context_t      region_head_r [ DMA_REGIONS];
  context_t      region_tail_r [ DMA_REGIONS];
  context_t      ctx_next_r    [NUM_CONTEXTS];

  // ==========================================================================
  // Reservation
  // ==========================================================================

  // A beat is kept while its region has room, otherwise its line is dropped.
  // The carry beat of a record's last token needs a second row.
  region_t       beat_region   [   NUM_LANES];
  logic          reserve       [   NUM_LANES];
  logic          reserve_carry [   NUM_LANES];
  fifo_addr_t    beat_write_ptr[   NUM_LANES];
  fifo_addr_t    beat_carry_ptr[   NUM_LANES];

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      region_count_t count;

      beat_region[lane] = lane_region(lane, i_beat_record[lane]);
      count = region_count_r[beat_region[lane]];
      reserve[lane] = i_beat_valid[lane] && (count < region_count_t'(LINE_REGION_BEATS));
      reserve_carry[lane] = i_carry_valid[lane] && (count < region_count_t'(LINE_REGION_BEATS - 1));
      beat_write_ptr[lane] = write_ptr_r[beat_region[lane]];
      beat_carry_ptr[lane] = '0;
      for (int r = 0; r < DMA_REGIONS; r++) begin
        if (beat_region[lane] == region_t'(r)) begin
          beat_carry_ptr[lane] = region_advance(write_ptr_r[r], r);
        end
      end
    end
  end

  // ==========================================================================
  // Write stages
  // ==========================================================================

  // A carry beat waits in its lane's register for a cycle without a new
  // beat of that lane. The tail outputs of a record come in consecutive
  // cycles, and the two outputs before an IQ24 last token that crosses a
  // beat close no beat, so the register is empty at the lane's next carry.
  logic                            write_valid[NUM_LANES];
  fifo_addr_t                      write_addr [NUM_LANES];
  logic       [AXI_DATA_WIDTH-1:0] write_data [NUM_LANES];
  context_t                        write_ctx  [NUM_LANES];
  logic                            carry_valid[NUM_LANES];
  logic                            lane_clk   [NUM_LANES];

  assign lane_clk[0] = i_clk;
  assign lane_clk[1] = i_lane1_clk;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_write_stage
    logic                            write_valid_r;
    fifo_addr_t                      write_addr_r;
    logic       [AXI_DATA_WIDTH-1:0] write_data_r;
    context_t                        write_ctx_r;
    logic                            carry_valid_r;
    fifo_addr_t                      carry_addr_r;
    logic       [   CARRY_WIDTH-1:0] carry_data_r;
    context_t                        carry_ctx_r;

    always_ff @(posedge lane_clk[lane]) begin
      if (!i_rst_n) begin
        write_valid_r <= 1'b0;
        carry_valid_r <= 1'b0;
      end else begin
        write_valid_r <= reserve[lane] || carry_valid_r;
        carry_valid_r <= reserve_carry[lane] || (carry_valid_r && reserve[lane]);
      end
    end

    always_ff @(posedge lane_clk[lane]) begin
      if (reserve[lane]) begin
        write_addr_r <= beat_write_ptr[lane];
        write_data_r <= i_beat_data[lane];
        write_ctx_r  <= i_beat_context[lane];
      end else if (carry_valid_r) begin
        write_addr_r <= carry_addr_r;
        write_data_r <= AXI_DATA_WIDTH'(carry_data_r);
        write_ctx_r  <= carry_ctx_r;
      end
      if (reserve_carry[lane]) begin
        carry_addr_r <= beat_carry_ptr[lane];
        carry_data_r <= i_carry_data[lane];
        carry_ctx_r  <= i_beat_context[lane];
      end
    end

    assign write_valid[lane] = write_valid_r;
    assign write_addr[lane]  = write_addr_r;
    assign write_data[lane]  = write_data_r;
    assign write_ctx[lane]   = write_ctx_r;
    assign carry_valid[lane] = carry_valid_r;
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  // Lane 0 writes banks 0 and 1, lane 1 banks 2 and 3, so the lanes never
  // meet in one bank. A read takes a bank in a cycle without a write to it.
  fifo_addr_t                      read_addr;
  fifo_bank_t                      read_bank;
  fifo_bank_t                      read_bank_r;
  logic                            write_blocks_read;
  logic       [AXI_DATA_WIDTH-1:0] bank_rdata        [NUM_FIFO_BANKS];

  assign read_addr = read_ptr_r[i_read_region];
  assign read_bank = read_addr[FIFO_ADDR_WIDTH-1:ROW_WIDTH];

  always_comb begin
    write_blocks_read = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (write_valid[lane] && (write_addr[lane][FIFO_ADDR_WIDTH-1:ROW_WIDTH] == read_bank)) begin
        write_blocks_read = 1'b1;
      end
    end
  end

  assign o_read_grant = i_read_valid && !write_blocks_read;

  logic bank_write[NUM_FIFO_BANKS];
  logic bank_read [NUM_FIFO_BANKS];

  for (genvar bank = 0; bank < NUM_FIFO_BANKS; bank++) begin : g_bank_access
    localparam int WRITER = bank / (NUM_FIFO_BANKS / NUM_LANES);

    assign bank_write[bank] = write_valid[WRITER] &&
        (write_addr[WRITER][FIFO_ADDR_WIDTH-1:ROW_WIDTH] == fifo_bank_t'(bank));
    assign bank_read[bank] = o_read_grant && (read_bank == fifo_bank_t'(bank));
  end

  // Bank 0 holds every region of a four-line bank
  gmb_ram_1rw #(
      .DEPTH(LINE_FIFO_BANK_ROWS),
      .WIDTH(AXI_DATA_WIDTH)
  ) u_line_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (bank_write[0] || bank_read[0]),
      .i_we   (bank_write[0]),
      .i_addr (bank_write[0] ? write_addr[0][ROW_WIDTH-1:0] : read_addr[ROW_WIDTH-1:0]),
      .i_wdata(write_data[0]),
      .o_rdata(bank_rdata[0])
  );

  for (genvar bank = 1; bank < NUM_FIFO_BANKS; bank++) begin : g_wide_bank
    localparam int WRITER = bank / (NUM_FIFO_BANKS / NUM_LANES);

    gmb_ram_1rw #(
        .DEPTH(LINE_FIFO_BANK_ROWS),
        .WIDTH(AXI_DATA_WIDTH)
    ) u_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (bank_write[bank] || bank_read[bank]),
        .i_we   (bank_write[bank]),
        .i_addr (bank_write[bank] ? write_addr[WRITER][ROW_WIDTH-1:0] : read_addr[ROW_WIDTH-1:0]),
        .i_wdata(write_data[WRITER]),
        .o_rdata(bank_rdata[bank])
    );
  end

  // The macros hold their read data, so only the bank of the last read is kept
  always_ff @(posedge i_clk) begin
    if (o_read_grant) begin
      read_bank_r <= read_bank;
    end
  end

  assign o_read_data = bank_rdata[read_bank_r];

  // ==========================================================================
  // Region state
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < DMA_REGIONS; r++) begin
        write_ptr_r[r]    <= region_base(r);
        read_ptr_r[r]     <= region_base(r);
        region_count_r[r] <= '0;
        region_busy_r[r]  <= 1'b0;
        region_head_r[r]  <= '0;
        region_tail_r[r]  <= '0;
      end
    end else begin
      for (int r = 0; r < DMA_REGIONS; r++) begin
        logic busy_after_pop;
        logic write_here;
        logic carry_here;
        logic read_here;
        logic append_here;
        int   lane;

        lane        = r / LANE_RECORDS;
        write_here  = reserve[lane] && (beat_region[lane] == region_t'(r));
        carry_here  = reserve_carry[lane] && (beat_region[lane] == region_t'(r));
        read_here   = o_read_grant && (i_read_region == region_t'(r));
        append_here = i_append[lane] && (lane_region(lane, i_append_record[lane]) == region_t'(r));

        if (write_here) begin
          write_ptr_r[r] <= carry_here ? region_advance(region_advance(write_ptr_r[r], r), r) :
              region_advance(write_ptr_r[r], r);
        end
        if (read_here) begin
          read_ptr_r[r] <= region_advance(read_ptr_r[r], r);
        end
        region_count_r[r] <= region_count_r[r] + region_count_t'(write_here) + region_count_t'(carry_here) -
            region_count_t'(read_here);

        // Context list of the region
        busy_after_pop = region_busy_r[r];
        if (i_region_done[r]) begin
          if (region_head_r[r] == region_tail_r[r]) begin
            busy_after_pop = 1'b0;
          end else begin
            region_head_r[r] <= ctx_next_r[region_head_r[r]];
          end
        end
        region_busy_r[r] <= busy_after_pop;

        if (append_here) begin
          region_busy_r[r] <= 1'b1;
          region_tail_r[r] <= i_append_context[lane];
          if (!busy_after_pop) begin
            region_head_r[r] <= i_append_context[lane];
          end
        end
      end
    end
  end

  // Each lane appends to one of its own regions, so the two tails differ
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (i_append[lane] && region_busy_r[lane_region(lane, i_append_record[lane])]) begin
        ctx_next_r[region_tail_r[lane_region(lane, i_append_record[lane])]] <=
            i_append_context[lane];
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      o_reserve[lane]       = reserve[lane];
      o_reserve_carry[lane] = reserve_carry[lane];
      o_write_valid[lane]   = write_valid[lane];
      o_write_context[lane] = write_ctx[lane];
      o_write_pending[lane] = write_valid[lane] || carry_valid[lane];
    end
    for (int r = 0; r < DMA_REGIONS; r++) begin
      o_region_busy[r] = region_busy_r[r];
      o_region_head[r] = region_head_r[r];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar r = 0; r < DMA_REGIONS; r++) begin : g_region_check
    a_region_count_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        region_count_r[r] <= region_count_t'(LINE_REGION_BEATS));
  end

  a_read_from_filled_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_read_grant |-> region_count_r[i_read_region] != '0);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_check
    a_carry_register_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_carry_valid[lane] |-> !carry_valid[lane]);

    a_carry_with_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_carry_valid[lane] |-> i_beat_valid[lane]);

    a_lane_writes_own_banks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_valid[lane] |-> 32'(write_addr[lane][FIFO_ADDR_WIDTH-1:ROW_WIDTH]) / 2 == lane);
  end
`endif

endmodule
