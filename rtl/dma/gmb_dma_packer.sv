// ============================================================================
// gmb_dma_packer.sv  Packs one line's samples into 16-byte beats
// ============================================================================

module gmb_dma_packer
  import gmb_pkg::*;
#(
    parameter  int CARRY_WIDTH  = 32,
    localparam int PACKED_WIDTH = 2 * OUT_WIDTH
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic                      i_open,
    input  logic                      i_data,
    input  logic                      i_last,
    input  logic                      i_format16,
    input  logic                      i_iq,
    input  logic [  PACKED_WIDTH-1:0] i_sample,
    output logic                      o_emit,
    output logic [AXI_DATA_WIDTH-1:0] o_beat,
    output logic                      o_emit_carry,
    output logic [   CARRY_WIDTH-1:0] o_carry
);

  localparam int BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int SPAN_WIDTH = AXI_DATA_WIDTH + PACKED_WIDTH;
  localparam int PHASE_WIDTH_LOCAL = $clog2(BEAT_BYTES);
  localparam int OFFSET_WIDTH_LOCAL = $clog2(BEAT_BYTES);

  typedef logic [PHASE_WIDTH_LOCAL-1:0] phase_t;
  typedef logic [OFFSET_WIDTH_LOCAL-1:0] offset_t;

  logic    [AXI_DATA_WIDTH-1:0] current_r;
  phase_t                       phase_r;
  logic                         closes_r;
  logic                         crosses_r;
  logic    [AXI_DATA_WIDTH-1:0] current;
  phase_t                       phase;
  phase_t                       phase_nxt;
  offset_t                      offset;
  logic    [    SPAN_WIDTH-1:0] span;

  // Bytes of one sample: 2, 3, 4 or 6
  function automatic int sample_bytes(input logic format16, input logic iq);
    if (iq) begin
      return format16 ? 2 * OUT16_WIDTH / 8 : 2 * OUT_WIDTH / 8;
    end
    return format16 ? OUT16_WIDTH / 8 : OUT_WIDTH / 8;
  endfunction

  // Byte offset of sample p in its beat, (bytes x p) mod 16
  function automatic offset_t sample_offset(input phase_t at_phase, input logic format16,
                                            input logic iq);
    return offset_t'(32'(at_phase) * sample_bytes(format16, iq));
  endfunction

  // The sample at this phase fills its beat
  function automatic logic beat_closes(input phase_t at_phase, input logic format16,
                                       input logic iq);
    return 32'(sample_offset(at_phase, format16, iq)) + sample_bytes(format16, iq) >= BEAT_BYTES;
  endfunction

  // The sample at this phase runs into the next beat
  function automatic logic beat_crosses(input phase_t at_phase, input logic format16,
                                        input logic iq);
    return 32'(sample_offset(at_phase, format16, iq)) + sample_bytes(format16, iq) > BEAT_BYTES;
  endfunction

  // An open token starts the record from an empty beat
  assign current      = i_open ? '0 : current_r;
  assign phase        = i_open ? '0 : phase_r;
  assign phase_nxt    = phase + PHASE_WIDTH_LOCAL'(i_data);
  assign offset       = sample_offset(phase, i_format16, i_iq);

  // Bytes at and above the offset are still zero, so the sample is OR-ed in
  assign span         = {{PACKED_WIDTH{1'b0}}, current} | (SPAN_WIDTH'(i_sample) << (8 * offset));
  assign o_beat       = span[AXI_DATA_WIDTH-1:0];
  assign o_carry      = span[AXI_DATA_WIDTH+:CARRY_WIDTH];

  // The beat closes by the flags kept with the phase, so that the emit does
  // not wait for the open flag and the offset. A sample of an open token
  // closes its beat only as the last one. The last sample of an IQ24 record
  // can cross into one more beat, which leaves as the carry beat.
  assign o_emit       = i_valid && i_data && (i_last || (!i_open && closes_r));
  assign o_emit_carry = i_valid && i_data && i_last && !i_open && crosses_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= '0;
      closes_r  <= 1'b0;
      crosses_r <= 1'b0;
    end else if (i_valid) begin
      phase_r   <= phase_nxt;
      closes_r  <= beat_closes(phase_nxt, i_format16, i_iq);
      crosses_r <= beat_crosses(phase_nxt, i_format16, i_iq);
    end
  end

  // Bytes past the beat carry into the next one
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      if (!i_data) begin
        current_r <= current;
      end else if (o_emit) begin
        current_r <= AXI_DATA_WIDTH'(o_carry);
      end else begin
        current_r <= o_beat;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_emit_at_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_data |-> o_emit == (i_last || beat_closes(
      phase, i_format16, i_iq
  )));

  a_carry_at_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_data && i_last |-> o_emit_carry == beat_crosses(
      phase, i_format16, i_iq
  ));

  a_carry_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_data |-> span[SPAN_WIDTH-1:AXI_DATA_WIDTH+CARRY_WIDTH] == '0);

  a_last_carries_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_last && !i_open |-> i_data);
`endif

endmodule
