// ============================================================================
// gmb_offset_interp.sv  Knot offset store and interpolation between knots
// ============================================================================

module gmb_offset_interp
  import gmb_pkg::*;
#(
    parameter  int KNOT_SLOTS      = 3,
    localparam int CHANNEL_WIDTH   = $clog2(CHANNELS_PER_SLICE),
    localparam int KNOT_SLOT_WIDTH = $clog2(KNOT_SLOTS),
    localparam int FRACTION_WIDTH  = MAX_SPACING_LOG2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Window, stable from i_start on
    input logic                               i_flush,
    input logic                               i_start,
    input window_id_t                         i_window,
    input sample_index_t                      i_length,
    input sample_index_t                      i_first_sample,
    input logic          [FRACTION_WIDTH-1:0] i_first_fraction,
    input logic          [ SPACING_WIDTH-1:0] i_knot_spacing  [KNOT_SLOTS],

    // Knot offset writes
    input logic                              i_write_valid,
    input logic        [KNOT_SLOT_WIDTH-1:0] i_write_slot,
    input logic        [  CHANNEL_WIDTH-1:0] i_write_channel,
    input logic        [     LINE_WIDTH-1:0] i_write_line,
    input logic signed [   OFFSET_WIDTH-1:0] i_write_offset,
    input logic                              i_channel_done,
    input logic                              i_knot_done,

    // Knot slot release
    output logic                       o_free,
    output logic [KNOT_SLOT_WIDTH-1:0] o_completed,
    output logic                       o_active,

    // Offsets, one channel per transfer
    output logic                            o_off_valid,
    input  logic                            i_off_stop,
    output tag_t                            o_off_tag,
    output logic        [CHANNEL_WIDTH-1:0] o_off_channel,
    output logic signed [  DELAY_WIDTH-1:0] o_off_delta  [NUM_LINES]
);

  localparam int FRACTION_HALF = FRACTION_WIDTH / 2;
  localparam int DIFFERENCE_WIDTH = OFFSET_WIDTH + 1;
  localparam int SLOPE_WIDTH = DIFFERENCE_WIDTH + FRACTION_WIDTH + 1;
  localparam int SLOPE_PART_WIDTH = DIFFERENCE_WIDTH + FRACTION_HALF + 1;
  localparam int ROUNDED_WIDTH = DIFFERENCE_WIDTH + 1;

  typedef logic [CHANNEL_WIDTH-1:0] channel_t;
  typedef logic [KNOT_SLOT_WIDTH-1:0] knot_slot_t;
  typedef logic [SPACING_WIDTH-1:0] spacing_t;
  typedef logic [FRACTION_WIDTH-1:0] fraction_t;
  typedef logic signed [OFFSET_WIDTH-1:0] offset_t;
  typedef logic signed [DIFFERENCE_WIDTH-1:0] difference_t;
  typedef logic signed [SLOPE_WIDTH-1:0] slope_t;
  typedef logic signed [SLOPE_PART_WIDTH-1:0] slope_part_t;

  localparam channel_t LAST_CHANNEL = channel_t'(CHANNELS_PER_SLICE - 1);
  localparam knot_slot_t LAST_KNOT_SLOT = knot_slot_t'(KNOT_SLOTS - 1);

  function automatic knot_slot_t next_slot(knot_slot_t slot);
    return (slot == LAST_KNOT_SLOT) ? '0 : slot + 1'b1;
  endfunction

  // ==========================================================================
  // Knot store
  // ==========================================================================

  // Three slots of 8 x 4 offsets. The output reads the two slots that bound
  // its interval while the third fills with the knot after next.
  offset_t                      knot_offset_r[KNOT_SLOTS][CHANNELS_PER_SLICE][NUM_LINES];
  knot_slot_t                   completed_r;
  logic       [CHANNEL_WIDTH:0] filled_r;
  logic                         free;
  logic                         out_active_r;
  knot_slot_t                   head_slot_r;
  knot_slot_t                   high_slot_r;

  always_ff @(posedge i_clk) begin
    if (i_write_valid) begin
      knot_offset_r[i_write_slot][i_write_channel][i_write_line] <= i_write_offset;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      completed_r <= '0;
      filled_r    <= '0;
    end else begin
      if (i_knot_done || free) begin
        completed_r <= completed_r + knot_slot_t'(i_knot_done) - knot_slot_t'(free);
      end

      if (i_knot_done) begin
        filled_r <= '0;
      end else if (i_channel_done) begin
        filled_r <= filled_r + 1'b1;
      end
    end
  end

  assign o_free      = free;
  assign o_completed = completed_r;
  assign o_active    = out_active_r;

  // ==========================================================================
  // Sample order
  // ==========================================================================

  sample_index_t out_sample_r;
  channel_t      out_channel_r;
  fraction_t     out_fraction_r;
  logic          ready;
  logic          advance_k1;
  logic          fire;
  logic          interval_end;
  logic          sample_last;
  fraction_t     fraction_last;
  spacing_t      head_spacing;
  offset_t       low_offset     [NUM_LINES];
  offset_t       high_offset    [NUM_LINES];

  // Knot reads, as muxes that are defined for every select value
  always_comb begin
    head_spacing = '0;
    low_offset   = '{default: '0};
    high_offset  = '{default: '0};
    for (int slot = 0; slot < KNOT_SLOTS; slot++) begin
      if (head_slot_r == knot_slot_t'(slot)) begin
        head_spacing = i_knot_spacing[slot];
        low_offset   = knot_offset_r[slot][out_channel_r];
      end
      if (high_slot_r == knot_slot_t'(slot)) begin
        high_offset = knot_offset_r[slot][out_channel_r];
      end
    end
  end

  assign fraction_last = fraction_t'((1 << head_spacing) - 1);
  assign sample_last = (out_sample_r == i_length - 1'b1);
  assign interval_end = (out_channel_r == LAST_CHANNEL) && (out_fraction_r == fraction_last);

  // The first sample of an interval needs only its low knot. Later samples
  // read channel c of the high knot once its four lines are written, so the
  // knot after next can still be landing while an interval is read.
  assign ready = (completed_r >= 2'd2) ||
      ((completed_r == 2'd1) && (out_fraction_r == '0)) ||
      ((completed_r == 2'd1) && (filled_r > {1'b0, out_channel_r}));
  assign fire = out_active_r && ready && advance_k1;
  assign free = fire && interval_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_active_r <= 1'b0;
    end else if (i_start) begin
      out_active_r <= 1'b1;
    end else if (fire && (out_channel_r == LAST_CHANNEL) && sample_last) begin
      out_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_channel_r <= '0;
      head_slot_r   <= '0;
      high_slot_r   <= knot_slot_t'(1);
    end else if (i_start) begin
      out_channel_r <= '0;
      head_slot_r   <= '0;
      high_slot_r   <= knot_slot_t'(1);
    end else if (fire) begin
      out_channel_r <= out_channel_r + 1'b1;
      if (interval_end) begin
        head_slot_r <= high_slot_r;
        high_slot_r <= next_slot(high_slot_r);
      end
    end
  end

  // The window starts at the wake sample, part way into the interval of
  // the first knot
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      out_sample_r   <= i_first_sample;
      out_fraction_r <= i_first_fraction;
    end else if (fire && (out_channel_r == LAST_CHANNEL)) begin
      out_sample_r   <= out_sample_r + 1'b1;
      out_fraction_r <= interval_end ? '0 : out_fraction_r + 1'b1;
    end
  end

  // ==========================================================================
  // Interpolation pipeline
  // ==========================================================================

  // O(n) = O_k + ((O_k+1 - O_k) (n - n_k) + h/2) >>> log2 h, then
  // (O(n) + 2) >>> 2. The +2 is added to the base ahead of the sum.
  logic                            k1_valid_r;
  offset_t                         k1_low_r       [NUM_LINES];
  offset_t                         k1_high_r      [NUM_LINES];
  fraction_t                       k1_fraction_r;
  spacing_t                        k1_spacing_r;
  tag_t                            k1_tag_r;
  channel_t                        k1_channel_r;

  logic                            i1_valid_r;
  difference_t                     i1_difference_r[NUM_LINES];
  difference_t                     i1_base_r      [NUM_LINES];
  (* keep *)
  fraction_t                       i1_fraction_r  [NUM_LINES];
  spacing_t                        i1_spacing_r;
  tag_t                            i1_tag_r;
  channel_t                        i1_channel_r;

  logic                            i2_valid_r;
  slope_part_t                     i2_low_r       [NUM_LINES];
  slope_part_t                     i2_high_r      [NUM_LINES];
  slope_t                          i2_round_r;
  difference_t                     i2_base_r      [NUM_LINES];
  spacing_t                        i2_spacing_r;
  tag_t                            i2_tag_r;
  channel_t                        i2_channel_r;

  logic                            i3_valid_r;
  difference_t                     i3_step_r      [NUM_LINES];
  difference_t                     i3_base_r      [NUM_LINES];
  tag_t                            i3_tag_r;
  channel_t                        i3_channel_r;

  logic                            out_valid_r;
  logic                            advance_i1;
  logic                            advance_i2;
  logic                            advance_i3;
  logic                            advance_out;
  slope_t                          round_half;
  slope_t                          slope          [NUM_LINES];
  difference_t                     step           [NUM_LINES];
  logic signed [ROUNDED_WIDTH-1:0] sum            [NUM_LINES];

  // Each stage moves when the next one can take its word, so bubbles close
  // up behind a stopped output.
  assign advance_out = !out_valid_r || !i_off_stop;
  assign advance_i3  = !i3_valid_r || advance_out;
  assign advance_i2  = !i2_valid_r || advance_i3;
  assign advance_i1  = !i1_valid_r || advance_i2;
  assign advance_k1  = !k1_valid_r || advance_i1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      k1_valid_r  <= 1'b0;
      i1_valid_r  <= 1'b0;
      i2_valid_r  <= 1'b0;
      i3_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (advance_k1) begin
        k1_valid_r <= fire;
      end
      if (advance_i1) begin
        i1_valid_r <= k1_valid_r;
      end
      if (advance_i2) begin
        i2_valid_r <= i1_valid_r;
      end
      if (advance_i3) begin
        i3_valid_r <= i2_valid_r;
      end
      if (advance_out) begin
        out_valid_r <= i3_valid_r;
      end
    end
  end

  // Knot read
  always_ff @(posedge i_clk) begin
    if (fire) begin
      k1_low_r      <= low_offset;
      k1_high_r     <= high_offset;
      k1_fraction_r <= out_fraction_r;
      k1_spacing_r  <= head_spacing;
      k1_tag_r      <= '{i_window, out_sample_r, sample_last};
      k1_channel_r  <= out_channel_r;
    end
  end

  // The high knot may not be written yet at the interval's first sample, so
  // its difference is forced to zero there
  always_ff @(posedge i_clk) begin
    if (advance_i1 && k1_valid_r) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        i1_difference_r[line] <= (k1_fraction_r == '0) ? '0 :
            difference_t'(k1_high_r[line]) - difference_t'(k1_low_r[line]);
        i1_base_r[line] <= difference_t'(k1_low_r[line]) + difference_t'(2);
        i1_fraction_r[line] <= k1_fraction_r;
      end
      i1_spacing_r <= k1_spacing_r;
      i1_tag_r     <= k1_tag_r;
      i1_channel_r <= k1_channel_r;
    end
  end

  // Slope as two partial products on the fraction halves. Each line has its
  // own copy of the fraction, kept apart in synthesis, because one copy
  // would drive a hundred partial-product gates and its slew alone took a
  // fifth of the cycle. Each half is written as a sum of shifted differences
  // gated by the fraction bits, so that every register bit drives its row
  // directly. A multiply operator was recoded in synthesis, and the recoder
  // and its select buffers took a third of the cycle ahead of the adder.
  slope_part_t slope_low [NUM_LINES];
  slope_part_t slope_high[NUM_LINES];

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      slope_low[line]  = '0;
      slope_high[line] = '0;
      for (int bit_index = 0; bit_index < FRACTION_HALF; bit_index++) begin
        slope_low[line] = slope_low[line] +
            ({SLOPE_PART_WIDTH{i1_fraction_r[line][bit_index]}} &
             (slope_part_t'(i1_difference_r[line]) <<< bit_index));
        slope_high[line] = slope_high[line] +
            ({SLOPE_PART_WIDTH{i1_fraction_r[line][FRACTION_HALF+bit_index]}} &
             (slope_part_t'(i1_difference_r[line]) <<< bit_index));
      end
    end
  end

  // Rounding half step
  always_comb begin
    round_half = '0;
    for (int shift = MIN_SPACING_LOG2; shift <= MAX_SPACING_LOG2; shift++) begin
      if (i1_spacing_r == spacing_t'(shift)) begin
        round_half = slope_t'(1) << (shift - 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance_i2 && i1_valid_r) begin
      i2_low_r     <= slope_low;
      i2_high_r    <= slope_high;
      i2_round_r   <= round_half;
      i2_base_r    <= i1_base_r;
      i2_spacing_r <= i1_spacing_r;
      i2_tag_r     <= i1_tag_r;
      i2_channel_r <= i1_channel_r;
    end
  end

  // Rounded shift by the knot spacing
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      slope[line] = (slope_t'(i2_high_r[line]) <<< FRACTION_HALF) + slope_t'(i2_low_r[line]) +
          i2_round_r;
      step[line] = '0;
      for (int shift = MIN_SPACING_LOG2; shift <= MAX_SPACING_LOG2; shift++) begin
        if (i2_spacing_r == spacing_t'(shift)) begin
          step[line] = difference_t'(slope[line] >>> shift);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance_i3 && i2_valid_r) begin
      i3_step_r    <= step;
      i3_base_r    <= i2_base_r;
      i3_tag_r     <= i2_tag_r;
      i3_channel_r <= i2_channel_r;
    end
  end

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      sum[line] = ROUNDED_WIDTH'(i3_base_r[line]) + ROUNDED_WIDTH'(i3_step_r[line]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance_out && i3_valid_r) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        o_off_delta[line] <= sum[line][DELAY_WIDTH+1:2];
      end
      o_off_tag     <= i3_tag_r;
      o_off_channel <= i3_channel_r;
    end
  end

  assign o_off_valid = out_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Checks start at the first reset. The simulator starts from a random
  // state and can show a clock edge before the testbench drives the reset.
  /* verilator lint_off PROCASSINIT */
  logic checking_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b1;
    end
  end

  a_filled_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      filled_r < (CHANNEL_WIDTH + 1)'(CHANNELS_PER_SLICE));

  a_head_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      i_write_valid && out_active_r && (completed_r != '0) |-> (i_write_slot != head_slot_r));

  a_first_fraction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      out_active_r && (completed_r != '0) |-> (out_fraction_r <= fraction_last));
`endif

endmodule
