// ============================================================================
// gmb_dma_input.sv  Record state and sample packing of one DMA lane
// ============================================================================

module gmb_dma_input
  import gmb_pkg::*;
#(
    parameter int RECORD_WIDTH  = 3,
    parameter int CONTEXT_WIDTH = 3,
    parameter int CARRY_WIDTH   = 32,
    parameter int NUM_RECORDS   = LANE_RECORDS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Line tokens from the IQ demodulator
    input logic                       i_line_valid,
    input logic    [RECORD_WIDTH-1:0] i_line_record,
    input logic                       i_line_open,
    input logic                       i_line_data,
    input logic                       i_line_last,
    input out_t                       i_line_value,
    input out_t                       i_line_value_q,
    input logic                       i_line_saturated,
    input logic                       i_line_format16,
    input logic                       i_line_iq,
    input status_t                    i_line_status,
    input logic                       i_line_incomplete,

    // Allocation of this lane's open token
    input  logic                     i_allocate,
    input  logic                     i_fits,
    input  logic [CONTEXT_WIDTH-1:0] i_alloc_ctx,
    output logic                     o_format16,

    // Packed beats, one cycle after the token
    input  logic                         i_reserve,
    input  logic                         i_reserve_carry,
    output logic                         o_input_valid,
    output logic    [  RECORD_WIDTH-1:0] o_input_record,
    output logic                         o_input_last,
    output logic                         o_input_has_ctx,
    output logic    [ CONTEXT_WIDTH-1:0] o_input_ctx,
    output status_t                      o_input_status,
    output logic                         o_input_incomplete,
    output logic                         o_input_saturated,
    output logic                         o_emit,
    output logic    [AXI_DATA_WIDTH-1:0] o_beat,
    output logic                         o_emit_carry,
    output logic    [   CARRY_WIDTH-1:0] o_carry,
    output logic                         o_overflow,
    output logic                         o_line_drop,
    output logic                         o_any_record
);

  localparam int RECORD_ENTRIES = 2 ** RECORD_WIDTH;
  localparam int PACKED_WIDTH = 2 * OUT_WIDTH;

  typedef logic [CONTEXT_WIDTH-1:0] context_t;

  // Per-record input state
  logic                        rec_active_r  [RECORD_ENTRIES];
  logic                        rec_has_ctx_r [RECORD_ENTRIES];
  logic                        rec_discard_r [RECORD_ENTRIES];
  logic                        rec_format16_r[RECORD_ENTRIES];
  logic                        rec_iq_r      [RECORD_ENTRIES];
  context_t                    rec_ctx_r     [RECORD_ENTRIES];

  logic     [RECORD_WIDTH-1:0] in_record;
  logic                        in_format16;
  logic                        in_iq;
  logic                        allocate;
  logic                        fits;

  assign in_record   = i_line_record;
  assign in_format16 = i_line_open ? i_line_format16 : rec_format16_r[in_record];
  assign in_iq       = i_line_open ? i_line_iq : rec_iq_r[in_record];
  assign allocate    = i_allocate;
  assign fits        = i_fits;

  // A lone open token flagged DROPPED opens a record with no data. The
  // corrector sends one for each stored line or partial dropped at a flush.
  logic in_empty;

  assign in_empty = i_line_open && i_line_last && i_line_status[ST_DROPPED];

  // 16-bit rounding, sat_16((out + 128) >>> 8)
  function automatic logic [OUT16_WIDTH-1:0] round16(input out_t value);
    logic signed [OUT_WIDTH+1:0] round_sum;
    logic        [OUT16_WIDTH:0] rounded;
    round_sum = (OUT_WIDTH + 2)'(value) + (OUT_WIDTH + 2)'(128);
    rounded   = (OUT16_WIDTH + 1)'(round_sum >>> 8);
    if (rounded[OUT16_WIDTH] == rounded[OUT16_WIDTH-1]) begin
      return rounded[OUT16_WIDTH-1:0];
    end
    return {rounded[OUT16_WIDTH], {(OUT16_WIDTH - 1) {!rounded[OUT16_WIDTH]}}};
  endfunction

  // Sample bytes in memory order, I before Q
  logic [PACKED_WIDTH-1:0] in_sample;

  always_comb begin
    case ({
      in_iq, in_format16
    })
      2'b00:   in_sample = {{OUT_WIDTH{1'b0}}, i_line_value};
      2'b01:   in_sample = PACKED_WIDTH'(round16(i_line_value));
      2'b10:   in_sample = {i_line_value_q, i_line_value};
      default: in_sample = PACKED_WIDTH'({round16(i_line_value_q), round16(i_line_value)});
    endcase
  end

  // ==========================================================================
  // Packing stage
  // ==========================================================================

  logic                          s2_valid_r;
  logic     [  RECORD_WIDTH-1:0] s2_record_r;
  logic                          s2_open_r;
  logic                          s2_data_r;
  logic                          s2_last_r;
  logic                          s2_format16_r;
  logic                          s2_iq_r;
  logic     [  PACKED_WIDTH-1:0] s2_sample_r;
  logic                          s2_saturated_r;
  logic                          s2_keep_r;
  logic                          s2_has_ctx_r;
  logic                          s2_drop_first_r;
  context_t                      s2_ctx_r;
  status_t                       s2_status_r;
  logic                          s2_incomplete_r;
  logic                          packer_emit      [RECORD_ENTRIES];
  logic     [AXI_DATA_WIDTH-1:0] packer_beat      [RECORD_ENTRIES];
  logic                          packer_emit_carry[RECORD_ENTRIES];
  logic     [   CARRY_WIDTH-1:0] packer_carry     [RECORD_ENTRIES];
  logic                          emit;
  logic                          emit_carry;
  logic                          overflow;
  logic                          discard_now;

  // The stage valid is redundant in hardware, but the record index has no
  // reset, so without it the emit is unknown after reset in four states.
  assign emit        = s2_valid_r && packer_emit[s2_record_r];
  assign emit_carry  = s2_valid_r && packer_emit_carry[s2_record_r];
  assign overflow    = emit && (!i_reserve || (emit_carry && !i_reserve_carry));

  // Tokens of one record can come in consecutive cycles, so a token whose
  // predecessor overflows in this cycle is discarded here, before the
  // discard flag of its record is set.
  assign discard_now = overflow && (s2_record_r == in_record);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= i_line_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_line_valid) begin
      s2_record_r     <= in_record;
      s2_open_r       <= i_line_open;
      s2_data_r       <= i_line_data;
      s2_last_r       <= i_line_last;
      s2_format16_r   <= in_format16;
      s2_iq_r         <= in_iq;
      s2_sample_r     <= in_sample;
      s2_saturated_r  <= i_line_data && i_line_saturated;
      s2_status_r     <= i_line_status;
      s2_incomplete_r <= i_line_incomplete;
      if (i_line_open) begin
        s2_keep_r       <= allocate && fits && !in_empty;
        s2_has_ctx_r    <= allocate;
        s2_drop_first_r <= !(allocate && fits) || in_empty;
        s2_ctx_r        <= i_alloc_ctx;
      end else begin
        s2_keep_r       <= rec_has_ctx_r[in_record] && !rec_discard_r[in_record] && !discard_now;
        s2_has_ctx_r    <= rec_has_ctx_r[in_record];
        s2_drop_first_r <= 1'b0;
        s2_ctx_r        <= rec_ctx_r[in_record];
      end
    end
  end

  for (genvar r = NUM_RECORDS; r < RECORD_ENTRIES; r++) begin : g_spare_packer
    assign packer_emit[r]       = 1'b0;
    assign packer_beat[r]       = '0;
    assign packer_emit_carry[r] = 1'b0;
    assign packer_carry[r]      = '0;
  end

  // Packers past the six records of a four-line bank take a clock edge
  // only with a token, so a four-line transmit gives them none.
  for (genvar r = 0; r < NUM_RECORDS; r++) begin : g_packer
    logic packer_valid;
    logic packer_clk;

    assign packer_valid = s2_valid_r && s2_keep_r && (s2_record_r == RECORD_WIDTH'(r));

    if (r < LINE_RECORDS) begin : g_free
      assign packer_clk = i_clk;
    end else begin : g_gated
      gmb_clock_gate u_gate (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (packer_valid),
          .o_gclk (packer_clk)
      );
    end

    gmb_dma_packer #(
        .CARRY_WIDTH(CARRY_WIDTH)
    ) u_packer (
        .i_clk       (packer_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (packer_valid),
        .i_open      (s2_open_r),
        .i_data      (s2_data_r),
        .i_last      (s2_last_r),
        .i_format16  (s2_format16_r),
        .i_iq        (s2_iq_r),
        .i_sample    (s2_sample_r),
        .o_emit      (packer_emit[r]),
        .o_beat      (packer_beat[r]),
        .o_emit_carry(packer_emit_carry[r]),
        .o_carry     (packer_carry[r])
    );
  end

  // ==========================================================================
  // Records
  // ==========================================================================

  // An overflow on the last token of a record and the open token of the next
  // record of that index meet in one cycle, and the open must win.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < RECORD_ENTRIES; r++) begin
        rec_active_r[r]   <= 1'b0;
        rec_has_ctx_r[r]  <= 1'b0;
        rec_discard_r[r]  <= 1'b0;
        rec_format16_r[r] <= 1'b0;
        rec_iq_r[r]       <= 1'b0;
        rec_ctx_r[r]      <= '0;
      end
    end else begin
      if (overflow) begin
        rec_discard_r[s2_record_r] <= 1'b1;
      end
      if (i_line_valid && i_line_open) begin
        rec_active_r[in_record]   <= 1'b1;
        rec_has_ctx_r[in_record]  <= allocate;
        rec_discard_r[in_record]  <= !(allocate && fits) || in_empty;
        rec_format16_r[in_record] <= in_format16;
        rec_iq_r[in_record]       <= in_iq;
        rec_ctx_r[in_record]      <= i_alloc_ctx;
      end
      if (i_line_valid && i_line_last) begin
        rec_active_r[in_record] <= 1'b0;
      end
    end
  end

  logic any_record;

  always_comb begin
    any_record = 1'b0;
    for (int r = 0; r < RECORD_ENTRIES; r++) begin
      any_record = any_record || rec_active_r[r];
    end
  end


  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_format16         = in_format16;
  assign o_input_valid      = s2_valid_r;
  assign o_input_record     = s2_record_r;
  assign o_input_last       = s2_last_r;
  assign o_input_has_ctx    = s2_has_ctx_r;
  assign o_input_ctx        = s2_ctx_r;
  assign o_input_status     = s2_status_r;
  assign o_input_incomplete = s2_incomplete_r;
  assign o_input_saturated  = s2_saturated_r;
  assign o_emit             = emit;
  assign o_beat             = packer_beat[s2_record_r];
  assign o_emit_carry       = emit_carry;
  assign o_carry            = packer_carry[s2_record_r];
  assign o_overflow         = overflow;
  assign o_line_drop        = s2_valid_r && (s2_drop_first_r || overflow);
  assign o_any_record       = any_record;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_record_opens_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid && i_line_open |-> !rec_active_r[i_line_record]);

  a_token_in_open_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid && !i_line_open |-> rec_active_r[i_line_record]);

  a_rf_open_carries_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid && i_line_open && !i_line_iq && !in_empty |-> i_line_data);

  a_nothing_after_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_keep_r && !s2_open_r |-> !rec_discard_r[s2_record_r]);

  a_record_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid |-> 32'(i_line_record) < NUM_RECORDS);

  a_allocate_only_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_allocate |-> i_line_valid && i_line_open);
`endif

endmodule
