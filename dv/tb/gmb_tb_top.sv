// ============================================================================
// gmb_tb_top.sv  Testbench top with cocotbext-axi port names
// ============================================================================

module gmb_tb_top (
    input logic clk,
    input logic rst_n,

    // AFE streams, the large build uses all eight
    input  logic         afe0_tvalid,
    input  logic [255:0] afe0_tdata,
    output logic         afe0_tready,
    input  logic         afe1_tvalid,
    input  logic [255:0] afe1_tdata,
    output logic         afe1_tready,
    input  logic         afe2_tvalid,
    input  logic [255:0] afe2_tdata,
    output logic         afe2_tready,
    input  logic         afe3_tvalid,
    input  logic [255:0] afe3_tdata,
    output logic         afe3_tready,
    input  logic         afe4_tvalid,
    input  logic [255:0] afe4_tdata,
    output logic         afe4_tready,
    input  logic         afe5_tvalid,
    input  logic [255:0] afe5_tdata,
    output logic         afe5_tready,
    input  logic         afe6_tvalid,
    input  logic [255:0] afe6_tdata,
    output logic         afe6_tready,
    input  logic         afe7_tvalid,
    input  logic [255:0] afe7_tdata,
    output logic         afe7_tready,

    // Trigger
    input logic        trig_valid,
    input logic [11:0] trig_tx_index,
    input logic        trig_frame_start,

    // Register port
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    // Memory master
    output logic [  3:0] m_axi_awid,
    output logic [ 39:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_awlock,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    output logic [  3:0] m_axi_arid,
    output logic [ 39:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arlock,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [  3:0] m_axi_rid,
    input  logic [127:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,

    output logic irq,

    // Testbench counters
    output logic [63:0] ram_accesses,
    output logic [63:0] ram_clock_faults
);

  // ==========================================================================
  // Build selection
  // ==========================================================================

`ifdef GMB_TB_LOOPBACK
  `define GMB_TB_DUT gmb_tb_loopback
`elsif GMB_TB_LARGE
  `define GMB_TB_DUT gmb_bf128
`else
  `define GMB_TB_DUT gmb_bf64
`endif

`ifdef GMB_TB_LARGE
  localparam int NUM_STREAMS = 8;
`else
  localparam int NUM_STREAMS = 4;
`endif
  localparam int MAX_STREAMS = 8;

  logic         all_tvalid[MAX_STREAMS];
  logic [255:0] all_tdata [MAX_STREAMS];
  logic         all_tready[MAX_STREAMS];

  logic         afe_tvalid[NUM_STREAMS];
  logic [255:0] afe_tdata [NUM_STREAMS];
  logic         afe_tready[NUM_STREAMS];

  assign all_tvalid = '{
          afe0_tvalid,
          afe1_tvalid,
          afe2_tvalid,
          afe3_tvalid,
          afe4_tvalid,
          afe5_tvalid,
          afe6_tvalid,
          afe7_tvalid
      };
  assign all_tdata = '{
          afe0_tdata,
          afe1_tdata,
          afe2_tdata,
          afe3_tdata,
          afe4_tdata,
          afe5_tdata,
          afe6_tdata,
          afe7_tdata
      };

  for (genvar s = 0; s < MAX_STREAMS; s++) begin : g_stream
    if (s < NUM_STREAMS) begin : g_used
      assign afe_tvalid[s] = all_tvalid[s];
      assign afe_tdata[s]  = all_tdata[s];
      assign all_tready[s] = afe_tready[s];
    end else begin : g_unused
      assign all_tready[s] = 1'b0;
    end
  end

  assign afe0_tready = all_tready[0];
  assign afe1_tready = all_tready[1];
  assign afe2_tready = all_tready[2];
  assign afe3_tready = all_tready[3];
  assign afe4_tready = all_tready[4];
  assign afe5_tready = all_tready[5];
  assign afe6_tready = all_tready[6];
  assign afe7_tready = all_tready[7];

  // ==========================================================================
  // Reset held from time 0
  // ==========================================================================

  // The simulator can evaluate a clock edge at time 0 from its random start
  // state, before the testbench drives rst_n. Reset is therefore forced until
  // the first edge of clk, so no flop or assertion sees that edge out of reset.
  logic clk_seen = 1'b0;
  logic rst_held_n;

  always @(posedge clk) clk_seen <= 1'b1;

  assign rst_held_n = rst_n && clk_seen;

  // ==========================================================================
  // Design
  // ==========================================================================

  `GMB_TB_DUT u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_held_n),
      .i_afe_tvalid      (afe_tvalid),
      .i_afe_tdata       (afe_tdata),
      .o_afe_tready      (afe_tready),
      .i_trig_valid      (trig_valid),
      .i_trig_tx_index   (trig_tx_index),
      .i_trig_frame_start(trig_frame_start),
      .i_axil_awvalid    (s_axil_awvalid),
      .o_axil_awready    (s_axil_awready),
      .i_axil_awaddr     (s_axil_awaddr),
      .i_axil_awprot     (s_axil_awprot),
      .i_axil_wvalid     (s_axil_wvalid),
      .o_axil_wready     (s_axil_wready),
      .i_axil_wdata      (s_axil_wdata),
      .i_axil_wstrb      (s_axil_wstrb),
      .o_axil_bvalid     (s_axil_bvalid),
      .i_axil_bready     (s_axil_bready),
      .o_axil_bresp      (s_axil_bresp),
      .i_axil_arvalid    (s_axil_arvalid),
      .o_axil_arready    (s_axil_arready),
      .i_axil_araddr     (s_axil_araddr),
      .i_axil_arprot     (s_axil_arprot),
      .o_axil_rvalid     (s_axil_rvalid),
      .i_axil_rready     (s_axil_rready),
      .o_axil_rdata      (s_axil_rdata),
      .o_axil_rresp      (s_axil_rresp),
      .o_axi_awid        (m_axi_awid),
      .o_axi_awaddr      (m_axi_awaddr),
      .o_axi_awlen       (m_axi_awlen),
      .o_axi_awsize      (m_axi_awsize),
      .o_axi_awburst     (m_axi_awburst),
      .o_axi_awlock      (m_axi_awlock),
      .o_axi_awcache     (m_axi_awcache),
      .o_axi_awprot      (m_axi_awprot),
      .o_axi_awvalid     (m_axi_awvalid),
      .i_axi_awready     (m_axi_awready),
      .o_axi_wdata       (m_axi_wdata),
      .o_axi_wstrb       (m_axi_wstrb),
      .o_axi_wlast       (m_axi_wlast),
      .o_axi_wvalid      (m_axi_wvalid),
      .i_axi_wready      (m_axi_wready),
      .i_axi_bid         (m_axi_bid),
      .i_axi_bresp       (m_axi_bresp),
      .i_axi_bvalid      (m_axi_bvalid),
      .o_axi_bready      (m_axi_bready),
      .o_axi_arid        (m_axi_arid),
      .o_axi_araddr      (m_axi_araddr),
      .o_axi_arlen       (m_axi_arlen),
      .o_axi_arsize      (m_axi_arsize),
      .o_axi_arburst     (m_axi_arburst),
      .o_axi_arlock      (m_axi_arlock),
      .o_axi_arcache     (m_axi_arcache),
      .o_axi_arprot      (m_axi_arprot),
      .o_axi_arvalid     (m_axi_arvalid),
      .i_axi_arready     (m_axi_arready),
      .i_axi_rid         (m_axi_rid),
      .i_axi_rdata       (m_axi_rdata),
      .i_axi_rresp       (m_axi_rresp),
      .i_axi_rlast       (m_axi_rlast),
      .i_axi_rvalid      (m_axi_rvalid),
      .o_axi_rready      (m_axi_rready),
      .o_irq             (irq)
  );

  // ==========================================================================
  // Held handover stop
  // ==========================================================================

  // A test sets bit k to hold the handover stop of slice k at its cascade
  // node, a stop from the cascade beyond specified operation. The node, the
  // slice and the power controller all see the forced stop.
`ifndef GMB_TB_LOOPBACK
  localparam int NUM_SLICES = 2 * NUM_STREAMS;

  bit [NUM_SLICES-1:0] hold_handover_stop = '0;

  // The synthesized netlist keeps no node to force, so its runs leave the
  // stops free.
`ifndef GMB_TB_NETLIST
  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_hold
    always @(hold_handover_stop[k]) begin
      if (hold_handover_stop[k]) begin
        force u_dut.u_top.g_slice[k].u_cascade_node.o_acc_stop = 1'b1;
      end else begin
        release u_dut.u_top.g_slice[k].u_cascade_node.o_acc_stop;
      end
    end
  end
`endif
`endif

  // ==========================================================================
  // SRAM probes
  // ==========================================================================

  assign ram_accesses     = gmb_tb_pkg::ram_accesses;
  assign ram_clock_faults = gmb_tb_pkg::ram_clock_faults;

endmodule
