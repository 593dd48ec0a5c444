// ============================================================================
// tb_common.sv  Harness for the shared wrappers
// ============================================================================

module tb_common (
    input  logic         clk,
    input  logic         rst_n,
    // Flop RAM, 12 x 8
    input  logic         flop_ram_en,
    input  logic         flop_ram_we,
    input  logic [  3:0] flop_ram_addr,
    input  logic [  7:0] flop_ram_wdata,
    output logic [  7:0] flop_ram_rdata,
    // Single macro, 176 x 112
    input  logic         macro_ram_en,
    input  logic         macro_ram_we,
    input  logic [  7:0] macro_ram_addr,
    input  logic [111:0] macro_ram_wdata,
    output logic [111:0] macro_ram_rdata,
    // Single 2048 x 39 macro, 325 x 17
    input  logic         table_ram_en,
    input  logic         table_ram_we,
    input  logic [  8:0] table_ram_addr,
    input  logic [ 16:0] table_ram_wdata,
    output logic [ 16:0] table_ram_rdata,
    // Macro tile, 4096 x 192
    input  logic         tiled_ram_en,
    input  logic         tiled_ram_we,
    input  logic [ 11:0] tiled_ram_addr,
    input  logic [191:0] tiled_ram_wdata,
    output logic [191:0] tiled_ram_rdata,
    // FIFO, 5 x 8
    input  logic         fifo_clear,
    input  logic         fifo_push,
    input  logic [  7:0] fifo_wdata,
    input  logic         fifo_pop,
    output logic [  7:0] fifo_rdata,
    output logic         fifo_full,
    output logic         fifo_empty,
    output logic [  2:0] fifo_count,
    // Clock gate
    input  logic         gate_en,
    output logic [  7:0] free_count,
    output logic [  7:0] gated_count,
    output logic [  7:0] gated_sample,
    // Memory clock edges
    output logic [  7:0] flop_ram_edges,
    output logic [  7:0] macro_ram_edges,
    output logic [  7:0] table_ram_edges,
    output logic [  7:0] tiled_ram_low_edges,
    output logic [  7:0] tiled_ram_high_edges
);

  // Reset held from time 0
  // The simulator can evaluate a clock edge at time 0 from its random start
  // state, before the testbench drives rst_n. Reset is therefore forced until
  // the first edge of clk, so no flop or assertion sees that edge out of reset.
  logic clk_seen = 1'b0;
  logic rst_held_n;

  always @(posedge clk) clk_seen <= 1'b1;

  assign rst_held_n = rst_n && clk_seen;

  gmb_ram_1rw #(
      .DEPTH(12),
      .WIDTH(8)
  ) u_flop_ram (
      .i_clk  (clk),
      .i_rst_n(rst_held_n),
      .i_en   (flop_ram_en),
      .i_we   (flop_ram_we),
      .i_addr (flop_ram_addr),
      .i_wdata(flop_ram_wdata),
      .o_rdata(flop_ram_rdata)
  );

  gmb_ram_1rw #(
      .DEPTH(176),
      .WIDTH(112)
  ) u_macro_ram (
      .i_clk  (clk),
      .i_rst_n(rst_held_n),
      .i_en   (macro_ram_en),
      .i_we   (macro_ram_we),
      .i_addr (macro_ram_addr),
      .i_wdata(macro_ram_wdata),
      .o_rdata(macro_ram_rdata)
  );

  gmb_ram_1rw #(
      .DEPTH(325),
      .WIDTH(17)
  ) u_table_ram (
      .i_clk  (clk),
      .i_rst_n(rst_held_n),
      .i_en   (table_ram_en),
      .i_we   (table_ram_we),
      .i_addr (table_ram_addr),
      .i_wdata(table_ram_wdata),
      .o_rdata(table_ram_rdata)
  );

  gmb_ram_1rw #(
      .DEPTH(4096),
      .WIDTH(192)
  ) u_tiled_ram (
      .i_clk  (clk),
      .i_rst_n(rst_held_n),
      .i_en   (tiled_ram_en),
      .i_we   (tiled_ram_we),
      .i_addr (tiled_ram_addr),
      .i_wdata(tiled_ram_wdata),
      .o_rdata(tiled_ram_rdata)
  );

  gmb_sync_fifo #(
      .DEPTH(5),
      .WIDTH(8)
  ) u_fifo (
      .i_clk  (clk),
      .i_rst_n(rst_held_n),
      .i_clear(fifo_clear),
      .i_push (fifo_push),
      .i_wdata(fifo_wdata),
      .i_pop  (fifo_pop),
      .o_rdata(fifo_rdata),
      .o_full (fifo_full),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  // Gated counter beside a free-running one
  logic gated_clk;

  gmb_clock_gate u_clock_gate (
      .i_clk  (clk),
      .i_rst_n(rst_held_n),
      .i_en   (gate_en),
      .o_gclk (gated_clk)
  );

  always_ff @(posedge clk) begin
    if (!rst_held_n) begin
      free_count <= '0;
    end else begin
      free_count <= free_count + 1'b1;
    end
  end

  // The sample must see the free counter's value from before the shared
  // edge, or the gated clock races its own source.
  always_ff @(posedge gated_clk) begin
    if (!rst_held_n) begin
      gated_count  <= '0;
      gated_sample <= '0;
    end else begin
      gated_count  <= gated_count + 1'b1;
      gated_sample <= free_count;
    end
  end

  // ==========================================================================
  // Memory clock edges
  // ==========================================================================

  // The counters have no reset, because the gates are open in reset and
  // the test counts those edges too.
  initial begin
    flop_ram_edges       = '0;
    macro_ram_edges      = '0;
    table_ram_edges      = '0;
    tiled_ram_low_edges  = '0;
    tiled_ram_high_edges = '0;
  end

  always @(posedge u_flop_ram.ram_clk[0]) flop_ram_edges <= flop_ram_edges + 1'b1;
  always @(posedge u_macro_ram.ram_clk[0]) macro_ram_edges <= macro_ram_edges + 1'b1;
  always @(posedge u_table_ram.ram_clk[0]) table_ram_edges <= table_ram_edges + 1'b1;
  always @(posedge u_tiled_ram.ram_clk[0]) tiled_ram_low_edges <= tiled_ram_low_edges + 1'b1;
  always @(posedge u_tiled_ram.ram_clk[1]) tiled_ram_high_edges <= tiled_ram_high_edges + 1'b1;

endmodule
