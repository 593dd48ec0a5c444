// ============================================================================
// gmb_regs_table.sv  Gain and depth-weight table RAMs of both banks
// ============================================================================

module gmb_regs_table
  import gmb_pkg::*;
#(
    localparam int TABLE_ADDR = 9
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_shadow,

    // Corrector
    input  logic                          i_table_req,
    input  logic                          i_table_bank,
    input  logic [        TABLE_ADDR-1:0] i_table_addr,
    output logic [DEPTH_WEIGHT_WIDTH-1:0] o_table_data,

    // Host reads of the shadow bank
    input  logic                          i_read_start,
    input  logic [        TABLE_ADDR-1:0] i_read_index,
    output logic                          o_read_busy,
    output logic                          o_read_valid,
    output logic [DEPTH_WEIGHT_WIDTH-1:0] o_read_data,

    // Host writes of the shadow bank
    input  logic                  i_write_request,
    input  logic [TABLE_ADDR-1:0] i_write_index,
    input  logic [          31:0] i_write_data,
    input  logic [           3:0] i_write_strb,
    output logic                  o_write_blocked,
    input  logic                  i_write_go,
    input  logic                  i_write_done
);

  localparam int GAIN_ENTRIES = NUM_LINES * TABLE_POINTS;
  localparam int TABLE_ENTRIES = GAIN_ENTRIES + TABLE_POINTS;
  localparam logic [GAIN_WIDTH-1:0] GAIN_ONE = GAIN_WIDTH'(1 << GAIN_FRAC);

  // One RAM per bank. The corrector reads only a bank that a window in
  // flight is bound to, which is never the unlocked shadow bank, so its
  // reads can only meet host reads. Host reads then wait, and a host write
  // waits for a host read of the same cycle. A write that sets only part
  // of a table entry reads the entry first, because the RAM has no write
  // mask.
  typedef enum logic [1:0] {
    RMW_IDLE,
    RMW_READ,
    RMW_READY
  } rmw_e;

  logic                          init_active_r;
  logic [        TABLE_ADDR-1:0] init_addr_r;
  logic                          read_pending_r;
  logic [        TABLE_ADDR-1:0] read_index_r;
  logic                          capture_r;
  logic                          capture_bank_r;
  logic                          table_bank_r;
  rmw_e                          rmw_r;
  logic [DEPTH_WEIGHT_WIDTH-1:0] rmw_old_r;

  logic [        TABLE_ADDR-1:0] host_read_index;
  logic                          host_read_go;
  logic                          corrector_on_shadow;
  logic                          port_busy;
  logic [                   3:0] entry_bytes;
  logic                          partial;
  logic                          untouched;
  logic                          rmw_read_go;
  logic                          write_go;
  logic [DEPTH_WEIGHT_WIDTH-1:0] entry_mask;
  logic [DEPTH_WEIGHT_WIDTH-1:0] entry_wdata;
  logic [DEPTH_WEIGHT_WIDTH-1:0] init_value;
  logic [                  31:0] merged;

  logic [                   1:0] ram_en;
  logic [                   1:0] ram_we;
  logic [        TABLE_ADDR-1:0] ram_addr            [2];
  logic [DEPTH_WEIGHT_WIDTH-1:0] ram_wdata           [2];
  logic [DEPTH_WEIGHT_WIDTH-1:0] ram_rdata           [2];
  logic                          unused_merged_bits;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  assign corrector_on_shadow = i_table_req && (i_table_bank == i_shadow);
  assign host_read_index = read_pending_r ? read_index_r : i_read_index;
  assign host_read_go = (read_pending_r || i_read_start) && !init_active_r && !corrector_on_shadow;
  assign port_busy = init_active_r || corrector_on_shadow || host_read_go;

  // Gains take bytes 0 and 1, depth weights bytes 0 to 2
  assign entry_bytes = (i_write_index < TABLE_ADDR'(GAIN_ENTRIES)) ? 4'b0011 : 4'b0111;
  assign entry_mask = (i_write_index < TABLE_ADDR'(GAIN_ENTRIES)) ?
      DEPTH_WEIGHT_WIDTH'({GAIN_WIDTH{1'b1}}) : '1;
  assign untouched = (i_write_strb & entry_bytes) == 4'b0000;
  assign partial = !untouched && ((i_write_strb & entry_bytes) != entry_bytes);
  assign rmw_read_go = i_write_request && partial && rmw_r == RMW_IDLE && !port_busy;
  assign o_write_blocked = i_write_request && !untouched &&
      (port_busy || (partial && rmw_r != RMW_READY));
  assign write_go = i_write_go && !untouched;
  assign init_value = (init_addr_r < TABLE_ADDR'(GAIN_ENTRIES)) ? DEPTH_WEIGHT_WIDTH'(GAIN_ONE) : '0;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = i_write_strb[b] ? i_write_data[8*b+:8] :
          (partial ? 8'(32'(rmw_old_r) >> (8 * b)) : 8'd0);
    end
  end

  assign entry_wdata = entry_mask & merged[DEPTH_WEIGHT_WIDTH-1:0];
  assign unused_merged_bits = ^merged[31:DEPTH_WEIGHT_WIDTH];

  // No access while in reset, when the load counter may not be reset yet
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ram_en[b]    = 1'b0;
      ram_we[b]    = 1'b0;
      ram_addr[b]  = i_table_addr;
      ram_wdata[b] = entry_wdata;
      if (init_active_r) begin
        ram_en[b]    = 1'b1;
        ram_we[b]    = 1'b1;
        ram_addr[b]  = init_addr_r;
        ram_wdata[b] = init_value;
      end else if (i_table_req && i_table_bank == b[0]) begin
        ram_en[b] = 1'b1;
      end else if (i_shadow == b[0] && host_read_go) begin
        ram_en[b]   = 1'b1;
        ram_addr[b] = host_read_index;
      end else if (i_shadow == b[0] && rmw_read_go) begin
        ram_en[b]   = 1'b1;
        ram_addr[b] = i_write_index;
      end else if (i_shadow == b[0] && write_go) begin
        ram_en[b]   = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = i_write_index;
      end
      ram_en[b] &= i_rst_n;
    end
  end

  // ==========================================================================
  // RAMs
  // ==========================================================================

  for (genvar b = 0; b < 2; b++) begin : g_table
    gmb_ram_1rw #(
        .DEPTH(TABLE_ENTRIES),
        .WIDTH(DEPTH_WEIGHT_WIDTH)
    ) u_table (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (ram_en[b]),
        .i_we   (ram_we[b]),
        .i_addr (ram_addr[b]),
        .i_wdata(ram_wdata[b]),
        .o_rdata(ram_rdata[b])
    );
  end

  // ==========================================================================
  // Reset load, host reads and read-modify-write
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_active_r  <= 1'b1;
      init_addr_r    <= '0;
      table_bank_r   <= 1'b0;
      read_pending_r <= 1'b0;
      read_index_r   <= '0;
      capture_r      <= 1'b0;
      capture_bank_r <= 1'b0;
      rmw_r          <= RMW_IDLE;
      rmw_old_r      <= '0;
    end else begin
      if (init_active_r) begin
        init_addr_r <= init_addr_r + 1'b1;
        if (init_addr_r == TABLE_ADDR'(TABLE_ENTRIES - 1)) begin
          init_active_r <= 1'b0;
        end
      end
      if (i_table_req) begin
        table_bank_r <= i_table_bank;
      end

      if (i_read_start) begin
        read_pending_r <= !host_read_go;
        read_index_r   <= i_read_index;
      end else if (host_read_go) begin
        read_pending_r <= 1'b0;
      end
      capture_r <= host_read_go;
      if (host_read_go) begin
        capture_bank_r <= i_shadow;
      end

      case (rmw_r)
        RMW_IDLE: begin
          if (rmw_read_go) begin
            rmw_r <= RMW_READ;
          end
        end
        RMW_READ: begin
          rmw_old_r <= ram_rdata[i_shadow];
          rmw_r     <= RMW_READY;
        end
        default: begin
          if (i_write_done) begin
            rmw_r <= RMW_IDLE;
          end
        end
      endcase
    end
  end

  assign o_table_data = ram_rdata[table_bank_r];
  assign o_read_busy  = read_pending_r || capture_r;
  assign o_read_valid = capture_r;
  assign o_read_data  = ram_rdata[capture_bank_r];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_write_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_go |-> !corrector_on_shadow);

  a_idle_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_active_r |-> !i_table_req);

  a_corrector_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table_req |-> i_table_addr < TABLE_ADDR'(TABLE_ENTRIES));

  a_read_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_start |-> !o_read_busy);
`endif

endmodule
