// ============================================================================
// gmb_regs.sv  AXI4-Lite registers, banks, interrupts and counters
// ============================================================================

module gmb_regs
  import gmb_pkg::*;
  import gmb_regs_pkg::*;
#(
    parameter  int NUM_STREAMS  = 4,
    localparam int NUM_CHANNELS = NUM_STREAMS * LANES_PER_STREAM,
    localparam int NUM_SLICES   = NUM_STREAMS * SLICES_PER_STREAM,
    localparam int GEN_WIDTH    = 16,
    localparam int TPF_WIDTH    = 13,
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
    output logic                               o_enable,
    output logic                               o_commit_pending,
    output logic                               o_active_bank,
    output logic      [         GEN_WIDTH-1:0] o_bank_gen,
    output logic      [SAMPLE_INDEX_WIDTH-1:0] o_window_len    [2],
    output logic      [         TPF_WIDTH-1:0] o_tx_per_frame  [2],
    output logic      [    AXI_ADDR_WIDTH-1:0] o_frame_table   [2],
    output logic      [       PITCH_WIDTH-1:0] o_pitch         [2],
    output logic                               o_format        [2],
    output logic      [      NUM_CHANNELS-1:0] o_dead          [2],
    output iq_bank_t                           o_iq_bank       [2],
    output iq_table_t                          o_iq_coeff      [2],
    output logic      [   LINE_MODE_WIDTH-1:0] o_line_mode     [2],

    // Channel configuration of the active bank
    output logic        [ REMAP_WIDTH-1:0] o_remap [NUM_CHANNELS],
    output logic signed [SAMPLE_WIDTH-1:0] o_offset[NUM_CHANNELS],

    // Corrector tables
    input  logic                             i_table_req,
    input  logic                             i_table_bank,
    input  logic [           TABLE_ADDR-1:0] i_table_addr,
    output logic [   DEPTH_WEIGHT_WIDTH-1:0] o_table_data,
    input  logic                             i_upper_req,
    input  logic                             i_upper_bank,
    input  logic [UPPER_GAIN_ADDR_WIDTH-1:0] i_upper_addr,
    output logic [     UPPER_GAIN_WIDTH-1:0] o_upper_data,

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

    // IQ demodulator
    input logic [REGS_IQ_STEP_WIDTH-1:0] i_iq_ops_increment,
    input logic [REGS_IQ_STEP_WIDTH-1:0] i_iq_sat_increment,

    // Corrector
    input logic [LOST_COUNT_WIDTH-1:0] i_lost_comp_count,

    // Output DMA
    input logic        i_record_done,
    input logic        i_line_drop_event,
    input logic        i_bus_error_event,
    input logic        i_header_error,
    input logic [15:0] i_header_error_slot
);

  localparam int GAIN_ENTRIES = NUM_LINES * TABLE_POINTS;

  // Counters in register order, then the stream counters, CNT_IQ_SAT and
  // CNT_LOST_COMP
  localparam int C_MISSING = NUM_GLOBAL_COUNTERS;
  localparam int C_EXTRA = C_MISSING + NUM_STREAMS;
  localparam int C_IQ_SAT = C_EXTRA + NUM_STREAMS;
  localparam int C_LOST_COMP = C_IQ_SAT + 1;
  localparam int NUM_COUNTERS = C_LOST_COMP + 1;

  // ==========================================================================
  // Address decode
  // ==========================================================================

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
      end else if (addr >= A_CNT_IQ_SAT && addr <= A_CNT_LOST_COMP) begin
        result.kind = K_GLOBAL;
      end else if (addr >= A_WINDOW_LEN && addr <= A_LINE_MODE) begin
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
      end else if (addr >= A_IQ_COEFF && addr < A_IQ_COEFF + 16'(4 * IQ_MAX_TAPS)) begin
        result.kind  = K_COEFF;
        result.index = TABLE_ADDR'(addr[7:2]);
      end else if (addr >= A_UPPER_GAIN && addr < A_UPPER_GAIN + 16'(4 * UPPER_GAIN_ENTRIES)) begin
        result.kind = K_UPPER;
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  logic                    enable_r;
  logic                    commit_r;
  logic                    active_r;
  logic [   GEN_WIDTH-1:0] bank_gen_r;
  logic [ CAUSE_COUNT-1:0] irq_status;
  logic [ CAUSE_COUNT-1:0] irq_enable_r;
  logic [            15:0] mod_count_r;
  logic [            23:0] mod_holdoff_r;
  logic [STICKY_COUNT-1:0] sticky;
  logic [            31:0] counter            [NUM_COUNTERS];

  logic                    shadow;
  logic                    locked;
  logic [            31:0] bank_read_value;
  logic [            31:0] channel_read_value;
  logic [            31:0] coeff_read_value;
  logic [ IQ_MAX_TAPS-1:0] read_coeff_select;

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
  logic           write_behind_read;
  logic           write_open;
  logic           unused_prot;

  // Address, data and strobes are taken into registers and decoded in the
  // next cycle, so no port reaches the decode or a write enable.
  assign unused_prot    = ^{i_axil_awprot, i_axil_arprot};
  assign o_axil_awready = i_rst_n && !aw_held_r && !b_valid_r;
  assign o_axil_wready  = i_rst_n && !w_held_r && !b_valid_r;
  assign aw_fire        = i_axil_awvalid && o_axil_awready;
  assign w_fire         = i_axil_wvalid && o_axil_wready;
  assign write_addr     = aw_addr_r;
  assign write_data     = w_data_r;
  assign write_strb     = w_strb_r;
  assign write_decode   = decode(write_addr);
  assign write_ready    = aw_held_r && w_held_r;
  assign write_open     = write_ready && !write_behind_read;
  assign write_go       = write_open && !table_write_blocked;

  // Pipeline idle, no window between acceptance and the ring
  logic pipeline_idle;

  assign pipeline_idle = !i_recording && (i_bank_busy == '0) && i_dma_idle;

  // Ring geometry only while disabled and idle and within range, banked
  // fields only while the shadow bank is unlocked. The range checks of the
  // written value gate the ring registers and the response only, to keep
  // them off the write enables of every other register.
  logic ring_address;
  logic ring_value_ok;
  logic write_allowed;

  assign write_ok = write_allowed && (!ring_address || ring_value_ok);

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
      end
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

  assign o_axil_bvalid = i_rst_n && b_valid_r;
  assign o_axil_bresp  = b_resp_r;

  // Write strobes of one register access
  logic                   write_effect;
  logic [CAUSE_COUNT-1:0] write_bits;

  assign write_effect = write_go && write_allowed;
  assign write_bits   = CAUSE_COUNT'(write_data & strobe_mask(write_strb));

  // ==========================================================================
  // Corrector table RAMs
  // ==========================================================================

  logic                             ar_fire;
  logic                             read_go;
  logic                             read_decoding;
  logic                             read_hold;
  logic                             read_behind_write_r;
  logic    [                  15:0] read_addr;
  decode_t                          read_decode;
  logic                             table_read_busy;
  logic                             channel_write_pending;
  logic                             table_read_valid;
  logic    [DEPTH_WEIGHT_WIDTH-1:0] table_read_data;

  assign read_decode = decode(read_addr);

  // A read waits for a channel word still being written and for a write
  // accepted before it that the tables still hold back, so that it returns
  // every earlier write. A write accepted with it is not waited for.
  assign read_hold = channel_write_pending || (read_behind_write_r && write_ready);

  // An IQ_COEFF write accepted with an IQ_COEFF read waits out the cycle in
  // which the read decodes its address, so that the read still returns the
  // value from before the write. A CHANNEL word written a cycle late would
  // hold the read, so a CHANNEL write waits too. Other writes keep their
  // timing, and a refused write has no effect to order.
  assign write_behind_read = read_decoding && !read_behind_write_r &&
      (write_decode.kind == K_COEFF || write_decode.kind == K_CHANNEL) && write_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_behind_write_r <= 1'b0;
    end else if (ar_fire) begin
      read_behind_write_r <= write_ready && !write_go;
    end else if (write_go) begin
      read_behind_write_r <= 1'b0;
    end
  end

  gmb_regs_table u_table (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_shadow(shadow),
      .i_table_req(i_table_req),
      .i_table_bank(i_table_bank),
      .i_table_addr(i_table_addr),
      .o_table_data(o_table_data),
      .i_upper_req(i_upper_req),
      .i_upper_bank(i_upper_bank),
      .i_upper_addr(i_upper_addr),
      .o_upper_data(o_upper_data),
      .i_read_start(read_go && (read_decode.kind == K_TABLE || read_decode.kind == K_UPPER)),
      .i_read_index(read_decode.index),
      .i_read_upper(read_decode.kind == K_UPPER),
      .i_read_entry(read_addr[UPPER_ENTRY_WIDTH+1:2]),
      .o_read_busy(table_read_busy),
      .o_read_valid(table_read_valid),
      .o_read_data(table_read_data),
      .i_write_request(write_ready && write_allowed && (write_decode.kind == K_TABLE ||
                                                        write_decode.kind == K_UPPER)),
      .i_write_index(write_decode.index),
      .i_write_upper(write_decode.kind == K_UPPER),
      .i_write_entry(write_addr[UPPER_ENTRY_WIDTH+1:2]),
      .i_write_data(write_data),
      .i_write_strb(write_strb),
      .o_write_blocked(table_write_blocked),
      .i_write_go(write_effect && (write_decode.kind == K_TABLE || write_decode.kind == K_UPPER)),
      .i_write_done(write_go)
  );

  // ==========================================================================
  // Ring geometry
  // ==========================================================================

  logic [31:0] ring_base_lo;
  logic [ 7:0] ring_base_hi;
  logic [15:0] ring_err_slot;
  logic        ring_err_valid;

  gmb_regs_ring u_ring (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_write_addr       (write_addr),
      .i_write_data       (write_data),
      .i_write_strb       (write_strb),
      .i_write_effect     (write_effect),
      .o_ring_address     (ring_address),
      .o_ring_value_ok    (ring_value_ok),
      .i_header_error     (i_header_error),
      .i_header_error_slot(i_header_error_slot),
      .o_ring_base_lo     (ring_base_lo),
      .o_ring_base_hi     (ring_base_hi),
      .o_ring_slots       (o_ring_slots),
      .o_ring_slot_shift  (o_ring_slot_shift),
      .o_ring_consumer    (o_ring_consumer),
      .o_ring_err_slot    (ring_err_slot),
      .o_ring_err_valid   (ring_err_valid),
      .o_ring_clear       (o_ring_clear)
  );

  assign o_ring_base = {ring_base_hi, ring_base_lo};

  // ==========================================================================
  // AXI4-Lite read channel
  // ==========================================================================

  logic [15:0] issued_latch;
  logic [31:0] issued_lo;
  logic [31:0] iq_ops_latch;
  logic [31:0] iq_ops_lo;
  logic [ 6:0] status;

  assign status = {
    pipeline_idle, i_tick_locked, i_dma_idle, active_r, commit_r, locked, i_recording
  };

  gmb_regs_read #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_read (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_axil_arvalid     (i_axil_arvalid),
      .o_axil_arready     (o_axil_arready),
      .i_axil_araddr      (i_axil_araddr),
      .o_axil_rvalid      (o_axil_rvalid),
      .i_axil_rready      (i_axil_rready),
      .o_axil_rdata       (o_axil_rdata),
      .o_axil_rresp       (o_axil_rresp),
      .o_read_accept      (ar_fire),
      .o_read_addr        (read_addr),
      .i_read_hold        (read_hold),
      .o_read_go          (read_go),
      .o_read_decoding    (read_decoding),
      .i_read_kind        (read_decode.kind),
      .o_read_coeff_select(read_coeff_select),
      .i_table_read_busy  (table_read_busy),
      .i_table_read_valid (table_read_valid),
      .i_table_read_data  (table_read_data),
      .i_enable           (enable_r),
      .i_commit           (commit_r),
      .i_status           (status),
      .i_bank_gen         (bank_gen_r),
      .i_last_tx          (i_last_tx),
      .i_frame            (i_frame),
      .i_irq_status       (irq_status),
      .i_irq_enable       (irq_enable_r),
      .i_mod_count        (mod_count_r),
      .i_mod_holdoff      (mod_holdoff_r),
      .i_ring_base_lo     (ring_base_lo),
      .i_ring_base_hi     (ring_base_hi),
      .i_ring_slots       (o_ring_slots),
      .i_ring_slot_shift  (o_ring_slot_shift),
      .i_ring_clear       (o_ring_clear),
      .i_ring_producer    (i_ring_producer),
      .i_ring_consumer    (o_ring_consumer),
      .i_ring_err_slot    (ring_err_slot),
      .i_ring_err_valid   (ring_err_valid),
      .i_sticky           (sticky),
      .i_issued_lo        (issued_lo),
      .i_issued_latch     (issued_latch),
      .i_iq_ops_lo        (iq_ops_lo),
      .i_iq_ops_latch     (iq_ops_latch),
      .i_counter          (counter),
      .i_bank_value       (bank_read_value),
      .i_channel_value    (channel_read_value),
      .i_coeff_value      (coeff_read_value)
  );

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

  // A coefficient write never waits for the tables, so it takes effect when
  // it is ready and not held behind a coefficient read. The write enables of
  // the 128 entries are decoded without the table arbitration to keep it off
  // their path.
  logic coeff_write;

  assign coeff_write = write_open && !locked && write_decode.kind == K_COEFF;

  gmb_regs_banks #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_banks (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_shadow            (shadow),
      .i_active            (active_r),
      .i_bank_write        (write_effect && write_decode.kind == K_BANK),
      .i_bank_index        (write_addr[5:2]),
      .i_channel_write     (write_effect && write_decode.kind == K_CHANNEL),
      .i_channel_index     (write_decode.index[$clog2(NUM_CHANNELS)-1:0]),
      .i_coeff_write       (coeff_write),
      .i_coeff_index       (write_decode.index[IQ_COEFF_INDEX_WIDTH-1:0]),
      .i_write_data        (write_data),
      .i_write_strb        (write_strb),
      .o_channel_pending   (channel_write_pending),
      .i_read_bank_index   (read_addr[5:2]),
      .i_read_channel_index(read_decode.index[$clog2(NUM_CHANNELS)-1:0]),
      .i_read_coeff_select (read_coeff_select),
      .o_read_bank_value   (bank_read_value),
      .o_read_channel_value(channel_read_value),
      .o_read_coeff_value  (coeff_read_value),
      .o_window_len        (o_window_len),
      .o_tx_per_frame      (o_tx_per_frame),
      .o_frame_table       (o_frame_table),
      .o_pitch             (o_pitch),
      .o_format            (o_format),
      .o_dead              (o_dead),
      .o_iq_bank           (o_iq_bank),
      .o_iq_coeff          (o_iq_coeff),
      .o_line_mode         (o_line_mode),
      .o_remap             (o_remap),
      .o_offset            (o_offset)
  );

  // ==========================================================================
  // Events, counters and interrupts
  // ==========================================================================

  logic [ CAUSE_COUNT-1:0] irq_clear;
  logic [STICKY_COUNT-1:0] sticky_clear;
  logic [NUM_COUNTERS-1:0] counter_clear;
  logic                    issued_clear;
  logic                    iq_ops_clear;

  // The clears take write_open rather than write_effect. A clearing address
  // is a global register outside the ring, so it is always allowed and never
  // held behind a read, and write_open holds for it in each cycle in which
  // it is ready. The clears are decoded from the address alone to keep the
  // port decode off the counter path, and a_clear_takes_effect checks that
  // the write takes effect in the same cycle.
  assign irq_clear = (write_open && write_addr == A_IRQ_STATUS) ? write_bits : '0;
  assign sticky_clear = (write_open && write_addr == A_STICKY_ERR) ? write_bits[STICKY_COUNT-1:0] : '0;
  assign issued_clear = write_open && write_addr == A_ISSUED_HI;
  assign iq_ops_clear = write_open && write_addr == A_IQ_OPS_HI;

  always_comb begin
    for (int k = 0; k < NUM_GLOBAL_COUNTERS; k++) begin
      counter_clear[k] = (write_open && write_addr == A_COUNTERS + 16'(4 * k));
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      counter_clear[C_MISSING+s] = (write_open && write_addr == A_CNT_MISSING + 16'(4 * s));
      counter_clear[C_EXTRA+s]   = (write_open && write_addr == A_CNT_EXTRA + 16'(4 * s));
    end
    counter_clear[C_IQ_SAT] = (write_open && write_addr == A_CNT_IQ_SAT);
    counter_clear[C_LOST_COMP] = (write_open && write_addr == A_CNT_LOST_COMP);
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
      .i_iq_ops_increment      (i_iq_ops_increment),
      .i_iq_sat_increment      (i_iq_sat_increment),
      .i_lost_comp_count       (i_lost_comp_count),
      .i_record_done           (i_record_done),
      .i_line_drop_event       (i_line_drop_event),
      .i_bus_error_event       (i_bus_error_event),
      .i_mod_count             (mod_count_r),
      .i_mod_holdoff           (mod_holdoff_r),
      .i_irq_clear             (irq_clear),
      .i_sticky_clear          (sticky_clear),
      .i_counter_clear         (counter_clear),
      .i_issued_clear          (issued_clear),
      .i_issued_latch          (read_go && read_addr == A_ISSUED_LO),
      .i_iq_ops_clear          (iq_ops_clear),
      .i_iq_ops_latch          (read_go && read_addr == A_IQ_OPS_LO),
      .o_irq_status            (irq_status),
      .o_sticky                (sticky),
      .o_counter               (counter),
      .o_issued_lo             (issued_lo),
      .o_issued_latch          (issued_latch),
      .o_iq_ops_lo             (iq_ops_lo),
      .o_iq_ops_latch          (iq_ops_latch)
  );

  assign o_irq = i_rst_n && |(irq_status & irq_enable_r);

  // ==========================================================================
  // Interrupt settings
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r  <= '0;
      mod_count_r   <= 16'd1;
      mod_holdoff_r <= '0;
    end else begin
      if (write_effect && write_addr == A_IRQ_ENABLE) begin
        irq_enable_r <= CAUSE_COUNT'(merge(32'(irq_enable_r), write_data, write_strb));
      end
      if (write_effect && write_addr == A_IRQ_MOD_COUNT) begin
        mod_count_r <= 16'(merge(32'(mod_count_r), write_data, write_strb));
      end
      if (write_effect && write_addr == A_IRQ_MOD_HOLDOFF) begin
        mod_holdoff_r <= 24'(merge(32'(mod_holdoff_r), write_data, write_strb));
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_enable         = enable_r;
  assign o_commit_pending = commit_r;
  assign o_active_bank    = active_r;
  assign o_bank_gen       = bank_gen_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Checks start at the first reset, because the simulator starts from a
  // random state and can show a clock edge before the reset is driven.
  /* verilator lint_off PROCASSINIT */
  logic checking_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b1;
    end
  end

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && o_axil_bresp == $past(
      o_axil_bresp
  ));

  a_swap_needs_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> commit_r);

  a_write_one_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      aw_fire || w_fire |-> !write_go && !b_valid_r);

  a_read_after_held_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      read_behind_write_r |-> write_ready);

  a_clear_takes_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      (issued_clear || iq_ops_clear || (counter_clear != '0) || (write_open && (
      write_addr == A_IRQ_STATUS || write_addr == A_STICKY_ERR))) |-> write_effect);

  a_coeff_write_takes_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      coeff_write |-> write_effect && write_decode.kind == K_COEFF);
`endif

endmodule
