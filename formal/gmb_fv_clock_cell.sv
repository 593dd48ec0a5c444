// ============================================================================
// gmb_fv_clock_cell.sv  Clock-gate cell stand-in for the proofs
// ============================================================================

// The proofs step every register on one global clock, so the gated clock
// is only carried through to the RAM macros, whose read data are cut.
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  assign GCLK = CLK && (ENA || SE);

endmodule
