// ============================================================================
// gmb_offset_interp.sv  Knot offset store and interpolation between knots
// ============================================================================

module gmb_offset_interp
  import gmb_pkg::*;
#(
    parameter  int MAX_LINES        = NUM_LINES,
    parameter  int KNOT_SLOTS       = 3,
    parameter  int WRITE_PORTS      = 1,
    localparam int GROUPS           = MAX_LINES / LINES_PER_GROUP,
    localparam int CHANNEL_WIDTH    = $clog2(CHANNELS_PER_SLICE),
    localparam int KNOT_SLOT_WIDTH  = $clog2(KNOT_SLOTS),
    localparam int KNOT_COUNT_WIDTH = $clog2(KNOT_SLOTS + 1),
    localparam int LINE_INDEX_WIDTH = $clog2(MAX_LINES),
    localparam int FRACTION_WIDTH   = MAX_SPACING_LOG2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Clocks of the line groups, group 0 being the compute clock itself
    input logic i_group_clk[GROUPS],

    // Window, stable from i_start on
    input logic                               i_flush,
    input logic                               i_start,
    input logic                               i_wide,
    input logic          [LINE_INDEX_WIDTH:0] i_lines,
    input window_id_t                         i_window,
    input sample_index_t                      i_length,
    input sample_index_t                      i_first_sample,
    input logic          [FRACTION_WIDTH-1:0] i_first_fraction,
    input logic          [ SPACING_WIDTH-1:0] i_knot_spacing  [KNOT_SLOTS],

    // Knot offset writes, one port per root engine
    input logic                               i_write_valid  [WRITE_PORTS],
    input logic        [ KNOT_SLOT_WIDTH-1:0] i_write_slot   [WRITE_PORTS],
    input logic        [   CHANNEL_WIDTH-1:0] i_write_channel[WRITE_PORTS],
    input logic        [LINE_INDEX_WIDTH-1:0] i_write_line   [WRITE_PORTS],
    input logic signed [    OFFSET_WIDTH-1:0] i_write_offset [WRITE_PORTS],
    input logic                               i_channel_done [WRITE_PORTS],

    // Knot slot release
    output logic                        o_free,
    output logic [KNOT_COUNT_WIDTH-1:0] o_completed,
    output logic                        o_active,
    output logic                        o_knot_done,

    // Offsets, one channel per transfer
    output logic                            o_off_valid,
    input  logic                            i_off_stop,
    output tag_t                            o_off_tag,
    output logic        [CHANNEL_WIDTH-1:0] o_off_channel,
    output logic signed [  DELAY_WIDTH-1:0] o_off_delta  [MAX_LINES]
);

  localparam int FRACTION_HALF = FRACTION_WIDTH / 2;
  localparam int DIFFERENCE_WIDTH = OFFSET_WIDTH + 1;
  localparam int SLOPE_WIDTH = DIFFERENCE_WIDTH + FRACTION_WIDTH + 1;
  localparam int SLOPE_PART_WIDTH = DIFFERENCE_WIDTH + FRACTION_HALF + 1;
  localparam int ROUNDED_WIDTH = DIFFERENCE_WIDTH + 1;
  localparam int GROUP_SHIFT = $clog2(LINES_PER_GROUP);

  typedef logic [CHANNEL_WIDTH-1:0] channel_t;
  typedef logic [KNOT_SLOT_WIDTH-1:0] knot_slot_t;
  typedef logic [KNOT_COUNT_WIDTH-1:0] knot_count_t;
  typedef logic [SPACING_WIDTH-1:0] spacing_t;
  typedef logic [FRACTION_WIDTH-1:0] fraction_t;
  typedef logic signed [OFFSET_WIDTH-1:0] offset_t;
  typedef logic signed [DIFFERENCE_WIDTH-1:0] difference_t;
  typedef logic signed [SLOPE_WIDTH-1:0] slope_t;
  typedef logic signed [SLOPE_PART_WIDTH-1:0] slope_part_t;

  localparam channel_t LAST_CHANNEL = channel_t'(CHANNELS_PER_SLICE - 1);

  if (MAX_LINES % LINES_PER_GROUP != 0) begin : g_bad_lines
    $error("gmb_offset_interp: MAX_LINES must be a multiple of LINES_PER_GROUP");
  end

  // A four-line window uses three slots, as the ring did before the wide
  // modes, and an 8- or 16-line window all four
  knot_slot_t last_slot;

  assign last_slot = (i_wide && KNOT_SLOTS > FOUR_LINE_KNOT_SLOTS) ?
      knot_slot_t'(KNOT_SLOTS - 1) : knot_slot_t'(FOUR_LINE_KNOT_SLOTS - 1);

  function automatic knot_slot_t next_slot(knot_slot_t slot);
    return (slot == last_slot) ? '0 : slot + 1'b1;
  endfunction

  // ==========================================================================
  // Knot progress
  // ==========================================================================

  // Channels of the knot being written complete in any order once the
  // engines split the channels, so each has its own flag
  knot_count_t                          completed_r;
  logic        [CHANNELS_PER_SLICE-1:0] filled_r;
  logic        [CHANNELS_PER_SLICE-1:0] filled_nxt;
  logic        [CHANNELS_PER_SLICE-1:0] done_now;
  logic                                 knot_done;
  logic                                 free;
  logic                                 out_active_r;
  knot_slot_t                           head_slot_r;
  knot_slot_t                           high_slot_r;

  always_comb begin
    done_now = '0;
    for (int port = 0; port < WRITE_PORTS; port++) begin
      if (i_channel_done[port]) begin
        done_now[i_write_channel[port]] = 1'b1;
      end
    end
  end

  assign filled_nxt = filled_r | done_now;
  assign knot_done  = (done_now != '0) && (filled_nxt == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      completed_r <= '0;
      filled_r    <= '0;
    end else begin
      if (knot_done || free) begin
        completed_r <= completed_r + knot_count_t'(knot_done) - knot_count_t'(free);
      end

      if (knot_done) begin
        filled_r <= '0;
      end else begin
        filled_r <= filled_nxt;
      end
    end
  end

  assign o_free      = free;
  assign o_completed = completed_r;
  assign o_active    = out_active_r;
  assign o_knot_done = knot_done;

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

  always_comb begin
    head_spacing = '0;
    for (int slot = 0; slot < KNOT_SLOTS; slot++) begin
      if (head_slot_r == knot_slot_t'(slot)) begin
        head_spacing = i_knot_spacing[slot];
      end
    end
  end

  assign fraction_last = fraction_t'((1 << head_spacing) - 1);
  assign sample_last = (out_sample_r == i_length - 1'b1);
  assign interval_end = (out_channel_r == LAST_CHANNEL) && (out_fraction_r == fraction_last);

  // The first sample of an interval needs only its low knot. Later samples
  // read channel c of the high knot once all its lines are written, so the
  // knot after next can still be landing while an interval is read.
  assign ready = (completed_r >= knot_count_t'(2)) ||
      ((completed_r == knot_count_t'(1)) && (out_fraction_r == '0)) ||
      ((completed_r == knot_count_t'(1)) && filled_r[out_channel_r]);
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
  // Interpolation control
  // ==========================================================================

  // O(n) = O_k + ((O_k+1 - O_k) (n - n_k) + h/2) >>> log2 h, then
  // (O(n) + 2) >>> 2. The +2 is added to the base ahead of the sum.
  logic      k1_valid_r;
  fraction_t k1_fraction_r;
  spacing_t  k1_spacing_r;
  tag_t      k1_tag_r;
  channel_t  k1_channel_r;

  logic      i1_valid_r;
  spacing_t  i1_spacing_r;
  tag_t      i1_tag_r;
  channel_t  i1_channel_r;

  logic      i2_valid_r;
  slope_t    i2_round_r;
  spacing_t  i2_spacing_r;
  tag_t      i2_tag_r;
  channel_t  i2_channel_r;

  logic      i3_valid_r;
  tag_t      i3_tag_r;
  channel_t  i3_channel_r;

  logic      out_valid_r;
  logic      advance_i1;
  logic      advance_i2;
  logic      advance_i3;
  logic      advance_out;
  slope_t    round_half;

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

  always_ff @(posedge i_clk) begin
    if (fire) begin
      k1_fraction_r <= out_fraction_r;
      k1_spacing_r  <= head_spacing;
      k1_tag_r      <= '{i_window, out_sample_r, sample_last};
      k1_channel_r  <= out_channel_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance_i1 && k1_valid_r) begin
      i1_spacing_r <= k1_spacing_r;
      i1_tag_r     <= k1_tag_r;
      i1_channel_r <= k1_channel_r;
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
      i2_round_r   <= round_half;
      i2_spacing_r <= i1_spacing_r;
      i2_tag_r     <= i1_tag_r;
      i2_channel_r <= i1_channel_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance_i3 && i2_valid_r) begin
      i3_tag_r     <= i2_tag_r;
      i3_channel_r <= i2_channel_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance_out && i3_valid_r) begin
      o_off_tag     <= i3_tag_r;
      o_off_channel <= i3_channel_r;
    end
  end

  assign o_off_valid = out_valid_r;

  // ==========================================================================
  // Line groups
  // ==========================================================================

  // Each group keeps the knot offsets and interpolation registers of its
  // four lines on its own clock. Group 0 is on i_clk, and a group beyond the
  // window's lines takes no edge.
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic group_clk;

    assign group_clk = i_group_clk[group];

    // Knot store
    // Three or four slots of 8 x 4 offsets. The output reads the two slots
    // that bound its interval while the others fill with later knots.
    offset_t knot_offset_r[KNOT_SLOTS][CHANNELS_PER_SLICE][LINES_PER_GROUP];

    always_ff @(posedge group_clk) begin
      for (int port = 0; port < WRITE_PORTS; port++) begin
        if (i_write_valid[port] &&
            ((LINE_INDEX_WIDTH + 1)'(i_write_line[port]) >> GROUP_SHIFT) == (LINE_INDEX_WIDTH + 1)'(group))
        begin
          knot_offset_r[i_write_slot[port]][i_write_channel[port]][i_write_line[port][GROUP_SHIFT-1:0]] <=
              i_write_offset[port];
        end
      end
    end

    // Knot reads, as muxes that are defined for every select value
    offset_t low_offset [LINES_PER_GROUP];
    offset_t high_offset[LINES_PER_GROUP];

    always_comb begin
      low_offset  = '{default: '0};
      high_offset = '{default: '0};
      for (int slot = 0; slot < KNOT_SLOTS; slot++) begin
        if (head_slot_r == knot_slot_t'(slot)) begin
          low_offset = knot_offset_r[slot][out_channel_r];
        end
        if (high_slot_r == knot_slot_t'(slot)) begin
          high_offset = knot_offset_r[slot][out_channel_r];
        end
      end
    end

    offset_t     k1_low_r       [LINES_PER_GROUP];
    offset_t     k1_high_r      [LINES_PER_GROUP];
    difference_t i1_difference_r[LINES_PER_GROUP];
    difference_t i1_base_r      [LINES_PER_GROUP];
    (* keep *)
    fraction_t   i1_fraction_r  [LINES_PER_GROUP];
    slope_part_t i2_low_r       [LINES_PER_GROUP];
    slope_part_t i2_high_r      [LINES_PER_GROUP];
    difference_t i2_base_r      [LINES_PER_GROUP];
    difference_t i3_step_r      [LINES_PER_GROUP];
    difference_t i3_base_r      [LINES_PER_GROUP];

    always_ff @(posedge group_clk) begin
      if (fire) begin
        k1_low_r  <= low_offset;
        k1_high_r <= high_offset;
      end
    end

    // The high knot may not be written yet at the interval's first sample,
    // so its difference is forced to zero there
    always_ff @(posedge group_clk) begin
      if (advance_i1 && k1_valid_r) begin
        for (int line = 0; line < LINES_PER_GROUP; line++) begin
          i1_difference_r[line] <= (k1_fraction_r == '0) ? '0 :
              difference_t'(k1_high_r[line]) - difference_t'(k1_low_r[line]);
          i1_base_r[line] <= difference_t'(k1_low_r[line]) + difference_t'(2);
          i1_fraction_r[line] <= k1_fraction_r;
        end
      end
    end

    // Slope as two partial products on the fraction halves. Each line has
    // its own copy of the fraction, kept apart in synthesis, because one
    // copy would drive a hundred partial-product gates and its slew alone
    // took a fifth of the cycle. Each half is written as a sum of shifted
    // differences gated by the fraction bits, so that every register bit
    // drives its row directly. A multiply operator was recoded in synthesis,
    // and the recoder and its select buffers took a third of the cycle
    // ahead of the adder.
    slope_part_t slope_low [LINES_PER_GROUP];
    slope_part_t slope_high[LINES_PER_GROUP];

    always_comb begin
      for (int line = 0; line < LINES_PER_GROUP; line++) begin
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

    always_ff @(posedge group_clk) begin
      if (advance_i2 && i1_valid_r) begin
        i2_low_r  <= slope_low;
        i2_high_r <= slope_high;
        i2_base_r <= i1_base_r;
      end
    end

    // Rounded shift by the knot spacing
    slope_t      slope[LINES_PER_GROUP];
    difference_t step [LINES_PER_GROUP];

    always_comb begin
      for (int line = 0; line < LINES_PER_GROUP; line++) begin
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

    always_ff @(posedge group_clk) begin
      if (advance_i3 && i2_valid_r) begin
        i3_step_r <= step;
        i3_base_r <= i2_base_r;
      end
    end

    logic signed [ROUNDED_WIDTH-1:0] sum[LINES_PER_GROUP];

    always_comb begin
      for (int line = 0; line < LINES_PER_GROUP; line++) begin
        sum[line] = ROUNDED_WIDTH'(i3_base_r[line]) + ROUNDED_WIDTH'(i3_step_r[line]);
      end
    end

    logic signed [DELAY_WIDTH-1:0] delta_r[LINES_PER_GROUP];

    always_ff @(posedge group_clk) begin
      if (advance_out && i3_valid_r) begin
        for (int line = 0; line < LINES_PER_GROUP; line++) begin
          delta_r[line] <= sum[line][DELAY_WIDTH+1:2];
        end
      end
    end

    for (genvar line = 0; line < LINES_PER_GROUP; line++) begin : g_line
      assign o_off_delta[LINES_PER_GROUP*group+line] = delta_r[line];
    end
  end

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

  logic head_written;

  always_comb begin
    head_written = 1'b0;
    for (int port = 0; port < WRITE_PORTS; port++) begin
      if (i_write_valid[port] && i_write_slot[port] == head_slot_r) begin
        head_written = 1'b1;
      end
    end
  end

  a_filled_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r) filled_r != '1);

  a_head_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      out_active_r && (completed_r != '0) |-> !head_written);

  a_first_fraction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      out_active_r && (completed_r != '0) |-> (out_fraction_r <= fraction_last));

  // A channel of a knot completes once, and writes stay inside the lines of
  // the window
  a_channel_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
      (filled_r & done_now) == '0);

  for (genvar port = 0; port < WRITE_PORTS; port++) begin : g_write_checks
    a_write_in_lines :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
        i_write_valid[port] |-> (LINE_INDEX_WIDTH + 1)'(i_write_line[port]) < i_lines);

    a_write_in_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
        i_write_valid[port] |-> i_write_slot[port] <= last_slot);
  end
`endif

endmodule
