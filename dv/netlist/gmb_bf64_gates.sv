// ============================================================================
// gmb_bf64_gates.sv  Small build ports around its synthesized netlist
// ============================================================================

// The netlist flattens each unpacked array port into one vector, element 0
// in the highest bits, as a packed concatenation of the array would place
// it. Its top module is renamed gmb_bf64_gates before the build, so this
// wrapper takes the name of the RTL top and the testbench top needs no
// change.
module gmb_bf64
  import gmb_pkg::*;
#(
    localparam int NUM_STREAMS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // AFE streams
    input  logic                      i_afe_tvalid[NUM_STREAMS],
    input  logic [AFE_DATA_WIDTH-1:0] i_afe_tdata [NUM_STREAMS],
    output logic                      o_afe_tready[NUM_STREAMS],

    // Trigger
    input logic                      i_trig_valid,
    input logic [TX_INDEX_WIDTH-1:0] i_trig_tx_index,
    input logic                      i_trig_frame_start,

    // AXI4-Lite registers
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [15:0] i_axil_awaddr,
    input  logic [ 2:0] i_axil_awprot,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [15:0] i_axil_araddr,
    input  logic [ 2:0] i_axil_arprot,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    // AXI4 master
    output logic [    AXI_ID_WIDTH-1:0] o_axi_awid,
    output logic [  AXI_ADDR_WIDTH-1:0] o_axi_awaddr,
    output logic [                 7:0] o_axi_awlen,
    output logic [                 2:0] o_axi_awsize,
    output logic [                 1:0] o_axi_awburst,
    output logic                        o_axi_awlock,
    output logic [                 3:0] o_axi_awcache,
    output logic [                 2:0] o_axi_awprot,
    output logic                        o_axi_awvalid,
    input  logic                        i_axi_awready,
    output logic [  AXI_DATA_WIDTH-1:0] o_axi_wdata,
    output logic [AXI_DATA_WIDTH/8-1:0] o_axi_wstrb,
    output logic                        o_axi_wlast,
    output logic                        o_axi_wvalid,
    input  logic                        i_axi_wready,
    input  logic [    AXI_ID_WIDTH-1:0] i_axi_bid,
    input  logic [                 1:0] i_axi_bresp,
    input  logic                        i_axi_bvalid,
    output logic                        o_axi_bready,
    output logic [    AXI_ID_WIDTH-1:0] o_axi_arid,
    output logic [  AXI_ADDR_WIDTH-1:0] o_axi_araddr,
    output logic [                 7:0] o_axi_arlen,
    output logic [                 2:0] o_axi_arsize,
    output logic [                 1:0] o_axi_arburst,
    output logic                        o_axi_arlock,
    output logic [                 3:0] o_axi_arcache,
    output logic [                 2:0] o_axi_arprot,
    output logic                        o_axi_arvalid,
    input  logic                        i_axi_arready,
    input  logic [    AXI_ID_WIDTH-1:0] i_axi_rid,
    input  logic [  AXI_DATA_WIDTH-1:0] i_axi_rdata,
    input  logic [                 1:0] i_axi_rresp,
    input  logic                        i_axi_rlast,
    input  logic                        i_axi_rvalid,
    output logic                        o_axi_rready,

    // Interrupt
    output logic o_irq
);

  // ==========================================================================
  // Array ports
  // ==========================================================================

  logic [               NUM_STREAMS-1:0] afe_tvalid_packed;
  logic [NUM_STREAMS*AFE_DATA_WIDTH-1:0] afe_tdata_packed;
  logic [               NUM_STREAMS-1:0] afe_tready_packed;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    localparam int BIT = NUM_STREAMS - 1 - s;

    assign afe_tvalid_packed[BIT]                               = i_afe_tvalid[s];
    assign afe_tdata_packed[BIT*AFE_DATA_WIDTH+:AFE_DATA_WIDTH] = i_afe_tdata[s];
    assign o_afe_tready[s]                                      = afe_tready_packed[BIT];
  end

  // ==========================================================================
  // Netlist
  // ==========================================================================

  gmb_bf64_gates u_gates (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_afe_tvalid      (afe_tvalid_packed),
      .i_afe_tdata       (afe_tdata_packed),
      .o_afe_tready      (afe_tready_packed),
      .i_trig_valid      (i_trig_valid),
      .i_trig_tx_index   (i_trig_tx_index),
      .i_trig_frame_start(i_trig_frame_start),
      .i_axil_awvalid    (i_axil_awvalid),
      .o_axil_awready    (o_axil_awready),
      .i_axil_awaddr     (i_axil_awaddr),
      .i_axil_awprot     (i_axil_awprot),
      .i_axil_wvalid     (i_axil_wvalid),
      .o_axil_wready     (o_axil_wready),
      .i_axil_wdata      (i_axil_wdata),
      .i_axil_wstrb      (i_axil_wstrb),
      .o_axil_bvalid     (o_axil_bvalid),
      .i_axil_bready     (i_axil_bready),
      .o_axil_bresp      (o_axil_bresp),
      .i_axil_arvalid    (i_axil_arvalid),
      .o_axil_arready    (o_axil_arready),
      .i_axil_araddr     (i_axil_araddr),
      .i_axil_arprot     (i_axil_arprot),
      .o_axil_rvalid     (o_axil_rvalid),
      .i_axil_rready     (i_axil_rready),
      .o_axil_rdata      (o_axil_rdata),
      .o_axil_rresp      (o_axil_rresp),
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
      .o_axi_arid        (o_axi_arid),
      .o_axi_araddr      (o_axi_araddr),
      .o_axi_arlen       (o_axi_arlen),
      .o_axi_arsize      (o_axi_arsize),
      .o_axi_arburst     (o_axi_arburst),
      .o_axi_arlock      (o_axi_arlock),
      .o_axi_arcache     (o_axi_arcache),
      .o_axi_arprot      (o_axi_arprot),
      .o_axi_arvalid     (o_axi_arvalid),
      .i_axi_arready     (i_axi_arready),
      .i_axi_rid         (i_axi_rid),
      .i_axi_rdata       (i_axi_rdata),
      .i_axi_rresp       (i_axi_rresp),
      .i_axi_rlast       (i_axi_rlast),
      .i_axi_rvalid      (i_axi_rvalid),
      .o_axi_rready      (o_axi_rready),
      .o_irq             (o_irq)
  );

endmodule
