// ============================================================================
// gmb_tb_loopback.sv  Stand-in design for testbench self-tests
// ============================================================================

module gmb_tb_loopback #(
    parameter int NUM_STREAMS = 4
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_afe_tvalid      [NUM_STREAMS],
    input  logic [255:0] i_afe_tdata       [NUM_STREAMS],
    output logic         o_afe_tready      [NUM_STREAMS],
    input  logic         i_trig_valid,
    input  logic [ 11:0] i_trig_tx_index,
    input  logic         i_trig_frame_start,
    input  logic         i_axil_awvalid,
    output logic         o_axil_awready,
    input  logic [ 15:0] i_axil_awaddr,
    input  logic [  2:0] i_axil_awprot,
    input  logic         i_axil_wvalid,
    output logic         o_axil_wready,
    input  logic [ 31:0] i_axil_wdata,
    input  logic [  3:0] i_axil_wstrb,
    output logic         o_axil_bvalid,
    input  logic         i_axil_bready,
    output logic [  1:0] o_axil_bresp,
    input  logic         i_axil_arvalid,
    output logic         o_axil_arready,
    input  logic [ 15:0] i_axil_araddr,
    input  logic [  2:0] i_axil_arprot,
    output logic         o_axil_rvalid,
    input  logic         i_axil_rready,
    output logic [ 31:0] o_axil_rdata,
    output logic [  1:0] o_axil_rresp,
    output logic [  3:0] o_axi_awid,
    output logic [ 39:0] o_axi_awaddr,
    output logic [  7:0] o_axi_awlen,
    output logic [  2:0] o_axi_awsize,
    output logic [  1:0] o_axi_awburst,
    output logic         o_axi_awlock,
    output logic [  3:0] o_axi_awcache,
    output logic [  2:0] o_axi_awprot,
    output logic         o_axi_awvalid,
    input  logic         i_axi_awready,
    output logic [127:0] o_axi_wdata,
    output logic [ 15:0] o_axi_wstrb,
    output logic         o_axi_wlast,
    output logic         o_axi_wvalid,
    input  logic         i_axi_wready,
    input  logic [  3:0] i_axi_bid,
    input  logic [  1:0] i_axi_bresp,
    input  logic         i_axi_bvalid,
    output logic         o_axi_bready,
    output logic [  3:0] o_axi_arid,
    output logic [ 39:0] o_axi_araddr,
    output logic [  7:0] o_axi_arlen,
    output logic [  2:0] o_axi_arsize,
    output logic [  1:0] o_axi_arburst,
    output logic         o_axi_arlock,
    output logic [  3:0] o_axi_arcache,
    output logic [  2:0] o_axi_arprot,
    output logic         o_axi_arvalid,
    input  logic         i_axi_arready,
    input  logic [  3:0] i_axi_rid,
    input  logic [127:0] i_axi_rdata,
    input  logic [  1:0] i_axi_rresp,
    input  logic         i_axi_rlast,
    input  logic         i_axi_rvalid,
    output logic         o_axi_rready,
    output logic         o_irq
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [15:0] SCRATCH_END = 16'h0040;
  localparam logic [15:0] BEATS_BASE = 16'h0040;
  localparam logic [15:0] LANE_BASE = 16'h0060;
  localparam logic [15:0] TRIG_COUNT = 16'h0080;
  localparam logic [15:0] TRIG_LAST = 16'h0084;
  localparam logic [15:0] COPY_SOURCE = 16'h0090;
  localparam logic [15:0] COPY_DEST = 16'h0094;
  localparam logic [15:0] COPY_LENGTH = 16'h0098;
  localparam logic [15:0] COPY_START = 16'h009C;
  localparam logic [15:0] COPY_STATUS = 16'h00A0;
  localparam logic [15:0] IRQ_CTRL = 16'h00A4;

  typedef enum logic [2:0] {
    COPY_IDLE,
    COPY_READ_ADDR,
    COPY_READ_DATA,
    COPY_WRITE_ADDR,
    COPY_WRITE_DATA,
    COPY_WRITE_RESP
  } copy_state_t;

  logic        [ 31:0] scratch_r     [         16];
  logic        [ 31:0] beats_r       [NUM_STREAMS];
  logic        [ 31:0] lane_sum_r    [NUM_STREAMS];
  logic        [ 31:0] trig_count_r;
  logic        [ 31:0] trig_last_r;
  logic        [ 39:0] copy_source_r;
  logic        [ 39:0] copy_dest_r;
  logic        [  3:0] copy_length_r;
  logic        [  1:0] copy_bresp_r;
  logic        [  1:0] copy_rresp_r;
  logic                irq_r;
  copy_state_t         copy_state_r;
  logic        [127:0] copy_buffer_r [         16];
  logic        [  3:0] copy_beat_r;

  // ==========================================================================
  // Register port
  // ==========================================================================

  logic                aw_held_r;
  logic                w_held_r;
  logic        [ 15:0] aw_address_r;
  logic        [ 31:0] w_data_r;
  logic                write_fire;
  logic                write_hit;
  logic                read_fire;
  logic        [ 31:0] read_value;
  logic                read_hit;
  logic                copy_start;

  assign o_axil_awready = i_rst_n && !aw_held_r && !o_axil_bvalid;
  assign o_axil_wready = i_rst_n && !w_held_r && !o_axil_bvalid;
  assign o_axil_arready = i_rst_n && !o_axil_rvalid;
  assign write_fire = aw_held_r && w_held_r && !o_axil_bvalid;
  assign read_fire = i_axil_arvalid && o_axil_arready;
  assign write_hit      = aw_address_r < SCRATCH_END || aw_address_r == COPY_SOURCE ||
                          aw_address_r == COPY_DEST || aw_address_r == COPY_LENGTH ||
                          aw_address_r == COPY_START || aw_address_r == IRQ_CTRL;
  assign copy_start     = write_fire && aw_address_r == COPY_START && w_data_r[0] &&
                          copy_state_r == COPY_IDLE;

  always_comb begin
    read_hit   = 1'b1;
    read_value = '0;
    if (i_axil_araddr < SCRATCH_END) begin
      read_value = scratch_r[i_axil_araddr[5:2]];
    end else if (i_axil_araddr >= BEATS_BASE && i_axil_araddr < BEATS_BASE + 16'(4 * NUM_STREAMS)) begin
      read_value = beats_r[int'(i_axil_araddr[4:2])];
    end else if (i_axil_araddr >= LANE_BASE && i_axil_araddr < LANE_BASE + 16'(4 * NUM_STREAMS)) begin
      read_value = lane_sum_r[int'(i_axil_araddr[4:2])];
    end else begin
      case (i_axil_araddr)
        TRIG_COUNT:  read_value = trig_count_r;
        TRIG_LAST:   read_value = trig_last_r;
        COPY_SOURCE: read_value = copy_source_r[31:0];
        COPY_DEST:   read_value = copy_dest_r[31:0];
        COPY_LENGTH: read_value = 32'(copy_length_r);
        COPY_STATUS: read_value = {27'd0, copy_rresp_r, copy_bresp_r, copy_state_r != COPY_IDLE};
        IRQ_CTRL:    read_value = 32'(irq_r);
        default:     read_hit = 1'b0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r     <= 1'b0;
      w_held_r      <= 1'b0;
      aw_address_r  <= '0;
      w_data_r      <= '0;
      o_axil_bvalid <= 1'b0;
      o_axil_bresp  <= '0;
      o_axil_rvalid <= 1'b0;
      o_axil_rdata  <= '0;
      o_axil_rresp  <= '0;
      for (int i = 0; i < 16; i++) scratch_r[i] <= '0;
      copy_source_r <= '0;
      copy_dest_r   <= '0;
      copy_length_r <= '0;
      irq_r         <= 1'b0;
    end else begin
      if (i_axil_awvalid && o_axil_awready) begin
        aw_held_r    <= 1'b1;
        aw_address_r <= i_axil_awaddr;
      end
      if (i_axil_wvalid && o_axil_wready) begin
        w_held_r <= 1'b1;
        w_data_r <= i_axil_wdata;
      end
      if (write_fire) begin
        aw_held_r     <= 1'b0;
        w_held_r      <= 1'b0;
        o_axil_bvalid <= 1'b1;
        o_axil_bresp  <= write_hit ? 2'b00 : 2'b10;
        if (aw_address_r < SCRATCH_END) scratch_r[aw_address_r[5:2]] <= w_data_r;
        case (aw_address_r)
          COPY_SOURCE: copy_source_r <= 40'(w_data_r);
          COPY_DEST:   copy_dest_r <= 40'(w_data_r);
          COPY_LENGTH: copy_length_r <= w_data_r[3:0];
          IRQ_CTRL:    irq_r <= w_data_r[0];
          default:     ;
        endcase
      end
      if (o_axil_bvalid && i_axil_bready) o_axil_bvalid <= 1'b0;
      if (read_fire) begin
        o_axil_rvalid <= 1'b1;
        o_axil_rdata  <= read_value;
        o_axil_rresp  <= read_hit ? 2'b00 : 2'b10;
      end else if (o_axil_rvalid && i_axil_rready) begin
        o_axil_rvalid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Streams and trigger
  // ==========================================================================

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    assign o_afe_tready[s] = i_rst_n;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beats_r[s]    <= '0;
        lane_sum_r[s] <= '0;
      end else if (i_afe_tvalid[s]) begin
        beats_r[s]    <= beats_r[s] + 1'b1;
        lane_sum_r[s] <= lane_sum_r[s] + 32'(signed'(i_afe_tdata[s][13:0]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_count_r <= '0;
      trig_last_r  <= '0;
    end else if (i_trig_valid) begin
      trig_count_r <= trig_count_r + 1'b1;
      trig_last_r  <= {19'd0, i_trig_frame_start, i_trig_tx_index};
    end
  end

  assign o_irq = irq_r;

  // ==========================================================================
  // Copy engine
  // ==========================================================================

  assign o_axi_awid    = '0;
  assign o_axi_awaddr  = copy_dest_r;
  assign o_axi_awlen   = 8'(copy_length_r);
  assign o_axi_awsize  = 3'd4;
  assign o_axi_awburst = 2'b01;
  assign o_axi_awlock  = 1'b0;
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot  = '0;
  assign o_axi_awvalid = copy_state_r == COPY_WRITE_ADDR;
  assign o_axi_wdata   = copy_buffer_r[copy_beat_r];
  assign o_axi_wstrb   = '1;
  assign o_axi_wlast   = copy_beat_r == copy_length_r;
  assign o_axi_wvalid  = copy_state_r == COPY_WRITE_DATA;
  assign o_axi_bready  = i_rst_n;
  assign o_axi_arid    = 4'd1;
  assign o_axi_araddr  = copy_source_r;
  assign o_axi_arlen   = 8'(copy_length_r);
  assign o_axi_arsize  = 3'd4;
  assign o_axi_arburst = 2'b01;
  assign o_axi_arlock  = 1'b0;
  assign o_axi_arcache = 4'b0011;
  assign o_axi_arprot  = '0;
  assign o_axi_arvalid = copy_state_r == COPY_READ_ADDR;
  assign o_axi_rready  = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_state_r <= COPY_IDLE;
      copy_beat_r  <= '0;
      copy_bresp_r <= '0;
      copy_rresp_r <= '0;
    end else begin
      case (copy_state_r)
        COPY_IDLE: begin
          if (copy_start) begin
            copy_state_r <= COPY_READ_ADDR;
            copy_rresp_r <= '0;
          end
        end
        COPY_READ_ADDR: begin
          copy_beat_r <= '0;
          if (i_axi_arready) copy_state_r <= COPY_READ_DATA;
        end
        COPY_READ_DATA: begin
          if (i_axi_rvalid) begin
            copy_buffer_r[copy_beat_r] <= i_axi_rdata;
            copy_beat_r <= copy_beat_r + 1'b1;
            if (i_axi_rresp != 2'b00) copy_rresp_r <= i_axi_rresp;
            if (i_axi_rlast) copy_state_r <= COPY_WRITE_ADDR;
          end
        end
        COPY_WRITE_ADDR: begin
          copy_beat_r <= '0;
          if (i_axi_awready) copy_state_r <= COPY_WRITE_DATA;
        end
        COPY_WRITE_DATA: begin
          if (i_axi_wready) begin
            copy_beat_r <= copy_beat_r + 1'b1;
            if (o_axi_wlast) copy_state_r <= COPY_WRITE_RESP;
          end
        end
        default: begin
          if (i_axi_bvalid) begin
            copy_bresp_r <= i_axi_bresp;
            copy_state_r <= COPY_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Probed RAM
  // ==========================================================================

  logic [3:0] probe_address_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) probe_address_r <= '0;
    else if (write_fire) probe_address_r <= probe_address_r + 1'b1;
  end

  gmb_ram_1rw #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_probe_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_fire),
      .i_we   (1'b1),
      .i_addr (probe_address_r),
      .i_wdata(8'(aw_address_r)),
      .o_rdata()
  );

endmodule
