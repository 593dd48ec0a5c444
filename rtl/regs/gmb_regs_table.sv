// ============================================================================
// gmb_regs_table.sv  Gain and depth-weight table RAMs of both banks
// ============================================================================

module gmb_regs_table
  import gmb_pkg::*;
  import gmb_regs_pkg::*;
#(
    localparam int ENTRY_WIDTH = UPPER_ENTRY_WIDTH
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_shadow,

    // Corrector
    input  logic                             i_table_req,
    input  logic                             i_table_bank,
    input  logic [           TABLE_ADDR-1:0] i_table_addr,
    output logic [   DEPTH_WEIGHT_WIDTH-1:0] o_table_data,
    input  logic                             i_upper_req,
    input  logic                             i_upper_bank,
    input  logic [UPPER_GAIN_ADDR_WIDTH-1:0] i_upper_addr,
    output logic [     UPPER_GAIN_WIDTH-1:0] o_upper_data,

    // Host reads of the shadow bank
    input  logic                          i_read_start,
    input  logic [        TABLE_ADDR-1:0] i_read_index,
    input  logic                          i_read_upper,
    input  logic [       ENTRY_WIDTH-1:0] i_read_entry,
    output logic                          o_read_busy,
    output logic                          o_read_valid,
    output logic [DEPTH_WEIGHT_WIDTH-1:0] o_read_data,

    // Host writes of the shadow bank
    input  logic                   i_write_request,
    input  logic [ TABLE_ADDR-1:0] i_write_index,
    input  logic                   i_write_upper,
    input  logic [ENTRY_WIDTH-1:0] i_write_entry,
    input  logic [           31:0] i_write_data,
    input  logic [            3:0] i_write_strb,
    output logic                   o_write_blocked,
    input  logic                   i_write_go,
    input  logic                   i_write_done
);

  localparam int GAIN_ENTRIES = NUM_LINES * TABLE_POINTS;
  localparam int TABLE_ENTRIES = GAIN_ENTRIES + TABLE_POINTS;
  localparam int UPPER_LANES = UPPER_GAIN_WIDTH / GAIN_WIDTH;
  localparam int UPPER_LINES = MAX_RECORD_LINES - NUM_LINES;
  localparam int LANE_WIDTH = $clog2(UPPER_LANES);
  localparam logic [GAIN_WIDTH-1:0] GAIN_ONE = GAIN_WIDTH'(1 << GAIN_FRAC);

  // One RAM per bank for lines 0 to 3 and the depth weights, and one per bank
  // for the gains of lines 4 to 15, four lines of one point per word. The
  // corrector reads only a bank that a window in flight is bound to, which
  // is never the unlocked shadow bank, so its reads can only meet host reads.
  // Host reads then wait, and a host write waits for a host read of the same
  // cycle. A write that sets only part of a word reads the word first,
  // because the RAMs have no write mask, so every write of an upper entry
  // is a read-modify-write.
  typedef enum logic [1:0] {
    RMW_IDLE,
    RMW_READ,
    RMW_READY
  } rmw_e;

  typedef struct packed {
    logic [UPPER_GAIN_ADDR_WIDTH-1:0] word;
    logic [LANE_WIDTH-1:0]            lane;
  } upper_place_t;

  // Entry 65 (l - 4) + k of the upper gains sits in word 65 h + k, lane j,
  // with l - 4 = 4 h + j. The line is found by compares with multiples of 65.
  function automatic upper_place_t upper_place(input logic [ENTRY_WIDTH-1:0] entry);
    logic         [            3:0] line;
    logic         [ENTRY_WIDTH-1:0] offset;
    upper_place_t                   place;

    line = '0;
    for (int q = 1; q < UPPER_LINES; q++) begin
      if (entry >= ENTRY_WIDTH'(TABLE_POINTS * q)) begin
        line = 4'(q);
      end
    end
    offset = ENTRY_WIDTH'(TABLE_POINTS) * ENTRY_WIDTH'(4'(line[3:2]) * 4'd3 + 4'(line[1:0]));
    place.word = UPPER_GAIN_ADDR_WIDTH'(entry - offset);
    place.lane = line[LANE_WIDTH-1:0];
    return place;
  endfunction

  logic                                     init_active_r;
  logic         [           TABLE_ADDR-1:0] init_addr_r;
  logic                                     read_pending_r;
  logic         [           TABLE_ADDR-1:0] read_index_r;
  logic                                     read_upper_r;
  logic         [          ENTRY_WIDTH-1:0] read_entry_r;
  logic                                     capture_r;
  logic                                     capture_bank_r;
  logic                                     capture_upper_r;
  logic         [           LANE_WIDTH-1:0] capture_lane_r;
  logic                                     table_bank_r;
  logic                                     upper_bank_r;
  rmw_e                                     rmw_r;
  logic         [     UPPER_GAIN_WIDTH-1:0] rmw_old_r;

  logic         [           TABLE_ADDR-1:0] host_read_index;
  logic         [          ENTRY_WIDTH-1:0] host_read_entry;
  logic                                     host_read_upper;
  upper_place_t                             host_read_place;
  logic                                     host_read_go;
  logic                                     corrector_on_shadow;
  logic                                     port_busy;
  logic                                     write_upper;
  upper_place_t                             write_place;
  logic         [                      3:0] entry_bytes;
  logic                                     partial;
  logic                                     untouched;
  logic                                     rmw_read_go;
  logic                                     write_go;
  logic                                     init_upper;
  logic         [   DEPTH_WEIGHT_WIDTH-1:0] entry_mask;
  logic         [   DEPTH_WEIGHT_WIDTH-1:0] entry_wdata;
  logic         [     UPPER_GAIN_WIDTH-1:0] upper_wdata;
  logic         [   DEPTH_WEIGHT_WIDTH-1:0] init_value;
  logic         [                     31:0] merged;
  logic         [                     31:0] rmw_entry;

  logic         [                      1:0] ram_en;
  logic         [                      1:0] ram_we;
  logic         [           TABLE_ADDR-1:0] ram_addr            [2];
  logic         [   DEPTH_WEIGHT_WIDTH-1:0] ram_wdata           [2];
  logic         [   DEPTH_WEIGHT_WIDTH-1:0] ram_rdata           [2];
  logic         [                      1:0] upper_en;
  logic         [                      1:0] upper_we;
  logic         [UPPER_GAIN_ADDR_WIDTH-1:0] upper_addr          [2];
  logic         [     UPPER_GAIN_WIDTH-1:0] upper_ram_wdata     [2];
  logic         [     UPPER_GAIN_WIDTH-1:0] upper_rdata         [2];
  logic         [           GAIN_WIDTH-1:0] upper_lanes         [2] [UPPER_LANES];
  logic                                     unused_merged_bits;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  assign corrector_on_shadow = (i_table_req && (i_table_bank == i_shadow)) ||
      (i_upper_req && (i_upper_bank == i_shadow));
  assign host_read_index = read_pending_r ? read_index_r : i_read_index;
  assign host_read_entry = read_pending_r ? read_entry_r : i_read_entry;
  assign host_read_upper = read_pending_r ? read_upper_r : i_read_upper;
  assign host_read_place = upper_place(host_read_entry);
  assign host_read_go = (read_pending_r || i_read_start) && !init_active_r && !corrector_on_shadow;
  assign port_busy = init_active_r || corrector_on_shadow || host_read_go;

  // Gains take bytes 0 and 1, depth weights bytes 0 to 2
  assign write_upper = i_write_upper;
  assign write_place = upper_place(i_write_entry);
  assign entry_bytes = (write_upper || i_write_index < TABLE_ADDR'(GAIN_ENTRIES)) ?
      4'b0011 : 4'b0111;
  assign entry_mask = (write_upper || i_write_index < TABLE_ADDR'(GAIN_ENTRIES)) ?
      DEPTH_WEIGHT_WIDTH'({GAIN_WIDTH{1'b1}}) : '1;
  assign untouched = (i_write_strb & entry_bytes) == 4'b0000;
  assign partial = !untouched && (write_upper || ((i_write_strb & entry_bytes) != entry_bytes));
  assign rmw_read_go = i_write_request && partial && rmw_r == RMW_IDLE && !port_busy;
  assign o_write_blocked = i_write_request && !untouched &&
      (port_busy || (partial && rmw_r != RMW_READY));
  assign write_go = i_write_go && !untouched;
  assign init_value = (init_addr_r < TABLE_ADDR'(GAIN_ENTRIES)) ? DEPTH_WEIGHT_WIDTH'(GAIN_ONE) : '0;
  assign init_upper = init_active_r && (init_addr_r < TABLE_ADDR'(UPPER_GAIN_WORDS));

  // Old value of the entry: the read word, or the lane of an upper word
  assign rmw_entry = write_upper ? 32'(rmw_old_r[GAIN_WIDTH*write_place.lane+:GAIN_WIDTH]) :
      32'(rmw_old_r[DEPTH_WEIGHT_WIDTH-1:0]);

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = i_write_strb[b] ? i_write_data[8*b+:8] :
          (partial ? 8'(rmw_entry >> (8 * b)) : 8'd0);
    end
    upper_wdata = rmw_old_r;
    upper_wdata[GAIN_WIDTH*write_place.lane+:GAIN_WIDTH] = merged[GAIN_WIDTH-1:0];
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
      end else if (i_shadow == b[0] && host_read_go && !host_read_upper) begin
        ram_en[b]   = 1'b1;
        ram_addr[b] = host_read_index;
      end else if (i_shadow == b[0] && rmw_read_go && !write_upper) begin
        ram_en[b]   = 1'b1;
        ram_addr[b] = i_write_index;
      end else if (i_shadow == b[0] && write_go && !write_upper) begin
        ram_en[b]   = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = i_write_index;
      end
      ram_en[b] &= i_rst_n;
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      upper_en[b]        = 1'b0;
      upper_we[b]        = 1'b0;
      upper_addr[b]      = i_upper_addr;
      upper_ram_wdata[b] = upper_wdata;
      if (init_upper) begin
        upper_en[b]        = 1'b1;
        upper_we[b]        = 1'b1;
        upper_addr[b]      = UPPER_GAIN_ADDR_WIDTH'(init_addr_r);
        upper_ram_wdata[b] = {UPPER_LANES{GAIN_ONE}};
      end else if (init_active_r) begin
        upper_en[b] = 1'b0;
      end else if (i_upper_req && i_upper_bank == b[0]) begin
        upper_en[b] = 1'b1;
      end else if (i_shadow == b[0] && host_read_go && host_read_upper) begin
        upper_en[b]   = 1'b1;
        upper_addr[b] = host_read_place.word;
      end else if (i_shadow == b[0] && rmw_read_go && write_upper) begin
        upper_en[b]   = 1'b1;
        upper_addr[b] = write_place.word;
      end else if (i_shadow == b[0] && write_go && write_upper) begin
        upper_en[b]   = 1'b1;
        upper_we[b]   = 1'b1;
        upper_addr[b] = write_place.word;
      end
      upper_en[b] &= i_rst_n;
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

    gmb_ram_1rw #(
        .DEPTH(UPPER_GAIN_WORDS),
        .WIDTH(UPPER_GAIN_WIDTH)
    ) u_upper (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (upper_en[b]),
        .i_we   (upper_we[b]),
        .i_addr (upper_addr[b]),
        .i_wdata(upper_ram_wdata[b]),
        .o_rdata(upper_rdata[b])
    );

    for (genvar j = 0; j < UPPER_LANES; j++) begin : g_lane
      assign upper_lanes[b][j] = upper_rdata[b][GAIN_WIDTH*j+:GAIN_WIDTH];
    end
  end

  // ==========================================================================
  // Reset load, host reads and read-modify-write
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_active_r   <= 1'b1;
      init_addr_r     <= '0;
      table_bank_r    <= 1'b0;
      upper_bank_r    <= 1'b0;
      read_pending_r  <= 1'b0;
      read_index_r    <= '0;
      read_upper_r    <= 1'b0;
      read_entry_r    <= '0;
      capture_r       <= 1'b0;
      capture_bank_r  <= 1'b0;
      capture_upper_r <= 1'b0;
      capture_lane_r  <= '0;
      rmw_r           <= RMW_IDLE;
      rmw_old_r       <= '0;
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
      if (i_upper_req) begin
        upper_bank_r <= i_upper_bank;
      end

      if (i_read_start) begin
        read_pending_r <= !host_read_go;
        read_index_r   <= i_read_index;
        read_upper_r   <= i_read_upper;
        read_entry_r   <= i_read_entry;
      end else if (host_read_go) begin
        read_pending_r <= 1'b0;
      end
      capture_r <= host_read_go;
      if (host_read_go) begin
        capture_bank_r  <= i_shadow;
        capture_upper_r <= host_read_upper;
        capture_lane_r  <= host_read_place.lane;
      end

      case (rmw_r)
        RMW_IDLE: begin
          if (rmw_read_go) begin
            rmw_r <= RMW_READ;
          end
        end
        RMW_READ: begin
          rmw_old_r <= write_upper ? upper_rdata[i_shadow] : UPPER_GAIN_WIDTH'(ram_rdata[i_shadow]);
          rmw_r <= RMW_READY;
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
  assign o_upper_data = upper_rdata[upper_bank_r];
  assign o_read_busy = read_pending_r || capture_r;
  assign o_read_valid = capture_r;
  assign o_read_data  = capture_upper_r ?
      DEPTH_WEIGHT_WIDTH'(upper_lanes[capture_bank_r][capture_lane_r]) : ram_rdata[capture_bank_r];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_write_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_go |-> !corrector_on_shadow);

  a_idle_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_active_r |-> !i_table_req && !i_upper_req);

  a_corrector_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table_req |-> i_table_addr < TABLE_ADDR'(TABLE_ENTRIES));

  a_upper_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upper_req |-> i_upper_addr < UPPER_GAIN_ADDR_WIDTH'(UPPER_GAIN_WORDS));

  a_read_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_start |-> !o_read_busy);

  a_upper_write_whole_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_go && write_upper |-> rmw_r == RMW_READY);
`endif

endmodule
