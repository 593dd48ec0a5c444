// ============================================================================
// gmb_dma_line_fifo.sv  Line FIFO regions and their record lists
// ============================================================================

module gmb_dma_line_fifo
  import gmb_pkg::*;
#(
    parameter  int RECORD_WIDTH  = 3,
    parameter  int CONTEXT_WIDTH = 3,
    parameter  int CARRY_WIDTH   = 32,
    localparam int NUM_RECORDS   = LINE_RECORDS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Completed beats from the packers
    input  logic                      i_beat_valid,
    input  logic [  RECORD_WIDTH-1:0] i_beat_region,
    input  logic [AXI_DATA_WIDTH-1:0] i_beat_data,
    input  logic [ CONTEXT_WIDTH-1:0] i_beat_context,
    input  logic                      i_carry_valid,
    input  logic [   CARRY_WIDTH-1:0] i_carry_data,
    output logic                      o_reserve,
    output logic                      o_reserve_carry,
    output logic                      o_write_valid,
    output logic [ CONTEXT_WIDTH-1:0] o_write_context,
    output logic                      o_write_pending,

    // Records opened and finished in each region
    input  logic                     i_append,
    input  logic [ RECORD_WIDTH-1:0] i_append_region,
    input  logic [CONTEXT_WIDTH-1:0] i_append_context,
    input  logic                     i_region_done   [NUM_RECORDS],
    output logic                     o_region_busy   [NUM_RECORDS],
    output logic [CONTEXT_WIDTH-1:0] o_region_head   [NUM_RECORDS],

    // Reads for the write channel
    input  logic                      i_read_valid,
    input  logic [  RECORD_WIDTH-1:0] i_read_region,
    output logic                      o_read_grant,
    output logic [AXI_DATA_WIDTH-1:0] o_read_data
);

  localparam int RECORD_ENTRIES = 2 ** RECORD_WIDTH;
  localparam int NUM_CONTEXTS = 2 ** CONTEXT_WIDTH;
  localparam int FIFO_ADDR_WIDTH = $clog2(LINE_FIFO_DEPTH);
  localparam int REGION_COUNT_WIDTH = $clog2(LINE_REGION_BEATS + 1);

  typedef logic [CONTEXT_WIDTH-1:0] context_t;
  typedef logic [FIFO_ADDR_WIDTH-1:0] fifo_addr_t;

  function automatic fifo_addr_t region_base(input int region);
    return fifo_addr_t'(region * LINE_REGION_BEATS);
  endfunction

  function automatic fifo_addr_t region_advance(input fifo_addr_t pointer, input int region);
    return (pointer == region_base(region) + fifo_addr_t'(LINE_REGION_BEATS - 1)) ?
        region_base(region) : pointer + 1'b1;
  endfunction

  // Regions, each a ring of beats and a list of the contexts with beats in it
  fifo_addr_t                          write_ptr_r    [RECORD_ENTRIES];
  fifo_addr_t                          read_ptr_r     [RECORD_ENTRIES];
  logic       [REGION_COUNT_WIDTH-1:0] region_count_r [RECORD_ENTRIES];
  logic                                region_busy_r  [   NUM_RECORDS];
  context_t                            region_head_r  [   NUM_RECORDS];
  context_t                            region_tail_r  [   NUM_RECORDS];
  context_t                            ctx_next_r     [  NUM_CONTEXTS];

  // Row after the write pointer of each region, for a carry beat
  fifo_addr_t                          write_ptr_next [RECORD_ENTRIES];
  fifo_addr_t                          next_write_ptr;

  always_comb begin
    for (int r = 0; r < RECORD_ENTRIES; r++) begin
      write_ptr_next[r] = region_advance(write_ptr_r[r], r);
    end
  end

  assign next_write_ptr = write_ptr_next[i_beat_region];

  // A beat is kept while its region has room, otherwise its line is dropped.
  // The carry beat of a record's last token needs a second row.
  logic                          reserve;
  logic                          reserve_carry;
  logic [REGION_COUNT_WIDTH-1:0] beat_region_count;

  assign beat_region_count = region_count_r[i_beat_region];
  assign reserve = i_beat_valid && (beat_region_count < REGION_COUNT_WIDTH'(LINE_REGION_BEATS));
  assign reserve_carry = i_carry_valid &&
      (beat_region_count < REGION_COUNT_WIDTH'(LINE_REGION_BEATS - 1));

  // ==========================================================================
  // Line FIFO RAM
  // ==========================================================================


  logic                            write_valid_r;
  fifo_addr_t                      write_addr_r;
  logic       [AXI_DATA_WIDTH-1:0] write_data_r;
  context_t                        write_ctx_r;
  logic                            carry_valid_r;
  fifo_addr_t                      carry_addr_r;
  logic       [   CARRY_WIDTH-1:0] carry_data_r;
  context_t                        carry_ctx_r;

  // A carry beat waits in its own register for a cycle without a new beat.
  // The IQ demodulator gives the tail outputs of a record in consecutive
  // cycles, and the two outputs before an IQ24 last token that crosses a
  // beat close no beat, so the register is empty at the next carry.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      carry_valid_r <= 1'b0;
    end else begin
      write_valid_r <= reserve || carry_valid_r;
      carry_valid_r <= reserve_carry || (carry_valid_r && reserve);
    end
  end

  always_ff @(posedge i_clk) begin
    if (reserve) begin
      write_addr_r <= write_ptr_r[i_beat_region];
      write_data_r <= i_beat_data;
      write_ctx_r  <= i_beat_context;
    end else if (carry_valid_r) begin
      write_addr_r <= carry_addr_r;
      write_data_r <= AXI_DATA_WIDTH'(carry_data_r);
      write_ctx_r  <= carry_ctx_r;
    end
    if (reserve_carry) begin
      carry_addr_r <= next_write_ptr;
      carry_data_r <= i_carry_data;
      carry_ctx_r  <= i_beat_context;
    end
  end

  // Writes come at most once a cycle and take the port first
  assign o_read_grant = i_read_valid && !write_valid_r;

  gmb_ram_1rw #(
      .DEPTH(LINE_FIFO_DEPTH),
      .WIDTH(AXI_DATA_WIDTH)
  ) u_line_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_valid_r || o_read_grant),
      .i_we   (write_valid_r),
      .i_addr (write_valid_r ? write_addr_r : read_ptr_r[i_read_region]),
      .i_wdata(write_data_r),
      .o_rdata(o_read_data)
  );


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < RECORD_ENTRIES; r++) begin
        write_ptr_r[r]    <= region_base(r);
        read_ptr_r[r]     <= region_base(r);
        region_count_r[r] <= '0;
      end
      for (int r = 0; r < NUM_RECORDS; r++) begin
        region_busy_r[r] <= 1'b0;
        region_head_r[r] <= '0;
        region_tail_r[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RECORDS; r++) begin
        logic busy_after_pop;
        logic write_here;
        logic carry_here;
        logic read_here;

        write_here = reserve && (i_beat_region == RECORD_WIDTH'(r));
        carry_here = reserve_carry && (i_beat_region == RECORD_WIDTH'(r));
        read_here  = o_read_grant && (i_read_region == RECORD_WIDTH'(r));

        if (write_here) begin
          write_ptr_r[r] <= carry_here ? region_advance(write_ptr_next[r], r) : write_ptr_next[r];
        end
        if (read_here) begin
          read_ptr_r[r] <= region_advance(read_ptr_r[r], r);
        end
        region_count_r[r] <= region_count_r[r] + REGION_COUNT_WIDTH'(write_here) +
            REGION_COUNT_WIDTH'(carry_here) - REGION_COUNT_WIDTH'(read_here);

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

        if (i_append && i_append_region == RECORD_WIDTH'(r)) begin
          region_busy_r[r] <= 1'b1;
          region_tail_r[r] <= i_append_context;
          if (!busy_after_pop) begin
            region_head_r[r] <= i_append_context;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (i_append && i_append_region == RECORD_WIDTH'(r) && region_busy_r[r]) begin
        ctx_next_r[region_tail_r[r]] <= i_append_context;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_reserve       = reserve;
  assign o_reserve_carry = reserve_carry;
  assign o_write_valid   = write_valid_r;
  assign o_write_context = write_ctx_r;
  assign o_write_pending = write_valid_r || carry_valid_r;

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      o_region_busy[r] = region_busy_r[r];
      o_region_head[r] = region_head_r[r];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_region_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      region_count_r[0] <= REGION_COUNT_WIDTH'(LINE_REGION_BEATS) &&
      region_count_r[NUM_RECORDS-1] <= REGION_COUNT_WIDTH'(LINE_REGION_BEATS));

  a_read_from_filled_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_read_grant |-> region_count_r[i_read_region] != '0);

  a_carry_register_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_carry_valid |-> !carry_valid_r);

  a_carry_with_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_carry_valid |-> i_beat_valid);

  a_beat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> 32'(i_beat_region) < NUM_RECORDS);
`endif

endmodule
