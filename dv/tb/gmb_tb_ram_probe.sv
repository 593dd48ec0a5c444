// ============================================================================
// gmb_tb_ram_probe.sv  SRAM access counter bound to every RAM
// ============================================================================

module gmb_tb_ram_probe (
    input logic i_clk,
    input logic i_en
);

  // Blocking increment, because several RAMs can be enabled on one edge and
  // each probe must see the count left by the one before it.
  always @(posedge i_clk) begin
    if (i_en === 1'b1) begin
      gmb_tb_pkg::ram_accesses = gmb_tb_pkg::ram_accesses + 1;
    end
  end

endmodule

bind gmb_ram_1rw gmb_tb_ram_probe u_tb_ram_probe (
    .i_clk(i_clk),
    .i_en (i_en)
);
