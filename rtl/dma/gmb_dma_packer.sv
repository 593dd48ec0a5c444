// ============================================================================
// gmb_dma_packer.sv  Packs one line's samples into 16-byte beats
// ============================================================================

module gmb_dma_packer
  import gmb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic                      i_first,
    input  logic                      i_last,
    input  logic                      i_format16,
    input  logic [     OUT_WIDTH-1:0] i_value,
    output logic                      o_emit,
    output logic [AXI_DATA_WIDTH-1:0] o_beat
);

  localparam int BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int SAMPLE_BYTES = OUT_WIDTH / 8;
  localparam int SPAN_WIDTH = AXI_DATA_WIDTH + OUT_WIDTH;
  localparam int PHASE_WIDTH_LOCAL = $clog2(BEAT_BYTES);
  localparam int OFFSET_WIDTH_LOCAL = $clog2(BEAT_BYTES);

  logic [    AXI_DATA_WIDTH-1:0] current_r;
  logic [ PHASE_WIDTH_LOCAL-1:0] phase_r;
  logic [    AXI_DATA_WIDTH-1:0] current;
  logic [ PHASE_WIDTH_LOCAL-1:0] phase;
  logic [OFFSET_WIDTH_LOCAL-1:0] offset;
  logic [        SPAN_WIDTH-1:0] span;
  logic [         OUT_WIDTH-1:0] sample;
  logic [ PHASE_WIDTH_LOCAL-1:0] phase_nxt;
  logic                          closes_24_r;
  logic                          closes_16_r;

  // Whether a sample at this phase fills its beat, 3 or 2 bytes at a time
  function automatic logic beat_closes(input logic [PHASE_WIDTH_LOCAL-1:0] at_phase,
                                       input logic format16);
    logic [OFFSET_WIDTH_LOCAL-1:0] at_offset;
    if (format16) begin
      return at_phase[PHASE_WIDTH_LOCAL-2:0] == '1;
    end
    at_offset = at_phase * OFFSET_WIDTH_LOCAL'(SAMPLE_BYTES);
    return 32'(at_offset) + SAMPLE_BYTES >= BEAT_BYTES;
  endfunction

  // A new line starts from an empty beat
  assign current = i_first ? '0 : current_r;
  assign phase   = i_first ? '0 : phase_r;

  // Byte offset of the sample in its beat, 3 p mod 16 or 2 p mod 16
  always_comb begin
    if (i_format16) begin
      offset = {phase[PHASE_WIDTH_LOCAL-2:0], 1'b0};
      sample = {{(OUT_WIDTH - OUT16_WIDTH) {1'b0}}, i_value[OUT16_WIDTH-1:0]};
    end else begin
      offset = phase * OFFSET_WIDTH_LOCAL'(SAMPLE_BYTES);
      sample = i_value;
    end
  end

  // Bytes at and above the offset are still zero, so the sample is OR-ed in
  assign span = {{OUT_WIDTH{1'b0}}, current} | (SPAN_WIDTH'(sample) << (8 * offset));
  assign o_beat = span[AXI_DATA_WIDTH-1:0];

  // The beat of a continuing line closes by the flag kept with the phase,
  // so that the emit does not wait for the first flag and the offset. A
  // first sample closes its beat only as the last one.
  assign o_emit = i_valid && (i_last || (!i_first && (i_format16 ? closes_16_r : closes_24_r)));
  assign phase_nxt = phase + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r     <= '0;
      closes_24_r <= beat_closes('0, 1'b0);
      closes_16_r <= beat_closes('0, 1'b1);
    end else if (i_valid) begin
      phase_r     <= phase_nxt;
      closes_24_r <= beat_closes(phase_nxt, 1'b0);
      closes_16_r <= beat_closes(phase_nxt, 1'b1);
    end
  end

  // Bytes past the beat carry into the next one
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      current_r <= o_emit ? AXI_DATA_WIDTH'(span[SPAN_WIDTH-1:AXI_DATA_WIDTH]) : span[AXI_DATA_WIDTH-1:0];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_emit_at_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> o_emit == (i_last || beat_closes(
      phase, i_format16
  )));

  a_last_has_no_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_last |-> span[SPAN_WIDTH-1:AXI_DATA_WIDTH] == '0);
`endif

endmodule
