// ============================================================================
// gmb_ram_1rw.sv  Single-port RAM wrapper
// ============================================================================

module gmb_ram_1rw #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 128
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;

  // Macro selection
  localparam int KIND_FLOPS = 0;
  localparam int KIND_RAM_256X128 = 1;
  localparam int KIND_RAM7_2048X39 = 2;
  localparam int KIND_NONE = 3;

  localparam int KIND =
      (DEPTH * WIDTH <= FLOP_MAX_BITS) ? KIND_FLOPS :
      (DEPTH <= 256 && WIDTH <= 128) ? KIND_RAM_256X128 :
      (DEPTH > 256 && DEPTH <= 4096 && WIDTH <= 5 * 39) ? KIND_RAM7_2048X39 :
      KIND_NONE;

  localparam int MACRO_DEPTH = (KIND == KIND_RAM7_2048X39) ? 2048 : 256;
  localparam int MACRO_WIDTH = (KIND == KIND_RAM7_2048X39) ? 39 : 128;
  localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int TILE_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int SHARED_ADDR_WIDTH =
      (ADDR_WIDTH < MACRO_ADDR_WIDTH) ? ADDR_WIDTH : MACRO_ADDR_WIDTH;
  localparam int GATES = (KIND == KIND_FLOPS) ? 1 : ROWS;

  // Memory clocks, one per macro row or flop array
  logic [GATES-1:0] access;
  logic [GATES-1:0] ram_clk;

  for (genvar g = 0; g < GATES; g++) begin : g_gate
    gmb_clock_gate u_gate (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (access[g]),
        .o_gclk (ram_clk[g])
    );
  end

  if (KIND == KIND_FLOPS) begin : g_flops

    // Flop array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    assign access = i_en;

    // The enables stay, because the gates are open in reset
    always_ff @(posedge ram_clk[0]) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge ram_clk[0]) begin
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else if (KIND == KIND_RAM_256X128 || KIND == KIND_RAM7_2048X39) begin : g_macro

    // Tile array
    logic [      TILE_WIDTH-1:0] wdata_padded;
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [      TILE_WIDTH-1:0] tile_rdata   [ROWS];
    logic [            ROWS-1:0] row_select;

    // Spare data and address bits tied to 0
    always_comb begin
      wdata_padded = '0;
      wdata_padded[WIDTH-1:0] = i_wdata;
      macro_addr = '0;
      macro_addr[SHARED_ADDR_WIDTH-1:0] = i_addr[SHARED_ADDR_WIDTH-1:0];
    end

    if (ROWS > 1) begin : g_rows
      logic [ROW_WIDTH-1:0] row;
      logic [ROW_WIDTH-1:0] read_row_r;

      assign row = ROW_WIDTH'(i_addr >> MACRO_ADDR_WIDTH);

      // The macros hold rd_out between reads, so only the row mux
      // needs to remember which row was read last.
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          read_row_r <= row;
        end
      end

      for (genvar r = 0; r < ROWS; r++) begin : g_select
        assign row_select[r] = (row == ROW_WIDTH'(r));
      end

      assign o_rdata = tile_rdata[read_row_r][WIDTH-1:0];
    end else begin : g_single_row
      assign row_select = 1'b1;
      assign o_rdata = tile_rdata[0][WIDTH-1:0];
    end

    assign access = {ROWS{i_en}} & row_select;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (KIND == KIND_RAM_256X128) begin : g_ram_256x128
          fakeram_256x128 u_macro (
              .clk    (ram_clk[r]),
              .ce_in  (access[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_ram7_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (ram_clk[r]),
              .ce_in  (access[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

  end else begin : g_unsupported
    $error("gmb_ram_1rw: no flop or macro mapping for %0d x %0d", DEPTH, WIDTH);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The RAM itself has no reset. Besides opening the memory clocks, i_rst_n
  // only disables the checks, because the enable and address come from
  // logic that is random until reset.
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_en, i_we}));

  if (DEPTH < 2 ** ADDR_WIDTH) begin : g_range_check
    a_addr_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> i_addr < ADDR_WIDTH'(DEPTH));
  end

  // A toggle on each memory clock is compared on the core clock with the
  // access of the cycle before, so that no clock is sampled as data. The
  // gates are open in reset, so a cycle in reset is not compared.
  logic [GATES-1:0] clock_toggle;
  logic [GATES-1:0] clock_toggle_seen_r;
  logic [GATES-1:0] access_r;

  for (genvar g = 0; g < GATES; g++) begin : g_clock_check
    logic toggle_r;

    always_ff @(posedge ram_clk[g]) begin
      if (!i_rst_n) begin
        toggle_r <= 1'b0;
      end else begin
        toggle_r <= !toggle_r;
      end
    end

    assign clock_toggle[g] = toggle_r;
  end

  always_ff @(posedge i_clk) begin
    clock_toggle_seen_r <= clock_toggle;
    access_r            <= access;
  end

  // The check starts at the third core edge, because the registers above
  // are random before the first edge and the gate may not have latched in
  // the partial cycle before it. These two flops alone start from a value.
  logic started_r;
  logic released_r;

  initial begin
    started_r  = 1'b0;
    released_r = 1'b0;
  end

  always @(posedge i_clk) begin
    started_r  <= 1'b1;
    released_r <= started_r && i_rst_n;
  end

  a_clock_only_with_access :
  assert property (@(posedge i_clk)
      released_r |-> !$isunknown(access_r) && (clock_toggle ^ clock_toggle_seen_r) == access_r);
`endif

endmodule
