// ============================================================================
// gmb_tb_ram_probe.sv  SRAM access and memory clock probe
// ============================================================================

module gmb_tb_ram_probe #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 128,
    parameter int ROW_WORDS = 2048,
    parameter int CLOCKS = (DEPTH * WIDTH <= 4096 || DEPTH <= 256) ? 1 : (DEPTH + ROW_WORDS - 1) / ROW_WORDS
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_en,
    input logic [$clog2(DEPTH)-1:0] i_addr,
    input logic [       CLOCKS-1:0] i_ram_clk
);

  // ==========================================================================
  // Access count
  // ==========================================================================

  // Blocking increment, because several RAMs can be enabled on one edge and
  // each probe must see the count left by the one before it.
  always @(posedge i_clk) begin
    if (i_en === 1'b1) begin
      gmb_tb_pkg::ram_accesses = gmb_tb_pkg::ram_accesses + 1;
    end
  end

  // ==========================================================================
  // Memory clock edges
  // ==========================================================================

  // Every memory clock must rise in every reset cycle, and otherwise at
  // the end of a cycle with an access to its row alone. A flop array or a
  // single row of macros has one clock, a tile one per row of ROW_WORDS.
  // The first two core edges are not checked, because the cycle before
  // the first edge is partial and the gates may not have latched in it.
  logic [CLOCKS-1:0] access;
  logic [CLOCKS-1:0] toggle;
  logic [CLOCKS-1:0] edge_seen;
  logic [CLOCKS-1:0] expected;
  logic [CLOCKS-1:0] toggle_seen_r = '0;
  logic [CLOCKS-1:0] access_r = '0;
  logic              released_r = 1'b0;
  int                core_edges = 0;
  int                reported = 0;

  for (genvar row = 0; row < CLOCKS; row++) begin : g_clock
    logic toggle_r = 1'b0;

    assign access[row] = i_en && (CLOCKS == 1 || 32'(i_addr) / ROW_WORDS == row);

    always @(posedge i_ram_clk[row]) begin
      toggle_r <= !toggle_r;
    end

    assign toggle[row] = toggle_r;
  end

  assign edge_seen = toggle ^ toggle_seen_r;
  assign expected  = released_r ? access_r : '1;

  always @(posedge i_clk) begin
    if (core_edges >= 2 && (released_r === 1'b0 || released_r === 1'b1)) begin
      for (int row = 0; row < CLOCKS; row++) begin
        if (edge_seen[row] !== expected[row]) begin
          gmb_tb_pkg::ram_clock_faults = gmb_tb_pkg::ram_clock_faults + 1;
          if (reported < 3) begin
            $display("%t ram clock fault: %m clock %0d, edge %b, access %b, reset released %b", $time,
                     row, edge_seen[row], access_r[row], released_r);
            reported++;
          end
        end
      end
    end

    if (core_edges < 2) begin
      core_edges++;
    end
    toggle_seen_r <= toggle;
    access_r      <= access;
    released_r    <= i_rst_n;
  end

endmodule

bind gmb_ram_1rw gmb_tb_ram_probe #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_tb_ram_probe (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_en     (i_en),
    .i_addr   (i_addr),
    .i_ram_clk(ram_clk)
);
