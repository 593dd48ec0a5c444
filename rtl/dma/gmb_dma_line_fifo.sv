// ============================================================================
// gmb_dma_line_fifo.sv  Line FIFO regions and their record lists
// ============================================================================

module gmb_dma_line_fifo
  import gmb_pkg::*;
#(
    parameter  int RECORD_WIDTH  = 3,
    parameter  int CONTEXT_WIDTH = 3,
    localparam int NUM_RECORDS   = LINE_RECORDS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Completed beats from the packers
    input  logic                      i_beat_valid,
    input  logic [  RECORD_WIDTH-1:0] i_beat_region,
    input  logic [AXI_DATA_WIDTH-1:0] i_beat_data,
    input  logic [ CONTEXT_WIDTH-1:0] i_beat_context,
    output logic                      o_reserve,
    output logic                      o_write_valid,
    output logic [ CONTEXT_WIDTH-1:0] o_write_context,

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
  fifo_addr_t                          write_ptr_r   [RECORD_ENTRIES];
  fifo_addr_t                          read_ptr_r    [RECORD_ENTRIES];
  logic       [REGION_COUNT_WIDTH-1:0] region_count_r[RECORD_ENTRIES];
  logic                                region_busy_r [   NUM_RECORDS];
  context_t                            region_head_r [   NUM_RECORDS];
  context_t                            region_tail_r [   NUM_RECORDS];
  context_t                            ctx_next_r    [  NUM_CONTEXTS];

  // A beat is kept while its region has room, otherwise its line is dropped
  logic                                reserve;

  assign reserve = i_beat_valid &&
      (region_count_r[i_beat_region] < REGION_COUNT_WIDTH'(LINE_REGION_BEATS));

  // ==========================================================================
  // Line FIFO RAM
  // ==========================================================================


  logic                            write_valid_r;
  fifo_addr_t                      write_addr_r;
  logic       [AXI_DATA_WIDTH-1:0] write_data_r;
  context_t                        write_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= reserve;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reserve) begin
      write_addr_r <= write_ptr_r[i_beat_region];
      write_data_r <= i_beat_data;
      write_ctx_r  <= i_beat_context;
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
        logic read_here;

        write_here = reserve && (i_beat_region == RECORD_WIDTH'(r));
        read_here  = o_read_grant && (i_read_region == RECORD_WIDTH'(r));

        if (write_here) begin
          write_ptr_r[r] <= region_advance(write_ptr_r[r], r);
        end
        if (read_here) begin
          read_ptr_r[r] <= region_advance(read_ptr_r[r], r);
        end
        if (write_here && !read_here) begin
          region_count_r[r] <= region_count_r[r] + 1'b1;
        end else if (read_here && !write_here) begin
          region_count_r[r] <= region_count_r[r] - 1'b1;
        end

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
  assign o_write_valid   = write_valid_r;
  assign o_write_context = write_ctx_r;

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

  a_beat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> 32'(i_beat_region) < NUM_RECORDS);
`endif

endmodule
