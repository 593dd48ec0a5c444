// ============================================================================
// gmb_regs_banks.sv  Banked configuration registers of both banks
// ============================================================================

module gmb_regs_banks
  import gmb_pkg::*;
#(
    parameter  int NUM_STREAMS   = 4,
    localparam int NUM_CHANNELS  = NUM_STREAMS * LANES_PER_STREAM,
    localparam int CHANNEL_WIDTH = $clog2(NUM_CHANNELS),
    localparam int TPF_WIDTH     = 13
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_shadow,
    input logic i_active,

    // Host writes of the shadow bank
    input  logic                            i_bank_write,
    input  logic [                     3:0] i_bank_index,
    input  logic                            i_channel_write,
    input  logic [       CHANNEL_WIDTH-1:0] i_channel_index,
    input  logic                            i_coeff_write,
    input  logic [IQ_COEFF_INDEX_WIDTH-1:0] i_coeff_index,
    input  logic [                    31:0] i_write_data,
    input  logic [                     3:0] i_write_strb,
    output logic                            o_channel_pending,

    // Host reads of the shadow bank
    input  logic [              3:0] i_read_bank_index,
    input  logic [CHANNEL_WIDTH-1:0] i_read_channel_index,
    input  logic [  IQ_MAX_TAPS-1:0] i_read_coeff_select,
    output logic [             31:0] o_read_bank_value,
    output logic [             31:0] o_read_channel_value,
    output logic [             31:0] o_read_coeff_value,

    // Both banks
    output logic      [SAMPLE_INDEX_WIDTH-1:0] o_window_len  [2],
    output logic      [         TPF_WIDTH-1:0] o_tx_per_frame[2],
    output logic      [    AXI_ADDR_WIDTH-1:0] o_frame_table [2],
    output logic      [       PITCH_WIDTH-1:0] o_pitch       [2],
    output logic                               o_format      [2],
    output logic      [      NUM_CHANNELS-1:0] o_dead        [2],
    output iq_bank_t                           o_iq_bank     [2],
    output iq_table_t                          o_iq_coeff    [2],
    output logic      [   LINE_MODE_WIDTH-1:0] o_line_mode   [2],

    // Channel configuration of the active bank
    output logic        [ REMAP_WIDTH-1:0] o_remap [NUM_CHANNELS],
    output logic signed [SAMPLE_WIDTH-1:0] o_offset[NUM_CHANNELS]
);

  // Register index within the bank, byte offset / 4
  localparam logic [3:0] R_WINDOW_LEN = 4'd0;
  localparam logic [3:0] R_TX_PER_FRAME = 4'd1;
  localparam logic [3:0] R_FRAME_TABLE_LO = 4'd2;
  localparam logic [3:0] R_FRAME_TABLE_HI = 4'd3;
  localparam logic [3:0] R_PITCH = 4'd4;
  localparam logic [3:0] R_FORMAT = 4'd5;
  localparam logic [3:0] R_IQ_CTRL = 4'd6;
  localparam logic [3:0] R_IQ_PHASE_INC = 4'd7;
  localparam logic [3:0] R_LINE_MODE = 4'd8;

  typedef struct packed {
    logic                           dead;
    logic signed [SAMPLE_WIDTH-1:0] offset;
    logic [REMAP_WIDTH-1:0]         lane;
  } channel_t;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic [31:0] channel_word(input channel_t channel);
    return {2'b00, channel.offset, 7'd0, channel.dead, 4'd0, channel.lane};
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic      [SAMPLE_INDEX_WIDTH-1:0]                   window_len_r    [2];
  logic      [         TPF_WIDTH-1:0]                   tx_per_frame_r  [2];
  logic      [                  31:0]                   frame_table_lo_r[2];
  logic      [                   7:0]                   frame_table_hi_r[2];
  logic      [       PITCH_WIDTH-1:0]                   pitch_r         [2];
  logic                                                 format_r        [2];
  iq_bank_t                                             iq_bank_r       [2];
  logic      [   LINE_MODE_WIDTH-1:0]                   line_mode_r     [2];
  // Packed so that synthesis keeps both banks as registers and does not infer
  // one memory over the size limit of the flow.
  channel_t  [                   1:0][NUM_CHANNELS-1:0] channel_r;
  iq_table_t [                   1:0]                   coeff_r;

  // A channel word is written one cycle after the host write is performed,
  // from registers, to keep the address decode off the write enables of
  // every channel. The response of a write is taken before the next write
  // is accepted, so no write can meet a pending one.
  logic                                                 channel_write_r;
  logic                                                 channel_bank_r;
  logic      [     CHANNEL_WIDTH-1:0]                   channel_index_r;
  logic      [                  31:0]                   channel_data_r;
  logic      [                   3:0]                   channel_strb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      channel_write_r <= 1'b0;
      channel_bank_r  <= 1'b0;
      channel_index_r <= '0;
      channel_data_r  <= '0;
      channel_strb_r  <= '0;
    end else begin
      channel_write_r <= i_channel_write;
      if (i_channel_write) begin
        channel_bank_r  <= i_shadow;
        channel_index_r <= i_channel_index;
        channel_data_r  <= i_write_data;
        channel_strb_r  <= i_write_strb;
      end
    end
  end

  assign o_channel_pending = channel_write_r;

  // Channel word fields
  logic     [31:0] channel_merged;
  channel_t        channel_written;
  logic            unused_channel_bits;

  assign channel_merged = merge(
      channel_word(channel_r[channel_bank_r][channel_index_r]), channel_data_r, channel_strb_r
  );
  assign channel_written.lane = channel_merged[REMAP_WIDTH-1:0];
  assign channel_written.dead = channel_merged[8];
  assign channel_written.offset = channel_merged[16+:SAMPLE_WIDTH];
  assign unused_channel_bits = ^{channel_merged[31:30], channel_merged[15:9], channel_merged[7:4]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < 2; b++) begin
        window_len_r[b]     <= SAMPLE_INDEX_WIDTH'(MIN_WINDOW);
        tx_per_frame_r[b]   <= TPF_WIDTH'(1);
        frame_table_lo_r[b] <= '0;
        frame_table_hi_r[b] <= '0;
        pitch_r[b]          <= PITCH_WIDTH'(16);
        format_r[b]         <= 1'b0;
        iq_bank_r[b]        <= '0;
        line_mode_r[b]      <= '0;
        for (int g = 0; g < NUM_CHANNELS; g++) begin
          channel_r[b][g].lane   <= REMAP_WIDTH'(g % LANES_PER_STREAM);
          channel_r[b][g].dead   <= 1'b0;
          channel_r[b][g].offset <= '0;
        end
      end
    end else begin
      if (i_bank_write) begin
        case (i_bank_index)
          R_WINDOW_LEN: begin
            window_len_r[i_shadow] <=
                SAMPLE_INDEX_WIDTH'(merge(32'(window_len_r[i_shadow]), i_write_data, i_write_strb));
          end
          R_TX_PER_FRAME: begin
            tx_per_frame_r[i_shadow] <=
                TPF_WIDTH'(merge(32'(tx_per_frame_r[i_shadow]), i_write_data, i_write_strb));
          end
          R_FRAME_TABLE_LO: begin
            frame_table_lo_r[i_shadow] <=
                merge(frame_table_lo_r[i_shadow], i_write_data, i_write_strb);
          end
          R_FRAME_TABLE_HI: begin
            frame_table_hi_r[i_shadow] <=
                8'(merge(32'(frame_table_hi_r[i_shadow]), i_write_data, i_write_strb));
          end
          R_PITCH: begin
            pitch_r[i_shadow] <=
                PITCH_WIDTH'(merge(32'(pitch_r[i_shadow]), i_write_data, i_write_strb));
          end
          R_FORMAT: begin
            if (i_write_strb[0]) begin
              format_r[i_shadow] <= i_write_data[0];
            end
          end
          R_IQ_CTRL: begin
            if (i_write_strb[0]) begin
              iq_bank_r[i_shadow].iq    <= i_write_data[0];
              iq_bank_r[i_shadow].decim <= i_write_data[2:1];
            end
          end
          R_IQ_PHASE_INC: begin
            for (int k = 0; k < IQ_PHASE_WIDTH / 8; k++) begin
              if (i_write_strb[k]) begin
                iq_bank_r[i_shadow].phase_inc[8*k+:8] <= i_write_data[8*k+:8];
              end
            end
          end
          R_LINE_MODE: begin
            if (i_write_strb[0]) begin
              line_mode_r[i_shadow] <= i_write_data[LINE_MODE_WIDTH-1:0];
            end
          end
          default: ;
        endcase
      end
      if (channel_write_r) begin
        channel_r[channel_bank_r][channel_index_r] <= channel_written;
      end
    end
  end

  // ==========================================================================
  // IQ coefficients
  // ==========================================================================

  // Each entry merges the strobed bytes into its own value, so a write needs
  // no read of the addressed entry. Byte 2 holds bits 17:16.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coeff_r <= '0;
    end else if (i_coeff_write) begin
      for (int k = 0; k < IQ_MAX_TAPS; k++) begin
        if (i_coeff_index == IQ_COEFF_INDEX_WIDTH'(k)) begin
          coeff_r[i_shadow][k] <= IQ_COEFF_WIDTH'(
              merge({(32 - IQ_COEFF_WIDTH)'(0), coeff_r[i_shadow][k]}, i_write_data, i_write_strb));
        end
      end
    end
  end

  // One-hot entry first, then the bank
  iq_coeff_t coeff_read[2];
  iq_coeff_t coeff_shadow;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      coeff_read[b] = '0;
      for (int k = 0; k < IQ_MAX_TAPS; k++) begin
        coeff_read[b] |= coeff_r[b][k] & {IQ_COEFF_WIDTH{i_read_coeff_select[k]}};
      end
    end
  end

  assign coeff_shadow = coeff_read[i_shadow];
  assign o_read_coeff_value = {
    {(32 - IQ_COEFF_WIDTH) {coeff_shadow[IQ_COEFF_WIDTH-1]}}, coeff_shadow
  };

  // ==========================================================================
  // Reads and outputs
  // ==========================================================================

  iq_bank_t shadow_iq;

  assign shadow_iq = iq_bank_r[i_shadow];

  always_comb begin
    case (i_read_bank_index)
      R_WINDOW_LEN:     o_read_bank_value = 32'(window_len_r[i_shadow]);
      R_TX_PER_FRAME:   o_read_bank_value = 32'(tx_per_frame_r[i_shadow]);
      R_FRAME_TABLE_LO: o_read_bank_value = frame_table_lo_r[i_shadow];
      R_FRAME_TABLE_HI: o_read_bank_value = 32'(frame_table_hi_r[i_shadow]);
      R_PITCH:          o_read_bank_value = 32'(pitch_r[i_shadow]);
      R_FORMAT:         o_read_bank_value = 32'(format_r[i_shadow]);
      R_IQ_CTRL:        o_read_bank_value = {29'd0, shadow_iq.decim, shadow_iq.iq};
      R_IQ_PHASE_INC:   o_read_bank_value = 32'(shadow_iq.phase_inc);
      R_LINE_MODE:      o_read_bank_value = 32'(line_mode_r[i_shadow]);
      default:          o_read_bank_value = '0;
    endcase
  end

  assign o_read_channel_value = channel_word(channel_r[i_shadow][i_read_channel_index]);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      o_window_len[b]   = window_len_r[b];
      o_tx_per_frame[b] = tx_per_frame_r[b];
      o_frame_table[b]  = {frame_table_hi_r[b], frame_table_lo_r[b]};
      o_pitch[b]        = pitch_r[b];
      o_format[b]       = format_r[b];
      o_iq_bank[b]      = iq_bank_r[b];
      o_iq_coeff[b]     = coeff_r[b];
      o_line_mode[b]    = line_mode_r[b];
      for (int g = 0; g < NUM_CHANNELS; g++) begin
        o_dead[b][g] = channel_r[b][g].dead;
      end
    end
    for (int g = 0; g < NUM_CHANNELS; g++) begin
      o_remap[g]  = channel_r[i_active][g].lane;
      o_offset[g] = channel_r[i_active][g].offset;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_bank_write && i_channel_write));

  a_channel_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      channel_write_r |-> !i_bank_write && !i_channel_write);

  a_channel_bank_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      channel_write_r |-> channel_bank_r == i_shadow);

  a_coeff_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_coeff_write |-> !i_bank_write && !i_channel_write && !channel_write_r);
`endif

endmodule
