// ============================================================================
// gmb_regs_read.sv  AXI4-Lite read channel and register read mux
// ============================================================================

module gmb_regs_read
  import gmb_pkg::*;
  import gmb_regs_pkg::*;
#(
    parameter  int NUM_STREAMS  = 4,
    localparam int NUM_CHANNELS = NUM_STREAMS * LANES_PER_STREAM,
    localparam int NUM_SLICES   = NUM_STREAMS * SLICES_PER_STREAM,
    localparam int NUM_COUNTERS = NUM_GLOBAL_COUNTERS + 2 * NUM_STREAMS + 2,
    localparam int GEN_WIDTH    = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite read channels
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [15:0] i_axil_araddr,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    // Held read address, its decode and the read itself
    output logic                    o_read_accept,
    output logic  [           15:0] o_read_addr,
    input  logic                    i_read_hold,
    output logic                    o_read_go,
    output logic                    o_read_decoding,
    input  kind_e                   i_read_kind,
    output logic  [IQ_MAX_TAPS-1:0] o_read_coeff_select,

    // Table reads in progress
    input logic                          i_table_read_busy,
    input logic                          i_table_read_valid,
    input logic [DEPTH_WEIGHT_WIDTH-1:0] i_table_read_data,

    // Register values
    input logic                      i_enable,
    input logic                      i_commit,
    input logic [               6:0] i_status,
    input logic [     GEN_WIDTH-1:0] i_bank_gen,
    input logic [TX_INDEX_WIDTH-1:0] i_last_tx,
    input logic [   FRAME_WIDTH-1:0] i_frame,
    input logic [   CAUSE_COUNT-1:0] i_irq_status,
    input logic [   CAUSE_COUNT-1:0] i_irq_enable,
    input logic [              15:0] i_mod_count,
    input logic [              23:0] i_mod_holdoff,
    input logic [              31:0] i_ring_base_lo,
    input logic [               7:0] i_ring_base_hi,
    input logic [              15:0] i_ring_slots,
    input logic [               4:0] i_ring_slot_shift,
    input logic                      i_ring_clear,
    input logic [              15:0] i_ring_producer,
    input logic [              15:0] i_ring_consumer,
    input logic [              15:0] i_ring_err_slot,
    input logic                      i_ring_err_valid,
    input logic [  STICKY_COUNT-1:0] i_sticky,
    input logic [              31:0] i_issued_lo,
    input logic [              15:0] i_issued_latch,
    input logic [              31:0] i_iq_ops_lo,
    input logic [              31:0] i_iq_ops_latch,
    input logic [              31:0] i_counter        [NUM_COUNTERS],
    input logic [              31:0] i_bank_value,
    input logic [              31:0] i_channel_value,
    input logic [              31:0] i_coeff_value
);

  localparam logic [31:0] BUILD_WORD = {15'd0, 5'(NUM_SLICES), 4'(NUM_STREAMS), 8'(NUM_CHANNELS)};
  localparam int C_MISSING = NUM_GLOBAL_COUNTERS;
  localparam int C_EXTRA = C_MISSING + NUM_STREAMS;
  localparam int C_IQ_SAT = C_EXTRA + NUM_STREAMS;
  localparam int C_LOST_COMP = C_IQ_SAT + 1;

  logic        ar_held_r;
  logic [15:0] ar_addr_r;
  logic        r_valid_r;
  logic [31:0] r_data_r;
  logic [ 1:0] r_resp_r;
  logic [31:0] read_value;
  logic        ar_fire;
  logic        read_go;
  logic        coeff_decoding;

  // Counters seen through a power-of-two view for the read mux
  logic [31:0] counter_view   [32];

  always_comb begin
    for (int k = 0; k < 32; k++) begin
      counter_view[k] = (k < NUM_COUNTERS) ? i_counter[k%NUM_COUNTERS] : '0;
    end
  end

  // The address is held in a register and read in a later cycle, so the
  // decode and the read mux start from a register.
  assign o_axil_arready = i_rst_n && !ar_held_r && !r_valid_r && !i_table_read_busy;
  assign ar_fire        = i_axil_arvalid && o_axil_arready;
  assign read_go        = ar_held_r && !i_read_hold && !coeff_decoding;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held_r <= 1'b0;
      ar_addr_r <= '0;
    end else if (ar_fire) begin
      ar_held_r <= 1'b1;
      ar_addr_r <= i_axil_araddr;
    end else if (read_go) begin
      ar_held_r <= 1'b0;
    end
  end

  // Coefficient select
  //
  // An IQ_COEFF read spends its first held cycle decoding the held address
  // into a one-hot select and is read in the next, because a 64-way select
  // by address bits and then the bank left no margin in the read cycle of
  // the large build. The select is zero for every other address and changes
  // only on the way into or out of a coefficient read.
  logic [IQ_MAX_TAPS-1:0] coeff_select_r;
  logic                   coeff_decoded_r;
  logic                   coeff_read;

  assign coeff_read     = i_read_kind == K_COEFF;
  assign coeff_decoding = ar_held_r && coeff_read && !coeff_decoded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coeff_decoded_r <= 1'b0;
      coeff_select_r  <= '0;
    end else begin
      coeff_decoded_r <= coeff_decoding || (coeff_decoded_r && !read_go);
      if (ar_held_r && !coeff_decoded_r && (coeff_read || coeff_select_r != '0)) begin
        coeff_select_r <= coeff_read ? IQ_MAX_TAPS'(1) << ar_addr_r[7:2] : '0;
      end
    end
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================

  always_comb begin
    logic [15:0] addr;
    addr       = ar_addr_r;
    read_value = '0;
    case (i_read_kind)
      K_GLOBAL: begin
        case (addr)
          A_ID:              read_value = BLOCK_ID;
          A_BUILD:           read_value = BUILD_WORD;
          A_CTRL:            read_value = 32'(i_enable);
          A_COMMIT:          read_value = 32'(i_commit);
          A_STATUS:          read_value = 32'(i_status);
          A_BANK_GEN:        read_value = 32'(i_bank_gen);
          A_LAST_TX:         read_value = 32'(i_last_tx);
          A_FRAME:           read_value = 32'(i_frame);
          A_IRQ_STATUS:      read_value = 32'(i_irq_status);
          A_IRQ_ENABLE:      read_value = 32'(i_irq_enable);
          A_IRQ_MOD_COUNT:   read_value = 32'(i_mod_count);
          A_IRQ_MOD_HOLDOFF: read_value = 32'(i_mod_holdoff);
          A_RING_BASE_LO:    read_value = i_ring_base_lo;
          A_RING_BASE_HI:    read_value = 32'(i_ring_base_hi);
          A_RING_SLOTS:      read_value = 32'(i_ring_slots);
          A_RING_SLOT_SHIFT: read_value = 32'(i_ring_slot_shift);
          A_RING_PRODUCER:   read_value = i_ring_clear ? '0 : 32'(i_ring_producer);
          A_RING_CONSUMER:   read_value = 32'(i_ring_consumer);
          A_RING_ERR_SLOT:   read_value = {i_ring_err_valid, 15'd0, i_ring_err_slot};
          A_STICKY_ERR:      read_value = 32'(i_sticky);
          A_ISSUED_LO:       read_value = i_issued_lo;
          A_ISSUED_HI:       read_value = 32'(i_issued_latch);
          A_CNT_IQ_SAT:      read_value = i_counter[C_IQ_SAT];
          A_IQ_OPS_LO:       read_value = i_iq_ops_lo;
          A_IQ_OPS_HI:       read_value = i_iq_ops_latch;
          A_CNT_LOST_COMP:   read_value = i_counter[C_LOST_COMP];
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
        read_value = i_bank_value;
      end
      K_CHANNEL: begin
        read_value = i_channel_value;
      end
      K_COEFF: begin
        read_value = i_coeff_value;
      end
      default: read_value = '0;
    endcase
  end

  // ==========================================================================
  // Read response
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      r_data_r  <= '0;
      r_resp_r  <= RESP_OKAY;
    end else begin
      if (o_axil_rvalid && i_axil_rready) begin
        r_valid_r <= 1'b0;
      end

      if (read_go && i_read_kind != K_TABLE && i_read_kind != K_UPPER) begin
        r_valid_r <= 1'b1;
        r_data_r  <= read_value;
        r_resp_r  <= (i_read_kind == K_NONE) ? RESP_SLVERR : RESP_OKAY;
      end

      if (i_table_read_valid) begin
        r_valid_r <= 1'b1;
        r_data_r  <= 32'(i_table_read_data);
        r_resp_r  <= RESP_OKAY;
      end
    end
  end

  assign o_axil_rvalid       = i_rst_n && r_valid_r;
  assign o_axil_rdata        = r_data_r;
  assign o_axil_rresp        = r_resp_r;
  assign o_read_accept       = ar_fire;
  assign o_read_addr         = ar_addr_r;
  assign o_read_go           = read_go;
  assign o_read_decoding     = coeff_decoding;
  assign o_read_coeff_select = coeff_select_r;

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

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && o_axil_rdata == $past(
      o_axil_rdata
  ));

  a_one_read_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_table_read_valid && read_go && i_read_kind != K_TABLE && i_read_kind != K_UPPER));

  a_coeff_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      read_go && coeff_read |-> coeff_decoded_r &&
      coeff_select_r == IQ_MAX_TAPS'(1) << ar_addr_r[7:2]);

  a_coeff_select_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r) ar_held_r && $past(
      ar_held_r
  ) && !coeff_read |-> coeff_select_r == '0);

  a_coeff_decode_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      coeff_decoding |=> !coeff_decoding && ar_held_r);

  a_one_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r) ar_held_r |-> !r_valid_r);
`endif

endmodule
