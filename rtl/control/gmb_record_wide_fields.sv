// ============================================================================
// gmb_record_wide_fields.sv  Field, steering and source rules of wide records
// ============================================================================

module gmb_record_wide_fields
  import gmb_pkg::*;
#(
    localparam int LOW_WIDTH = RECORD_LOW_BITS,
    localparam int WIDE      = 96,
    localparam int ABS_WIDTH = SINE_WIDTH
) (
    // Record bytes 0 to 33 and the bank
    input logic [         LOW_WIDTH-1:0] i_raw,
    input logic [    TX_INDEX_WIDTH-1:0] i_tx_index,
    input logic                          i_sixteen,
    input logic                          i_iq_full_rate,
    input logic [SAMPLE_INDEX_WIDTH-1:0] i_length,

    // Results of the check so far
    input logic [   WIDE-1:0] i_source_square,
    input logic [ABS_WIDTH:0] i_dtx,

    // Rules
    output logic o_field_ok,
    output logic o_steer_ok,
    output logic o_source_ok
);

  localparam int TX_INDEX_FIELD_WIDTH = 16;
  localparam int ZONE_FIELD_WIDTH = 16;
  localparam int SPACING_FIELD_WIDTH = 8;
  localparam logic [WIDE-1:0] SOURCE_LIMIT = WIDE'(1) << 38;
  localparam logic [WIDE-1:0] SOURCE_MINIMUM = WIDE'(1) << 32;
  localparam logic [ZONE_FIELD_WIDTH-1:0] ZONE_MAX = ZONE_FIELD_WIDTH'(MAX_WINDOW);

  // ==========================================================================
  // Fields
  // ==========================================================================

  logic  [FNUMBER_WIDTH-1:0]                          fnumber;
  sine_t                                              sine_tx;
  logic                                               overlap;
  logic                                               diverging;
  logic                                               compound;
  logic  [              7:0]                          group_size;
  logic  [              7:0]                          position;
  logic                                               source_z_negative;
  logic  [    NUM_ZONES-1:0][   ZONE_FIELD_WIDTH-1:0] zone_start;
  logic  [    NUM_ZONES-1:0][SPACING_FIELD_WIDTH-1:0] spacing;

  always_comb begin
    fnumber           = i_raw[31:24];
    sine_tx           = i_raw[47:32];
    overlap           = i_raw[16];
    diverging         = i_raw[19];
    compound          = i_raw[20];
    group_size        = i_raw[55:48];
    position          = i_raw[63:56];
    source_z_negative = i_raw[127];
    zone_start[0]     = '0;
    for (int j = 1; j < NUM_ZONES; j++) begin
      zone_start[j] = i_raw[192+16*(j-1)+:16];
    end
    for (int j = 0; j < NUM_ZONES; j++) begin
      spacing[j] = i_raw[240+8*j+:8];
    end
  end

  function automatic logic [ABS_WIDTH-1:0] magnitude(input sine_t value);
    return value[SINE_WIDTH-1] ? ABS_WIDTH'(-value) : ABS_WIDTH'(value);
  endfunction

  function automatic logic [ZONE_FIELD_WIDTH-1:0] zone_min(input logic [SPACING_FIELD_WIDTH-1:0] s);
    logic [ZONE_FIELD_WIDTH-1:0] minimum;
    case (s)
      8'd3:    minimum = 16'd0;
      8'd4:    minimum = 16'd128;
      8'd5:    minimum = 16'd512;
      8'd6:    minimum = 16'd2048;
      8'd7:    minimum = 16'd8192;
      default: minimum = 16'd16384;
    endcase
    return minimum;
  endfunction

  function automatic logic [ZONE_FIELD_WIDTH-1:0] spacing_mask(
      input logic [SPACING_FIELD_WIDTH-1:0] a, input logic [SPACING_FIELD_WIDTH-1:0] b);
    logic [SPACING_FIELD_WIDTH-1:0] larger;
    larger = (a > b) ? a : b;
    return (larger > 8'd15) ? '1 : ZONE_FIELD_WIDTH'((32'd1 << larger) - 32'd1);
  endfunction

  // Zone rule of a diverging record: far enough from the array, or the
  // source far enough behind it
  function automatic logic zone_far(input logic [ZONE_FIELD_WIDTH-1:0] start,
                                    input logic [SPACING_FIELD_WIDTH-1:0] s);
    logic far;
    case (s)
      8'd3:    far = (start >> 10) != '0;
      8'd4:    far = (start >> 12) != '0;
      8'd5:    far = (start >> 14) != '0;
      default: far = 1'b0;
    endcase
    return far;
  endfunction

  function automatic logic source_far(input logic [WIDE-1:0] q,
                                      input logic [SPACING_FIELD_WIDTH-1:0] s);
    logic far;
    case (s)
      8'd3:    far = (q >> 32) != '0;
      8'd4:    far = (q >> 36) != '0;
      default: far = 1'b0;
    endcase
    return far;
  endfunction

  // A zone sets an interpolation only when it starts inside the window and
  // before the next zone
  logic [NUM_ZONES-1:0] zone_used;

  always_comb begin
    for (int j = 0; j < NUM_ZONES; j++) begin
      zone_used[j] = (zone_start[j] < ZONE_FIELD_WIDTH'(i_length));
      if (j < NUM_ZONES - 1) begin
        zone_used[j] &= (zone_start[j] < zone_start[j+1]);
      end
    end
  end

  // Field rules V1 to V3, V5 to V8 and V12 to V15
  logic compound_ok;

  always_comb begin
    o_field_ok = (i_raw[TX_INDEX_FIELD_WIDTH-1:0] == TX_INDEX_FIELD_WIDTH'(i_tx_index));
    o_field_ok &= (magnitude(sine_tx) <= ABS_WIDTH'(SINE_LIMIT_45));
    o_field_ok &= (fnumber >= 8'd8);
    for (int j = 0; j < NUM_ZONES; j++) begin
      o_field_ok &= (spacing[j] >= 8'(MIN_SPACING_LOG2)) && (spacing[j] <= 8'(MAX_SPACING_LOG2));
    end
    o_field_ok &= (zone_start[1] <= zone_start[2]) && (zone_start[2] <= zone_start[3]) &&
        (zone_start[3] <= ZONE_MAX);
    for (int j = 1; j < NUM_ZONES; j++) begin
      o_field_ok &= ((zone_start[j] & spacing_mask(spacing[j-1], spacing[j])) == '0);
      o_field_ok &= (zone_start[j] >= zone_min(spacing[j]));
    end
    o_field_ok &= (spacing[0] == 8'(MIN_SPACING_LOG2));
    o_field_ok &= !overlap;
    o_field_ok &= !(i_sixteen && i_iq_full_rate);
    o_field_ok &= !(diverging && !source_z_negative);

    compound_ok = (group_size >= 8'd1) && (group_size <= 8'(MAX_GROUP_SIZE)) &&
        (position < group_size);
    compound_ok &= i_sixteen ? (i_length <= SAMPLE_INDEX_WIDTH'(COMPOUND_SAMPLES / 16)) :
        (i_length <= SAMPLE_INDEX_WIDTH'(COMPOUND_SAMPLES / 8));
    o_field_ok &= !compound || compound_ok;
  end


  // ==========================================================================
  // Steering and source
  // ==========================================================================

  // 125 Dtx against 512 F^2, or 625 Dtx against 768 F^2 when diverging
  logic [15:0] fnumber_square;
  logic [26:0] dtx_scaled;
  logic [26:0] steer_limit;

  assign fnumber_square = 16'(fnumber) * 16'(fnumber);
  assign dtx_scaled = diverging ?
      (27'(i_dtx) << 9) + (27'(i_dtx) << 6) + (27'(i_dtx) << 5) + (27'(i_dtx) << 4) + 27'(i_dtx) :
      (27'(i_dtx) << 7) - (27'(i_dtx) << 1) - 27'(i_dtx);
  assign steer_limit = diverging ? (27'(fnumber_square) << 9) + (27'(fnumber_square) << 8) :
      (27'(fnumber_square) << 9);
  assign o_steer_ok = (dtx_scaled <= steer_limit);

  // Source distance and the spacing of every used zone
  always_comb begin
    o_source_ok = 1'b1;
    if (diverging) begin
      if (i_source_square >= SOURCE_LIMIT || i_source_square < SOURCE_MINIMUM) begin
        o_source_ok = 1'b0;
      end
      for (int j = 0; j < NUM_ZONES; j++) begin
        if (zone_used[j] && !source_far(
                i_source_square, spacing[j]
            ) && !zone_far(
                zone_start[j], spacing[j]
            )) begin
          o_source_ok = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({i_raw, i_tx_index, i_sixteen, i_iq_full_rate, i_length})) begin
      a_field_known : assert (!$isunknown(o_field_ok));
    end
  end
`endif

endmodule
