// ============================================================================
// gmb_regs.sv  AXI4-Lite registers, banks, interrupts and counters
// ============================================================================

module gmb_regs
  import gmb_pkg::*;
#(
    parameter  int NUM_STREAMS  = 4,
    localparam int NUM_CHANNELS = NUM_STREAMS * LANES_PER_STREAM,
    localparam int NUM_SLICES   = NUM_STREAMS * SLICES_PER_STREAM,
    localparam int GEN_WIDTH    = 16,
    localparam int TPF_WIDTH    = 13,
    localparam int TABLE_ADDR   = 9,
    localparam int ISSUE_WIDTH  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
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
    output logic        o_irq,

    // Control and banks
    output logic                          o_enable,
    output logic                          o_commit_pending,
    output logic                          o_active_bank,
    output logic [         GEN_WIDTH-1:0] o_bank_gen,
    output logic [SAMPLE_INDEX_WIDTH-1:0] o_window_len    [2],
    output logic [         TPF_WIDTH-1:0] o_tx_per_frame  [2],
    output logic [    AXI_ADDR_WIDTH-1:0] o_frame_table   [2],
    output logic [       PITCH_WIDTH-1:0] o_pitch         [2],
    output logic                          o_format        [2],
    output logic [      NUM_CHANNELS-1:0] o_dead          [2],

    // Channel configuration of the active bank
    output logic        [ REMAP_WIDTH-1:0] o_remap [NUM_CHANNELS],
    output logic signed [SAMPLE_WIDTH-1:0] o_offset[NUM_CHANNELS],

    // Corrector tables
    input  logic                          i_table_req,
    input  logic                          i_table_bank,
    input  logic [        TABLE_ADDR-1:0] i_table_addr,
    output logic [DEPTH_WEIGHT_WIDTH-1:0] o_table_data,

    // Ring
    output logic [AXI_ADDR_WIDTH-1:0] o_ring_base,
    output logic [              15:0] o_ring_slots,
    output logic [               4:0] o_ring_slot_shift,
    output logic [              15:0] o_ring_consumer,
    output logic                      o_ring_clear,
    input  logic [              15:0] i_ring_producer,
    input  logic                      i_dma_idle,

    // Window control
    input logic                      i_swap,
    input logic                      i_accept,
    input logic                      i_overrun,
    input logic                      i_recording,
    input logic [   FRAME_WIDTH-1:0] i_frame,
    input logic [TX_INDEX_WIDTH-1:0] i_last_tx,
    input logic [               1:0] i_bank_busy,
    input logic                      i_record_reject_event,
    input logic                      i_record_late_event,
    input logic                      i_record_bus_error_event,

    // Ingress, slices and cascade
    input logic                   i_tick_locked,
    input logic [NUM_STREAMS-1:0] i_missing_event,
    input logic [            3:0] i_extra_count    [NUM_STREAMS],
    input logic [ NUM_SLICES-1:0] i_fault_event,
    input logic [ NUM_SLICES-1:0] i_tag_error_event,
    input logic [ISSUE_WIDTH-1:0] i_issue_increment,

    // Output DMA
    input logic        i_record_done,
    input logic        i_line_drop_event,
    input logic        i_bus_error_event,
    input logic        i_header_error,
    input logic [15:0] i_header_error_slot
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [31:0] BLOCK_ID = 32'h474D_4231;
  localparam logic [31:0] BUILD_WORD = {15'd0, 5'(NUM_SLICES), 4'(NUM_STREAMS), 8'(NUM_CHANNELS)};

  localparam int GAIN_ENTRIES = NUM_LINES * TABLE_POINTS;

  // Ring geometry ranges
  localparam int RING_PAGE_SHIFT = 12;
  localparam logic [15:0] RING_MIN_SLOTS = 16'd2;
  localparam logic [4:0] RING_MIN_SHIFT = 5'd12;
  localparam logic [4:0] RING_MAX_SHIFT = 5'd16;
  localparam int RING_PAGE_WIDTH = AXI_ADDR_WIDTH - RING_PAGE_SHIFT;
  localparam int RING_SPAN_WIDTH = RING_PAGE_WIDTH + 1;
  localparam logic [RING_SPAN_WIDTH-1:0] RING_ALL_PAGES = RING_SPAN_WIDTH'(1) << RING_PAGE_WIDTH;

  // Register offsets
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_BUILD = 16'h0004;
  localparam logic [15:0] A_CTRL = 16'h0008;
  localparam logic [15:0] A_COMMIT = 16'h000C;
  localparam logic [15:0] A_STATUS = 16'h0010;
  localparam logic [15:0] A_BANK_GEN = 16'h0014;
  localparam logic [15:0] A_LAST_TX = 16'h0018;
  localparam logic [15:0] A_FRAME = 16'h001C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] A_IRQ_MOD_COUNT = 16'h0028;
  localparam logic [15:0] A_IRQ_MOD_HOLDOFF = 16'h002C;
  localparam logic [15:0] A_RING_BASE_LO = 16'h0030;
  localparam logic [15:0] A_RING_BASE_HI = 16'h0034;
  localparam logic [15:0] A_RING_SLOTS = 16'h0038;
  localparam logic [15:0] A_RING_SLOT_SHIFT = 16'h003C;
  localparam logic [15:0] A_RING_PRODUCER = 16'h0040;
  localparam logic [15:0] A_RING_CONSUMER = 16'h0044;
  localparam logic [15:0] A_RING_ERR_SLOT = 16'h0048;
  localparam logic [15:0] A_COUNTERS = 16'h0050;
  localparam logic [15:0] A_STICKY_ERR = 16'h0074;
  localparam logic [15:0] A_ISSUED_LO = 16'h0078;
  localparam logic [15:0] A_ISSUED_HI = 16'h007C;
  localparam logic [15:0] A_CNT_MISSING = 16'h0080;
  localparam logic [15:0] A_CNT_EXTRA = 16'h00A0;
  localparam logic [15:0] A_WINDOW_LEN = 16'h1000;
  localparam logic [15:0] A_FORMAT = 16'h1014;
  localparam logic [15:0] A_CHANNEL = 16'h1100;
  localparam logic [15:0] A_GAIN = 16'h1400;
  localparam logic [15:0] A_DEPTH_WEIGHT = 16'h1900;

  // Counters in register order, then the stream counters
  localparam int NUM_GLOBAL_COUNTERS = 9;
  localparam int C_MISSING = NUM_GLOBAL_COUNTERS;
  localparam int C_EXTRA = C_MISSING + NUM_STREAMS;
  localparam int NUM_COUNTERS = C_EXTRA + NUM_STREAMS;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  typedef enum logic [2:0] {
    K_NONE,
    K_GLOBAL,
    K_BANK,
    K_CHANNEL,
    K_TABLE
  } kind_e;

  typedef struct packed {
    kind_e                 kind;
    logic [TABLE_ADDR-1:0] index;
  } decode_t;

  function automatic decode_t decode(input logic [15:0] addr);
    decode_t result;
    logic [13:0] word;
    word = addr[15:2];
    result.kind = K_NONE;
    result.index = '0;
    if (addr[1:0] == 2'b00) begin
      if (addr < 16'h0050) begin
        result.kind = (addr == 16'h004C) ? K_NONE : K_GLOBAL;
      end else if (addr < A_CNT_MISSING) begin
        result.kind = K_GLOBAL;
      end else if (addr < A_CNT_MISSING + 16'(4 * NUM_STREAMS)) begin
        result.kind = K_GLOBAL;
      end else if (addr >= A_CNT_EXTRA && addr < A_CNT_EXTRA + 16'(4 * NUM_STREAMS)) begin
        result.kind = K_GLOBAL;
      end else if (addr >= A_WINDOW_LEN && addr <= A_FORMAT) begin
        result.kind = K_BANK;
      end else if (addr >= A_CHANNEL && addr < A_CHANNEL + 16'(4 * NUM_CHANNELS)) begin
        result.kind  = K_CHANNEL;
        result.index = TABLE_ADDR'(word - A_CHANNEL[15:2]);
      end else if (addr >= A_GAIN && addr < A_GAIN + 16'(4 * GAIN_ENTRIES)) begin
        result.kind  = K_TABLE;
        result.index = TABLE_ADDR'(word - A_GAIN[15:2]);
      end else if (addr >= A_DEPTH_WEIGHT && addr < A_DEPTH_WEIGHT + 16'(4 * TABLE_POINTS)) begin
        result.kind  = K_TABLE;
        result.index = TABLE_ADDR'(word - A_DEPTH_WEIGHT[15:2] + 14'(GAIN_ENTRIES));
      end
    end
    return result;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = {8{strobe[b]}};
    end
    return result;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  logic                  enable_r;
  logic                  commit_r;
  logic                  active_r;
  logic [ GEN_WIDTH-1:0] bank_gen_r;
  logic [NUM_CAUSES-1:0] irq_status;
  logic [NUM_CAUSES-1:0] irq_enable_r;
  logic [          15:0] mod_count_r;
  logic [          23:0] mod_holdoff_r;
  logic [          31:0] ring_base_lo_r;
  logic [           7:0] ring_base_hi_r;
  logic [          15:0] ring_slots_r;
  logic [           4:0] ring_shift_r;
  logic [          15:0] ring_consumer_r;
  logic [          15:0] ring_err_slot_r;
  logic                  ring_err_valid_r;
  logic                  ring_clear_r;
  logic [           1:0] sticky;
  logic [          31:0] counter            [NUM_COUNTERS];

  logic                  shadow;
  logic                  locked;
  logic [          31:0] bank_read_value;
  logic [          31:0] channel_read_value;

  assign shadow = !active_r;
  assign locked = commit_r || i_bank_busy[shadow];

  // ==========================================================================
  // AXI4-Lite write channel
  // ==========================================================================

  logic           aw_held_r;
  logic    [15:0] aw_addr_r;
  logic           w_held_r;
  logic    [31:0] w_data_r;
  logic    [ 3:0] w_strb_r;
  logic           b_valid_r;
  logic    [ 1:0] b_resp_r;

  logic           aw_fire;
  logic           w_fire;
  logic           write_ready;
  logic           write_go;
  logic    [15:0] write_addr;
  logic    [31:0] write_data;
  logic    [ 3:0] write_strb;
  decode_t        write_decode;
  logic           write_ok;
  logic           table_write_blocked;
  logic           unused_prot;

  // Protection bits carry no meaning here
  assign unused_prot    = ^{i_axil_awprot, i_axil_arprot};
  assign o_axil_awready = i_rst_n && !aw_held_r && !b_valid_r;
  assign o_axil_wready  = i_rst_n && !w_held_r && !b_valid_r;
  assign aw_fire        = i_axil_awvalid && o_axil_awready;
  assign w_fire         = i_axil_wvalid && o_axil_wready;
  assign write_addr     = aw_held_r ? aw_addr_r : i_axil_awaddr;
  assign write_data     = w_held_r ? w_data_r : i_axil_wdata;
  assign write_strb     = w_held_r ? w_strb_r : i_axil_wstrb;
  assign write_decode   = decode(write_addr);
  assign write_ready    = (aw_held_r || aw_fire) && (w_held_r || w_fire) && !b_valid_r;
  assign write_go       = write_ready && !table_write_blocked;

  // Pipeline idle, no window between acceptance and the ring
  logic pipeline_idle;

  assign pipeline_idle = !i_recording && (i_bank_busy == '0) && i_dma_idle;

  // Ring geometry within its ranges
  logic [31:0] base_lo_merged;
  logic [ 7:0] base_hi_merged;
  logic [15:0] slots_merged;
  logic [ 4:0] shift_merged;
  logic        ring_in_range;
  logic        ring_in_space;

  // Ring size in pages, slots << (shift - 12)
  function automatic logic [RING_SPAN_WIDTH-1:0] ring_pages(input logic [15:0] slots,
                                                            input logic [4:0] shift);
    case (shift)
      5'd12:   return RING_SPAN_WIDTH'(slots);
      5'd13:   return RING_SPAN_WIDTH'({slots, 1'b0});
      5'd14:   return RING_SPAN_WIDTH'({slots, 2'b0});
      5'd15:   return RING_SPAN_WIDTH'({slots, 3'b0});
      5'd16:   return RING_SPAN_WIDTH'({slots, 4'b0});
      default: return '0;
    endcase
  endfunction

  // The ring must end at or below 2^40. The room above the base and the
  // highest base page are registered from the geometry, so a write compares
  // its merged value against a register instead of adding on the port path.
  // Ring writes are at least two cycles apart, because the response of one
  // is given before the next is taken.
  logic [RING_SPAN_WIDTH-1:0] ring_room_r;
  logic [RING_SPAN_WIDTH-1:0] ring_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_room_r  <= RING_ALL_PAGES;
      ring_limit_r <= RING_ALL_PAGES;
    end else begin
      ring_room_r  <= RING_ALL_PAGES - {1'b0, ring_base_hi_r, ring_base_lo_r[31:RING_PAGE_SHIFT]};
      ring_limit_r <= RING_ALL_PAGES - ring_pages(ring_slots_r, ring_shift_r);
    end
  end

  // Each register's value and checks are formed from the write data alone,
  // in parallel with the address decode, which only selects the result.
  assign base_lo_merged = merge(ring_base_lo_r, write_data, write_strb);
  assign base_hi_merged = 8'(merge(32'(ring_base_hi_r), write_data, write_strb));
  assign slots_merged   = 16'(merge(32'(ring_slots_r), write_data, write_strb));
  assign shift_merged   = 5'(merge(32'(ring_shift_r), write_data, write_strb));

  logic base_lo_in_space;
  logic base_hi_in_space;
  logic slots_in_space;
  logic shift_in_space;

  assign base_lo_in_space = {1'b0, ring_base_hi_r, base_lo_merged[31:RING_PAGE_SHIFT]} <= ring_limit_r;
  assign base_hi_in_space = {1'b0, base_hi_merged, ring_base_lo_r[31:RING_PAGE_SHIFT]} <= ring_limit_r;
  assign slots_in_space = ring_pages(slots_merged, ring_shift_r) <= ring_room_r;
  assign shift_in_space = ring_pages(ring_slots_r, shift_merged) <= ring_room_r;

  always_comb begin
    case (write_addr)
      A_RING_BASE_LO: begin
        ring_in_range = (base_lo_merged[RING_PAGE_SHIFT-1:0] == '0);
        ring_in_space = base_lo_in_space;
      end
      A_RING_BASE_HI: begin
        ring_in_range = 1'b1;
        ring_in_space = base_hi_in_space;
      end
      A_RING_SLOTS: begin
        ring_in_range = (slots_merged >= RING_MIN_SLOTS);
        ring_in_space = slots_in_space;
      end
      A_RING_SLOT_SHIFT: begin
        ring_in_range = (shift_merged >= RING_MIN_SHIFT) && (shift_merged <= RING_MAX_SHIFT);
        ring_in_space = shift_in_space;
      end
      default: begin
        ring_in_range = 1'b1;
        ring_in_space = 1'b1;
      end
    endcase
  end

  // Ring geometry only while disabled and idle and within range, banked
  // fields only while the shadow bank is unlocked. The range checks of the
  // written value gate the ring registers and the response only, to keep
  // them off the write enables of every other register.
  logic ring_address;
  logic ring_value_ok;
  logic write_allowed;

  assign ring_address  = (write_addr >= A_RING_BASE_LO) && (write_addr <= A_RING_SLOT_SHIFT);
  assign ring_value_ok = ring_in_range && ring_in_space;
  assign write_ok      = write_allowed && (!ring_address || ring_value_ok);

  always_comb begin
    write_allowed = 1'b1;
    case (write_decode.kind)
      K_NONE:  write_allowed = 1'b0;
      K_GLOBAL: begin
        if (ring_address) begin
          write_allowed = !enable_r && pipeline_idle;
        end
      end
      default: write_allowed = !locked;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      b_valid_r <= 1'b0;
      b_resp_r  <= RESP_OKAY;
      aw_addr_r <= '0;
      w_data_r  <= '0;
      w_strb_r  <= '0;
    end else begin
      if (o_axil_bvalid && i_axil_bready) begin
        b_valid_r <= 1'b0;
      end
      if (write_go) begin
        aw_held_r <= 1'b0;
        w_held_r  <= 1'b0;
        b_valid_r <= 1'b1;
        b_resp_r  <= write_ok ? RESP_OKAY : RESP_SLVERR;
      end else begin
        if (aw_fire) begin
          aw_held_r <= 1'b1;
          aw_addr_r <= i_axil_awaddr;
        end
        if (w_fire) begin
          w_held_r <= 1'b1;
          w_data_r <= i_axil_wdata;
          w_strb_r <= i_axil_wstrb;
        end
      end
    end
  end

  assign o_axil_bvalid = i_rst_n && b_valid_r;
  assign o_axil_bresp  = b_resp_r;

  // Write strobes of one register access
  logic                  write_effect;
  logic [NUM_CAUSES-1:0] write_bits;

  assign write_effect = write_go && write_allowed;
  assign write_bits   = NUM_CAUSES'(write_data & strobe_mask(write_strb));

  // ==========================================================================
  // Corrector table RAMs
  // ==========================================================================

  logic                             ar_fire;
  decode_t                          read_decode;
  logic                             table_read_busy;
  logic                             channel_write_pending;
  logic                             table_read_valid;
  logic    [DEPTH_WEIGHT_WIDTH-1:0] table_read_data;

  gmb_regs_table u_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_shadow       (shadow),
      .i_table_req    (i_table_req),
      .i_table_bank   (i_table_bank),
      .i_table_addr   (i_table_addr),
      .o_table_data   (o_table_data),
      .i_read_start   (ar_fire && read_decode.kind == K_TABLE),
      .i_read_index   (read_decode.index),
      .o_read_busy    (table_read_busy),
      .o_read_valid   (table_read_valid),
      .o_read_data    (table_read_data),
      .i_write_request(write_ready && write_allowed && write_decode.kind == K_TABLE),
      .i_write_index  (write_decode.index),
      .i_write_data   (write_data),
      .i_write_strb   (write_strb),
      .o_write_blocked(table_write_blocked),
      .i_write_go     (write_effect && write_decode.kind == K_TABLE),
      .i_write_done   (write_go)
  );

  // ==========================================================================
  // AXI4-Lite read channel
  // ==========================================================================

  logic        r_valid_r;
  logic [31:0] r_data_r;
  logic [ 1:0] r_resp_r;
  logic [31:0] read_value;
  logic [15:0] issued_latch;
  logic [31:0] issued_lo;

  // Counters seen through a power-of-two view for the read mux
  logic [31:0] counter_view [32];

  always_comb begin
    for (int k = 0; k < 32; k++) begin
      counter_view[k] = (k < NUM_COUNTERS) ? counter[k%NUM_COUNTERS] : '0;
    end
  end

  // No read is taken while a channel word is still being written, so that a
  // read issued with the write response already sees the new word.
  assign o_axil_arready = i_rst_n && !r_valid_r && !table_read_busy && !channel_write_pending;
  assign ar_fire        = i_axil_arvalid && o_axil_arready;
  assign read_decode    = decode(i_axil_araddr);

  always_comb begin
    logic [15:0] addr;
    addr       = i_axil_araddr;
    read_value = '0;
    case (read_decode.kind)
      K_GLOBAL: begin
        case (addr)
          A_ID:              read_value = BLOCK_ID;
          A_BUILD:           read_value = BUILD_WORD;
          A_CTRL:            read_value = 32'(enable_r);
          A_COMMIT:          read_value = 32'(commit_r);
          A_STATUS: begin
            read_value = 32'({
              pipeline_idle, i_tick_locked, i_dma_idle, active_r, commit_r, locked, i_recording
            });
          end
          A_BANK_GEN:        read_value = 32'(bank_gen_r);
          A_LAST_TX:         read_value = 32'(i_last_tx);
          A_FRAME:           read_value = 32'(i_frame);
          A_IRQ_STATUS:      read_value = 32'(irq_status);
          A_IRQ_ENABLE:      read_value = 32'(irq_enable_r);
          A_IRQ_MOD_COUNT:   read_value = 32'(mod_count_r);
          A_IRQ_MOD_HOLDOFF: read_value = 32'(mod_holdoff_r);
          A_RING_BASE_LO:    read_value = ring_base_lo_r;
          A_RING_BASE_HI:    read_value = 32'(ring_base_hi_r);
          A_RING_SLOTS:      read_value = 32'(ring_slots_r);
          A_RING_SLOT_SHIFT: read_value = 32'(ring_shift_r);
          A_RING_PRODUCER:   read_value = ring_clear_r ? '0 : 32'(i_ring_producer);
          A_RING_CONSUMER:   read_value = 32'(ring_consumer_r);
          A_RING_ERR_SLOT:   read_value = {ring_err_valid_r, 15'd0, ring_err_slot_r};
          A_STICKY_ERR:      read_value = 32'(sticky);
          A_ISSUED_LO:       read_value = issued_lo;
          A_ISSUED_HI:       read_value = 32'(issued_latch);
          default: begin
            if (addr >= A_COUNTERS && addr < A_STICKY_ERR) begin
              read_value = counter_view[(addr[6:2]-A_COUNTERS[6:2])];
            end else if (addr >= A_CNT_EXTRA) begin
              read_value = counter_view[5'(C_EXTRA)+5'(addr[4:2])];
            end else begin
              read_value = counter_view[5'(C_MISSING)+5'(addr[4:2])];
            end
          end
        endcase
      end
      K_BANK: begin
        read_value = bank_read_value;
      end
      K_CHANNEL: begin
        read_value = channel_read_value;
      end
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      r_data_r  <= '0;
      r_resp_r  <= RESP_OKAY;
    end else begin
      if (o_axil_rvalid && i_axil_rready) begin
        r_valid_r <= 1'b0;
      end

      if (ar_fire && read_decode.kind != K_TABLE) begin
        r_valid_r <= 1'b1;
        r_data_r  <= read_value;
        r_resp_r  <= (read_decode.kind == K_NONE) ? RESP_SLVERR : RESP_OKAY;
      end

      if (table_read_valid) begin
        r_valid_r <= 1'b1;
        r_data_r  <= 32'(table_read_data);
        r_resp_r  <= RESP_OKAY;
      end
    end
  end

  assign o_axil_rvalid = i_rst_n && r_valid_r;
  assign o_axil_rdata  = r_data_r;
  assign o_axil_rresp  = r_resp_r;

  // ==========================================================================
  // Control, commit and banks
  // ==========================================================================

  logic commit_write;

  assign commit_write = (write_effect && write_addr == A_COMMIT) && write_bits[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r   <= 1'b0;
      commit_r   <= 1'b0;
      active_r   <= 1'b0;
      bank_gen_r <= '0;
    end else begin
      if ((write_effect && write_addr == A_CTRL) && write_strb[0]) begin
        enable_r <= write_data[0];
      end
      commit_r <= (commit_r && !i_swap) || commit_write;
      if (i_swap) begin
        active_r   <= !active_r;
        bank_gen_r <= bank_gen_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Banked configuration
  // ==========================================================================

  gmb_regs_banks #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_banks (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_shadow            (shadow),
      .i_active            (active_r),
      .i_bank_write        (write_effect && write_decode.kind == K_BANK),
      .i_bank_index        (write_addr[4:2]),
      .i_channel_write     (write_effect && write_decode.kind == K_CHANNEL),
      .i_channel_index     (write_decode.index[$clog2(NUM_CHANNELS)-1:0]),
      .i_write_data        (write_data),
      .i_write_strb        (write_strb),
      .o_channel_pending   (channel_write_pending),
      .i_read_bank_index   (i_axil_araddr[4:2]),
      .i_read_channel_index(read_decode.index[$clog2(NUM_CHANNELS)-1:0]),
      .o_read_bank_value   (bank_read_value),
      .o_read_channel_value(channel_read_value),
      .o_window_len        (o_window_len),
      .o_tx_per_frame      (o_tx_per_frame),
      .o_frame_table       (o_frame_table),
      .o_pitch             (o_pitch),
      .o_format            (o_format),
      .o_dead              (o_dead),
      .o_remap             (o_remap),
      .o_offset            (o_offset)
  );

  // ==========================================================================
  // Events, counters and interrupts
  // ==========================================================================

  logic [  NUM_CAUSES-1:0] irq_clear;
  logic [             1:0] sticky_clear;
  logic [NUM_COUNTERS-1:0] counter_clear;
  logic                    issued_clear;

  assign irq_clear = (write_effect && write_addr == A_IRQ_STATUS) ? write_bits[NUM_CAUSES-1:0] : '0;
  assign sticky_clear = (write_effect && write_addr == A_STICKY_ERR) ? write_bits[1:0] : '0;
  assign issued_clear = write_effect && write_addr == A_ISSUED_HI;

  always_comb begin
    for (int k = 0; k < NUM_GLOBAL_COUNTERS; k++) begin
      counter_clear[k] = (write_effect && write_addr == A_COUNTERS + 16'(4 * k));
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      counter_clear[C_MISSING+s] = (write_effect && write_addr == A_CNT_MISSING + 16'(4 * s));
      counter_clear[C_EXTRA+s]   = (write_effect && write_addr == A_CNT_EXTRA + 16'(4 * s));
    end
  end

  gmb_regs_events #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_events (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_accept                (i_accept),
      .i_overrun               (i_overrun),
      .i_record_reject_event   (i_record_reject_event),
      .i_record_late_event     (i_record_late_event),
      .i_record_bus_error_event(i_record_bus_error_event),
      .i_missing_event         (i_missing_event),
      .i_extra_count           (i_extra_count),
      .i_fault_event           (i_fault_event),
      .i_tag_error_event       (i_tag_error_event),
      .i_issue_increment       (i_issue_increment),
      .i_record_done           (i_record_done),
      .i_line_drop_event       (i_line_drop_event),
      .i_bus_error_event       (i_bus_error_event),
      .i_mod_count             (mod_count_r),
      .i_mod_holdoff           (mod_holdoff_r),
      .i_irq_clear             (irq_clear),
      .i_sticky_clear          (sticky_clear),
      .i_counter_clear         (counter_clear),
      .i_issued_clear          (issued_clear),
      .i_issued_latch          (ar_fire && i_axil_araddr == A_ISSUED_LO),
      .o_irq_status            (irq_status),
      .o_sticky                (sticky),
      .o_counter               (counter),
      .o_issued_lo             (issued_lo),
      .o_issued_latch          (issued_latch)
  );

  assign o_irq = i_rst_n && |(irq_status & irq_enable_r);

  // ==========================================================================
  // Ring and interrupt settings
  // ==========================================================================

  logic ring_write;

  assign ring_write = write_effect && ring_address && ring_value_ok;

  // Registered so that no path runs from the register port into the DMA.
  // The producer index therefore clears one cycle after the write and reads
  // as 0 in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_clear_r <= 1'b0;
    end else begin
      ring_clear_r <= ring_write;
    end
  end

  assign o_ring_clear = ring_clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r     <= '0;
      mod_count_r      <= 16'd1;
      mod_holdoff_r    <= '0;
      ring_base_lo_r   <= '0;
      ring_base_hi_r   <= '0;
      ring_slots_r     <= '0;
      ring_shift_r     <= 5'd16;
      ring_consumer_r  <= '0;
      ring_err_slot_r  <= '0;
      ring_err_valid_r <= 1'b0;
    end else begin
      if (write_effect && write_addr == A_IRQ_ENABLE) begin
        irq_enable_r <= NUM_CAUSES'(merge(32'(irq_enable_r), write_data, write_strb));
      end
      if (write_effect && write_addr == A_IRQ_MOD_COUNT) begin
        mod_count_r <= 16'(merge(32'(mod_count_r), write_data, write_strb));
      end
      if (write_effect && write_addr == A_IRQ_MOD_HOLDOFF) begin
        mod_holdoff_r <= 24'(merge(32'(mod_holdoff_r), write_data, write_strb));
      end
      if (ring_write && write_addr == A_RING_BASE_LO) begin
        ring_base_lo_r <= base_lo_merged;
      end
      if (ring_write && write_addr == A_RING_BASE_HI) begin
        ring_base_hi_r <= base_hi_merged;
      end
      if (ring_write && write_addr == A_RING_SLOTS) begin
        ring_slots_r <= slots_merged;
      end
      if (ring_write && write_addr == A_RING_SLOT_SHIFT) begin
        ring_shift_r <= shift_merged;
      end

      if (ring_write) begin
        ring_consumer_r <= '0;
      end else if (write_effect && write_addr == A_RING_CONSUMER) begin
        ring_consumer_r <= 16'(merge(32'(ring_consumer_r), write_data, write_strb));
      end

      if (i_header_error) begin
        ring_err_slot_r  <= i_header_error_slot;
        ring_err_valid_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_enable          = enable_r;
  assign o_commit_pending  = commit_r;
  assign o_active_bank     = active_r;
  assign o_bank_gen        = bank_gen_r;
  assign o_ring_base       = {ring_base_hi_r, ring_base_lo_r};
  assign o_ring_slots      = ring_slots_r;
  assign o_ring_slot_shift = ring_shift_r;
  assign o_ring_consumer   = ring_consumer_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && o_axil_bresp == $past(
      o_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && o_axil_rdata == $past(
      o_axil_rdata
  ));

  a_swap_needs_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> commit_r);

  a_ring_writes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_write |=> !ring_write);

  a_ring_in_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_pages(
      ring_slots_r, ring_shift_r
  ) + {1'b0, ring_base_hi_r, ring_base_lo_r[31:RING_PAGE_SHIFT]} <= RING_ALL_PAGES);

  a_one_read_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(table_read_valid && ar_fire && read_decode.kind != K_TABLE));
`endif

endmodule
