// ============================================================================
// gmb_dma_writer.sv  AXI4 write channels of the output DMA
// ============================================================================

module gmb_dma_writer
  import gmb_pkg::*;
#(
    parameter int REGION_WIDTH  = 3,
    parameter int CONTEXT_WIDTH = 3
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Burst requests
    input  logic                      i_issue_valid,
    output logic                      o_issue_ready,
    input  logic                      i_issue_header,
    input  logic [  REGION_WIDTH-1:0] i_issue_region,
    input  logic [ CONTEXT_WIDTH-1:0] i_issue_context,
    input  logic [               4:0] i_issue_length,
    input  logic [AXI_ADDR_WIDTH-1:0] i_issue_address,
    // Line FIFO reads
    output logic                      o_read_valid,
    output logic [  REGION_WIDTH-1:0] o_read_region,
    input  logic                      i_read_grant,
    input  logic [AXI_DATA_WIDTH-1:0] i_read_data,
    // Header beats
    output logic [ CONTEXT_WIDTH-1:0] o_header_context,
    output logic                      o_header_beat,
    input  logic [AXI_DATA_WIDTH-1:0] i_header_data,
    // AXI4 write channels
    output logic [  AXI_ID_WIDTH-1:0] o_axi_awid,
    output logic [AXI_ADDR_WIDTH-1:0] o_axi_awaddr,
    output logic [               7:0] o_axi_awlen,
    output logic [               2:0] o_axi_awsize,
    output logic [               1:0] o_axi_awburst,
    output logic                      o_axi_awlock,
    output logic [               3:0] o_axi_awcache,
    output logic [               2:0] o_axi_awprot,
    output logic                      o_axi_awvalid,
    input  logic                      i_axi_awready,
    output logic [AXI_DATA_WIDTH-1:0] o_axi_wdata,
    output logic [              15:0] o_axi_wstrb,
    output logic                      o_axi_wlast,
    output logic                      o_axi_wvalid,
    input  logic                      i_axi_wready,
    input  logic [  AXI_ID_WIDTH-1:0] i_axi_bid,
    input  logic [               1:0] i_axi_bresp,
    input  logic                      i_axi_bvalid,
    output logic                      o_axi_bready,
    // Write responses
    output logic                      o_response_valid,
    output logic [ CONTEXT_WIDTH-1:0] o_response_context,
    output logic                      o_response_header,
    output logic                      o_response_error
);

  localparam int LENGTH_WIDTH = 5;
  localparam int JOB_DEPTH = 4;
  localparam int RESPONSE_DEPTH = 16;
  localparam int DATA_DEPTH = 4;
  localparam int JOB_WIDTH = 1 + REGION_WIDTH + CONTEXT_WIDTH + LENGTH_WIDTH;
  localparam int RESPONSE_WIDTH = 1 + CONTEXT_WIDTH;
  localparam int DATA_WIDTH = AXI_DATA_WIDTH + 1;
  localparam logic [2:0] SIZE_16_BYTES = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  // ==========================================================================
  // Address channel and queues
  // ==========================================================================

  logic                                job_full;
  logic                                job_empty;
  logic [     $clog2(JOB_DEPTH+1)-1:0] job_count;
  logic [               JOB_WIDTH-1:0] job_rdata;
  logic                                job_pop;
  logic                                job_header;
  logic [            REGION_WIDTH-1:0] job_region;
  logic [           CONTEXT_WIDTH-1:0] job_context;
  logic [            LENGTH_WIDTH-1:0] job_length;

  logic                                response_full;
  logic                                response_empty;
  logic [$clog2(RESPONSE_DEPTH+1)-1:0] response_count;
  logic [          RESPONSE_WIDTH-1:0] response_rdata;
  logic                                response_pop;

  logic                                issue;
  logic                                aw_slice_valid;
  logic                                aw_slice_ready;

  // The issue ready comes from the slice registers alone, so awready only
  // steers the slice and never reaches the planner, the queues or the
  // record contexts.
  assign aw_slice_valid = i_issue_valid && !job_full && !response_full;
  assign o_issue_ready  = aw_slice_ready && !job_full && !response_full;
  assign issue          = i_issue_valid && o_issue_ready;

  gmb_skid_slice #(
      .WIDTH(AXI_ADDR_WIDTH + 8)
  ) u_aw_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_slice_valid),
      .o_ready(aw_slice_ready),
      .i_data ({i_issue_address, 8'(i_issue_length - 1'b1)}),
      .o_valid(o_axi_awvalid),
      .i_ready(i_axi_awready),
      .o_data ({o_axi_awaddr, o_axi_awlen})
  );

  assign o_axi_awid    = '0;
  assign o_axi_awsize  = SIZE_16_BYTES;
  assign o_axi_awburst = BURST_INCR;
  assign o_axi_awlock  = 1'b0;
  assign o_axi_awcache = CACHE_MODIFIABLE;
  assign o_axi_awprot  = '0;

  gmb_sync_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH(JOB_WIDTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (issue),
      .i_wdata({i_issue_header, i_issue_region, i_issue_context, i_issue_length}),
      .i_pop  (job_pop),
      .o_rdata(job_rdata),
      .o_full (job_full),
      .o_empty(job_empty),
      .o_count(job_count)
  );

  assign {job_header, job_region, job_context, job_length} = job_rdata;

  gmb_sync_fifo #(
      .DEPTH(RESPONSE_DEPTH),
      .WIDTH(RESPONSE_WIDTH)
  ) u_responses (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (issue),
      .i_wdata({i_issue_header, i_issue_context}),
      .i_pop  (response_pop),
      .o_rdata(response_rdata),
      .o_full (response_full),
      .o_empty(response_empty),
      .o_count(response_count)
  );

  // ==========================================================================
  // Data channel
  // ==========================================================================

  logic                            data_full;
  logic                            data_empty;
  logic [$clog2(DATA_DEPTH+1)-1:0] data_count;
  logic [          DATA_WIDTH-1:0] data_rdata;
  logic                            credit;
  logic                            step;
  logic                            step_last;
  logic [        LENGTH_WIDTH-1:0] beat_r;
  logic                            fetch_valid_r;
  logic                            fetch_header_r;
  logic                            fetch_last_r;
  logic [      AXI_DATA_WIDTH-1:0] header_data_r;
  logic                            data_pop;
  logic                            data_ready;

  // One beat per cycle leaves the job, either read from the line FIFO or
  // formatted from the record context.
  assign credit           = (32'(data_count) + 32'(fetch_valid_r)) < DATA_DEPTH;
  assign o_read_valid     = !job_empty && !job_header && credit;
  assign o_read_region    = job_region;
  assign o_header_context = job_context;
  assign o_header_beat    = beat_r[0];
  assign step             = !job_empty && credit && (job_header || i_read_grant);
  assign step_last        = (beat_r == job_length - 1'b1);
  assign job_pop          = step && step_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r        <= '0;
      fetch_valid_r <= 1'b0;
    end else begin
      fetch_valid_r <= step;
      if (step) begin
        beat_r <= step_last ? '0 : beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      fetch_header_r <= job_header;
      fetch_last_r   <= step_last;
    end
    if (step && job_header) begin
      header_data_r <= i_header_data;
    end
  end

  gmb_sync_fifo #(
      .DEPTH(DATA_DEPTH),
      .WIDTH(DATA_WIDTH)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (fetch_valid_r),
      .i_wdata({fetch_last_r, fetch_header_r ? header_data_r : i_read_data}),
      .i_pop  (data_pop),
      .o_rdata(data_rdata),
      .o_full (data_full),
      .o_empty(data_empty),
      .o_count(data_count)
  );

  // Data slice, so wready never reaches the queue status
  assign data_pop = !data_empty && data_ready;

  gmb_skid_slice #(
      .WIDTH(DATA_WIDTH)
  ) u_w_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(!data_empty),
      .o_ready(data_ready),
      .i_data (data_rdata),
      .o_valid(o_axi_wvalid),
      .i_ready(i_axi_wready),
      .o_data ({o_axi_wlast, o_axi_wdata})
  );

  assign o_axi_wstrb = '1;

  // ==========================================================================
  // Response channel
  // ==========================================================================

  // Ready follows reset directly, so that it is high in the first cycle
  // after reset. The response is registered at the port before it pops its
  // queue, which it can be because bready is never low out of reset.
  logic b_valid_r;
  logic b_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_axi_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_bvalid) begin
      b_error_r <= i_axi_bresp[1];
    end
  end

  assign o_axi_bready = i_rst_n;
  assign response_pop = b_valid_r && !response_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_response_valid <= 1'b0;
    end else begin
      o_response_valid <= response_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (response_pop) begin
      {o_response_header, o_response_context} <= response_rdata;
      o_response_error <= b_error_r;
    end
  end

  logic unused_status;
  assign unused_status = ^{i_axi_bid, i_axi_bresp[0], job_count, response_count, data_full};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ));

  a_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> i_issue_length != '0 && 32'(i_issue_length) <= MAX_BURST_BEATS);

  a_no_4k_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> 32'(i_issue_address[11:0]) + 16 * 32'(i_issue_length) <= 4096);

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> !response_empty);

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ));

  a_response_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> i_axi_bid == '0);

  a_data_never_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_valid_r |-> !data_full);

  a_read_only_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_grant |-> o_read_valid);
`endif

endmodule
