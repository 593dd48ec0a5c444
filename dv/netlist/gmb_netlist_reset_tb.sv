// ============================================================================
// gmb_netlist_reset_tb.sv  Control outputs known after reset, from X
// ============================================================================

module gmb_netlist_reset_tb
  import gmb_pkg::*;
#(
    parameter int RESET_CYCLES = 16
);

  localparam int NUM_STREAMS = 4;
  localparam int CLOCK_HALF_PS = 1389;
  localparam int CHECK_CYCLES = 200;

  // Handshakes, stream readies and the interrupt
  localparam int NUM_CONTROL = NUM_STREAMS + 11;

  // Address, write data and register read fields
  localparam int ADDRESS_WIDTH = AXI_ID_WIDTH + AXI_ADDR_WIDTH + 21;
  localparam int WRITE_WIDTH = AXI_DATA_WIDTH + AXI_DATA_WIDTH / 8 + 1;
  localparam int REGISTER_WIDTH = 36;
  localparam int PAYLOAD_WIDTH = 2 * ADDRESS_WIDTH + WRITE_WIDTH + REGISTER_WIDTH;

  logic                        clk;
  logic                        rst_n;

  // ==========================================================================
  // Design ports
  // ==========================================================================

  logic                        afe_tvalid   [NUM_STREAMS];
  logic [  AFE_DATA_WIDTH-1:0] afe_tdata    [NUM_STREAMS];
  logic                        afe_tready   [NUM_STREAMS];

  logic                        axil_awready;
  logic                        axil_wready;
  logic                        axil_bvalid;
  logic [                 1:0] axil_bresp;
  logic                        axil_arready;
  logic                        axil_rvalid;
  logic [                31:0] axil_rdata;
  logic [                 1:0] axil_rresp;

  logic [    AXI_ID_WIDTH-1:0] axi_awid;
  logic [  AXI_ADDR_WIDTH-1:0] axi_awaddr;
  logic [                 7:0] axi_awlen;
  logic [                 2:0] axi_awsize;
  logic [                 1:0] axi_awburst;
  logic                        axi_awlock;
  logic [                 3:0] axi_awcache;
  logic [                 2:0] axi_awprot;
  logic                        axi_awvalid;
  logic [  AXI_DATA_WIDTH-1:0] axi_wdata;
  logic [AXI_DATA_WIDTH/8-1:0] axi_wstrb;
  logic                        axi_wlast;
  logic                        axi_wvalid;
  logic                        axi_bready;
  logic [    AXI_ID_WIDTH-1:0] axi_arid;
  logic [  AXI_ADDR_WIDTH-1:0] axi_araddr;
  logic [                 7:0] axi_arlen;
  logic [                 2:0] axi_arsize;
  logic [                 1:0] axi_arburst;
  logic                        axi_arlock;
  logic [                 3:0] axi_arcache;
  logic [                 2:0] axi_arprot;
  logic                        axi_arvalid;
  logic                        axi_rready;

  logic                        irq;

  // Idle inputs: no stream, trigger or register access, and a memory that
  // is ready but returns nothing
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      afe_tvalid[s] = 1'b0;
      afe_tdata[s]  = '0;
    end
  end

  gmb_bf64 u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_afe_tvalid      (afe_tvalid),
      .i_afe_tdata       (afe_tdata),
      .o_afe_tready      (afe_tready),
      .i_trig_valid      (1'b0),
      .i_trig_tx_index   ('0),
      .i_trig_frame_start(1'b0),
      .i_axil_awvalid    (1'b0),
      .o_axil_awready    (axil_awready),
      .i_axil_awaddr     ('0),
      .i_axil_awprot     ('0),
      .i_axil_wvalid     (1'b0),
      .o_axil_wready     (axil_wready),
      .i_axil_wdata      ('0),
      .i_axil_wstrb      ('0),
      .o_axil_bvalid     (axil_bvalid),
      .i_axil_bready     (1'b1),
      .o_axil_bresp      (axil_bresp),
      .i_axil_arvalid    (1'b0),
      .o_axil_arready    (axil_arready),
      .i_axil_araddr     ('0),
      .i_axil_arprot     ('0),
      .o_axil_rvalid     (axil_rvalid),
      .i_axil_rready     (1'b1),
      .o_axil_rdata      (axil_rdata),
      .o_axil_rresp      (axil_rresp),
      .o_axi_awid        (axi_awid),
      .o_axi_awaddr      (axi_awaddr),
      .o_axi_awlen       (axi_awlen),
      .o_axi_awsize      (axi_awsize),
      .o_axi_awburst     (axi_awburst),
      .o_axi_awlock      (axi_awlock),
      .o_axi_awcache     (axi_awcache),
      .o_axi_awprot      (axi_awprot),
      .o_axi_awvalid     (axi_awvalid),
      .i_axi_awready     (1'b1),
      .o_axi_wdata       (axi_wdata),
      .o_axi_wstrb       (axi_wstrb),
      .o_axi_wlast       (axi_wlast),
      .o_axi_wvalid      (axi_wvalid),
      .i_axi_wready      (1'b1),
      .i_axi_bid         ('0),
      .i_axi_bresp       ('0),
      .i_axi_bvalid      (1'b0),
      .o_axi_bready      (axi_bready),
      .o_axi_arid        (axi_arid),
      .o_axi_araddr      (axi_araddr),
      .o_axi_arlen       (axi_arlen),
      .o_axi_arsize      (axi_arsize),
      .o_axi_arburst     (axi_arburst),
      .o_axi_arlock      (axi_arlock),
      .o_axi_arcache     (axi_arcache),
      .o_axi_arprot      (axi_arprot),
      .o_axi_arvalid     (axi_arvalid),
      .i_axi_arready     (1'b1),
      .i_axi_rid         ('0),
      .i_axi_rdata       ('0),
      .i_axi_rresp       ('0),
      .i_axi_rlast       (1'b0),
      .i_axi_rvalid      (1'b0),
      .o_axi_rready      (axi_rready),
      .o_irq             (irq)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  logic  [NUM_CONTROL-1:0] control;
  string                   control_names[NUM_CONTROL];

  assign control = {
    afe_tready[3],
    afe_tready[2],
    afe_tready[1],
    afe_tready[0],
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    irq
  };

  // Payload outputs, which their valid qualifies, are counted but not
  // checked
  logic [PAYLOAD_WIDTH-1:0] payload;

  assign payload = {
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awlock,
    axi_awcache,
    axi_awprot,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arprot,
    axil_bresp,
    axil_rdata,
    axil_rresp
  };

  initial begin
    control_names = '{
        "o_irq",
        "o_axi_rready",
        "o_axi_arvalid",
        "o_axi_bready",
        "o_axi_wvalid",
        "o_axi_awvalid",
        "o_axil_rvalid",
        "o_axil_arready",
        "o_axil_bvalid",
        "o_axil_wready",
        "o_axil_awready",
        "o_afe_tready[0]",
        "o_afe_tready[1]",
        "o_afe_tready[2]",
        "o_afe_tready[3]"
    };
  end

  // ==========================================================================
  // Clock, reset and checks
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PS * 1ps) clk = ~clk;
  end

  int unsigned checked_cycles;
  int unsigned failed_cycles;

  // Values are sampled at the falling edge, half a period after the rising
  // edge that set them
  initial begin
    int unsigned payload_unknown;

    rst_n           = 1'b0;
    checked_cycles  = 0;
    failed_cycles   = 0;
    payload_unknown = 0;
    if (RESET_CYCLES < 1) begin
      $fatal(1, "netlist-reset: RESET_CYCLES is %0d, at least 1 is needed", RESET_CYCLES);
    end
    #(CLOCK_HALF_PS / 2 * 1ps);
    $display("netlist-reset: %0d of %0d control outputs unknown before the first clock edge",
             count_unknown(control), NUM_CONTROL);

    // Reset over RESET_CYCLES rising edges
    if (RESET_CYCLES == 1) begin
      // A single-edge reset is released a quarter period after its edge, as
      // a reset synchronizer releases it, so the falling edge that follows is
      // already checked.
      @(posedge clk);
      #(CLOCK_HALF_PS / 2 * 1ps);
      rst_n = 1'b1;
    end else begin
      for (int cycle = 1; cycle <= RESET_CYCLES; cycle++) begin
        @(negedge clk);
        if (cycle == 2) begin
          $display("netlist-reset: %0d of %0d control outputs not 0 in the second reset cycle: %s",
                   count_high(control), NUM_CONTROL, high_names(control));
        end
      end
      $display("netlist-reset: %0d of %0d control outputs unknown in the last reset cycle",
               count_unknown(control), NUM_CONTROL);
      rst_n = 1'b1;
    end

    // Every falling edge after release
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      checked_cycles++;
      if ($isunknown(control)) begin
        failed_cycles++;
        for (int b = 0; b < NUM_CONTROL; b++) begin
          if ($isunknown(control[b])) begin
            $error("netlist-reset: %s is %b in cycle %0d after reset", control_names[b],
                   control[b], checked_cycles);
          end
        end
      end
      payload_unknown = count_unknown(payload);
    end

    $display("netlist-reset: %0d payload bits of %0d unknown in the last cycle", payload_unknown,
             PAYLOAD_WIDTH);
    if (checked_cycles != CHECK_CYCLES) begin
      $error("netlist-reset: %0d cycles checked, expected %0d", checked_cycles, CHECK_CYCLES);
    end else if (failed_cycles != 0) begin
      $error("netlist-reset: control outputs unknown in %0d of %0d cycles after %0d reset %s",
             failed_cycles, checked_cycles, RESET_CYCLES, RESET_CYCLES == 1 ? "cycle" : "cycles");
    end else begin
      $display("netlist-reset: %0d control outputs known in all %0d cycles after %0d reset %s",
               NUM_CONTROL, checked_cycles, RESET_CYCLES, RESET_CYCLES == 1 ? "cycle" : "cycles");
    end
    $finish;
  end

  function automatic int unsigned count_high(input logic [NUM_CONTROL-1:0] value);
    int unsigned count = 0;
    for (int b = 0; b < NUM_CONTROL; b++) begin
      count += (value[b] !== 1'b0);
    end
    return count;
  endfunction

  function automatic string high_names(input logic [NUM_CONTROL-1:0] value);
    string names = "";
    for (int b = 0; b < NUM_CONTROL; b++) begin
      if (value[b] !== 1'b0) begin
        names = {names, " ", control_names[b], "=", $sformatf("%b", value[b])};
      end
    end
    return names;
  endfunction

  function automatic int unsigned count_unknown(input logic [PAYLOAD_WIDTH-1:0] value);
    int unsigned count = 0;
    for (int b = 0; b < $bits(value); b++) begin
      count += $isunknown(value[b]);
    end
    return count;
  endfunction

endmodule
