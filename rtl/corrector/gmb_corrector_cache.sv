// ============================================================================
// gmb_corrector_cache.sv  Gain and depth-weight table cache of the corrector
// ============================================================================

module gmb_corrector_cache
  import gmb_pkg::*;
#(
    localparam int POINT_WIDTH       = TABLE_INDEX_WIDTH,
    localparam int TABLE_VALUE_WIDTH = DEPTH_WEIGHT_WIDTH + 1,
    localparam int TABLE_ADDR_WIDTH  = 9,
    localparam int UPPER_DATA_WIDTH  = LINES_PER_GROUP * GAIN_WIDTH
) (
    input logic i_clk,
    input logic i_wide_clk,
    input logic i_rst_n,

    // Head of the input FIFO
    input logic                                  i_head_valid,
    input window_id_t                            i_head_window,
    input logic       [         POINT_WIDTH-1:0] i_head_point,
    input logic       [CORRECTOR_LINE_WIDTH-1:0] i_head_line   [NUM_LANES],
    input logic                                  i_head_bank,
    input logic                                  i_head_overlap,
    input logic       [    LINE_GROUP_WIDTH-1:0] i_head_upper,
    input logic                                  i_pop,
    input logic                                  i_drop,

    // Points k and k + 1 of the head's lines, one line per lane
    output logic                                o_hit,
    output logic                                o_shift_hit,
    output logic signed [TABLE_VALUE_WIDTH-1:0] o_low      [NUM_LANES],
    output logic signed [TABLE_VALUE_WIDTH-1:0] o_high     [NUM_LANES],

    // Table read port
    output logic                          o_table_req,
    output logic                          o_table_bank,
    output logic [  TABLE_ADDR_WIDTH-1:0] o_table_addr,
    input  logic [DEPTH_WEIGHT_WIDTH-1:0] i_table_data,

    // Upper gain port, lines 4 to 15
    output logic                              o_upper_req,
    output logic                              o_upper_bank,
    output logic [UPPER_TABLE_ADDR_WIDTH-1:0] o_upper_addr,
    input  logic [      UPPER_DATA_WIDTH-1:0] i_upper_data
);

  localparam int RELOAD_READS = 2 * NUM_LINES;
  localparam int LOAD_INDEX_WIDTH = $clog2(RELOAD_READS);
  localparam int UPPER_LINES = UPPER_GAIN_GROUPS * LINES_PER_GROUP;
  localparam int UPPER_INDEX_WIDTH = 3;
  localparam logic [POINT_WIDTH-1:0] LAST_POINT = POINT_WIDTH'(TABLE_POINTS - 1);
  localparam logic [TABLE_ADDR_WIDTH-1:0] WEIGHT_BASE = TABLE_ADDR_WIDTH'(NUM_LINES * TABLE_POINTS);

  typedef logic signed [TABLE_VALUE_WIDTH-1:0] table_value_t;
  typedef logic [GAIN_WIDTH-1:0] gain_t;

  function automatic logic [LOAD_INDEX_WIDTH-1:0] load_final(input logic overlap,
                                                             input logic prefetch);
    if (overlap) begin
      return prefetch ? '0 : LOAD_INDEX_WIDTH'(1);
    end
    return prefetch ? LOAD_INDEX_WIDTH'(NUM_LINES - 1) : LOAD_INDEX_WIDTH'(RELOAD_READS - 1);
  endfunction

  // Upper groups are read once per point, so a prefetch reads G - 1 words
  // and a load twice as many.
  function automatic logic [UPPER_INDEX_WIDTH-1:0] upper_final(
      input logic [LINE_GROUP_WIDTH-1:0] groups, input logic prefetch);
    if (prefetch) begin
      return UPPER_INDEX_WIDTH'(groups) - 1'b1;
    end
    return {groups, 1'b0} - 1'b1;
  endfunction

  // ==========================================================================
  // Load sequencers
  // ==========================================================================

  // Gain windows cache GAIN[l], overlap windows DEPTH_WEIGHT in every line
  logic                                 loaded_valid_r;
  window_id_t                           loaded_window_r;
  logic                                 loaded_bank_r;
  logic                                 loaded_overlap_r;
  logic         [ LINE_GROUP_WIDTH-1:0] loaded_upper_r;
  logic         [      POINT_WIDTH-1:0] loaded_point_r;
  logic                                 next_valid_r;

  logic                                 load_active_r;
  logic                                 load_prefetch_r;
  logic         [ LOAD_INDEX_WIDTH-1:0] load_index_r;
  logic         [      POINT_WIDTH-1:0] load_point_r;
  logic                                 capture_valid_r;
  logic                                 capture_prefetch_r;
  logic         [ LOAD_INDEX_WIDTH-1:0] capture_index_r;

  logic                                 upper_active_r;
  logic                                 upper_prefetch_r;
  logic         [UPPER_INDEX_WIDTH-1:0] upper_index_r;
  logic                                 upper_capture_r;
  logic                                 upper_capture_prefetch_r;
  logic         [UPPER_INDEX_WIDTH-1:0] upper_capture_index_r;

  logic                                 head_window_match;
  logic                                 start_reload;
  logic                                 load_last;
  logic                                 capture_last;
  logic                                 upper_last;
  logic                                 start_prefetch;
  logic         [      POINT_WIDTH-1:0] prefetch_point;
  logic         [       LINE_WIDTH-1:0] request_line;
  logic         [      POINT_WIDTH-1:0] request_point;
  logic         [ LINE_GROUP_WIDTH-1:0] upper_group;
  logic         [      POINT_WIDTH-1:0] upper_point;
  table_value_t                         table_value;

  assign head_window_match = loaded_valid_r && (i_head_window == loaded_window_r);
  assign o_hit = head_window_match && (i_head_point == loaded_point_r);
  assign o_shift_hit = head_window_match && next_valid_r && (i_head_point == loaded_point_r + 1'b1);
  assign start_reload = i_head_valid && !o_hit && !o_shift_hit && !load_active_r &&
      !capture_valid_r;

  // An overlap window shares one weight table across its lines, so it reads
  // each point once and fills every line with it.
  assign load_last = (load_index_r == load_final(loaded_overlap_r, load_prefetch_r));
  assign capture_last = (capture_index_r == load_final(loaded_overlap_r, capture_prefetch_r));
  assign upper_last = (upper_index_r == upper_final(loaded_upper_r, upper_prefetch_r));

  // Prefetch the point after the high one, once a load or shift settles
  always_comb begin
    start_prefetch = 1'b0;
    prefetch_point = loaded_point_r + POINT_WIDTH'(2);
    if (i_pop && o_shift_hit && !i_drop) begin
      start_prefetch = (loaded_point_r + POINT_WIDTH'(2) < LAST_POINT);
      prefetch_point = loaded_point_r + POINT_WIDTH'(3);
    end else if (capture_valid_r && !capture_prefetch_r && capture_last) begin
      start_prefetch = (load_point_r + 1'b1 < LAST_POINT);
      prefetch_point = load_point_r + POINT_WIDTH'(2);
    end
  end

  // Request addresses
  always_comb begin
    if (load_prefetch_r) begin
      request_line  = load_index_r[LINE_WIDTH-1:0];
      request_point = load_point_r;
    end else begin
      request_line  = load_index_r[LOAD_INDEX_WIDTH-1:1];
      request_point = load_point_r + POINT_WIDTH'(load_index_r[0]);
    end
  end

  always_comb begin
    if (upper_prefetch_r) begin
      upper_group = upper_index_r[LINE_GROUP_WIDTH-1:0];
      upper_point = load_point_r;
    end else begin
      upper_group = upper_index_r[UPPER_INDEX_WIDTH-1:1];
      upper_point = load_point_r + POINT_WIDTH'(upper_index_r[0]);
    end
  end

  assign o_table_req = load_active_r;
  assign o_table_bank = loaded_bank_r;
  assign o_table_addr = loaded_overlap_r ? WEIGHT_BASE + TABLE_ADDR_WIDTH'(request_point) :
      TABLE_ADDR_WIDTH'(request_line) * TABLE_ADDR_WIDTH'(TABLE_POINTS) + TABLE_ADDR_WIDTH'(request_point);
  assign table_value = loaded_overlap_r ? table_value_t'(i_table_data[DEPTH_WEIGHT_WIDTH-1:0]) :
      table_value_t'(i_table_data[GAIN_WIDTH-1:0]);

  assign o_upper_req = upper_active_r;
  assign o_upper_bank = loaded_bank_r;
  assign o_upper_addr = UPPER_TABLE_ADDR_WIDTH'(upper_group) * UPPER_TABLE_ADDR_WIDTH'(TABLE_POINTS) +
      UPPER_TABLE_ADDR_WIDTH'(upper_point);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_valid_r           <= 1'b0;
      loaded_window_r          <= '0;
      loaded_bank_r            <= 1'b0;
      loaded_overlap_r         <= 1'b0;
      loaded_upper_r           <= '0;
      loaded_point_r           <= '0;
      next_valid_r             <= 1'b0;
      load_active_r            <= 1'b0;
      load_prefetch_r          <= 1'b0;
      load_index_r             <= '0;
      load_point_r             <= '0;
      capture_valid_r          <= 1'b0;
      capture_prefetch_r       <= 1'b0;
      capture_index_r          <= '0;
      upper_active_r           <= 1'b0;
      upper_prefetch_r         <= 1'b0;
      upper_index_r            <= '0;
      upper_capture_r          <= 1'b0;
      upper_capture_prefetch_r <= 1'b0;
      upper_capture_index_r    <= '0;
    end else begin
      capture_valid_r <= load_active_r;
      if (load_active_r) begin
        capture_prefetch_r <= load_prefetch_r;
        capture_index_r    <= load_index_r;
      end

      if (load_active_r) begin
        load_index_r <= load_index_r + 1'b1;
        if (load_last) begin
          load_active_r <= 1'b0;
        end
      end

      upper_capture_r <= upper_active_r;
      if (upper_active_r) begin
        upper_capture_prefetch_r <= upper_prefetch_r;
        upper_capture_index_r    <= upper_index_r;
        upper_index_r            <= upper_index_r + 1'b1;
        if (upper_last) begin
          upper_active_r <= 1'b0;
        end
      end

      if (start_reload) begin
        loaded_valid_r   <= 1'b0;
        next_valid_r     <= 1'b0;
        loaded_window_r  <= i_head_window;
        loaded_bank_r    <= i_head_bank;
        loaded_overlap_r <= i_head_overlap;
        loaded_upper_r   <= i_head_upper;
        load_active_r    <= 1'b1;
        load_prefetch_r  <= 1'b0;
        load_index_r     <= '0;
        load_point_r     <= i_head_point;
        upper_active_r   <= (i_head_upper != '0);
        upper_prefetch_r <= 1'b0;
        upper_index_r    <= '0;
      end

      if (capture_valid_r && capture_last) begin
        if (capture_prefetch_r) begin
          next_valid_r <= 1'b1;
        end else begin
          loaded_valid_r <= 1'b1;
          loaded_point_r <= load_point_r;
        end
      end

      if (i_pop && o_shift_hit) begin
        loaded_point_r <= loaded_point_r + 1'b1;
        next_valid_r   <= 1'b0;
      end

      if (start_prefetch) begin
        load_active_r    <= 1'b1;
        load_prefetch_r  <= 1'b1;
        load_index_r     <= '0;
        load_point_r     <= prefetch_point;
        upper_active_r   <= (loaded_upper_r != '0);
        upper_prefetch_r <= 1'b1;
        upper_index_r    <= '0;
      end

      // The last token of a window drops the cache, so that a later window
      // with the same id loads its own bank.
      if (i_drop) begin
        loaded_valid_r  <= 1'b0;
        next_valid_r    <= 1'b0;
        load_active_r   <= 1'b0;
        capture_valid_r <= 1'b0;
        upper_active_r  <= 1'b0;
        upper_capture_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Cached points
  // ==========================================================================

  table_value_t low_r [NUM_LINES];
  table_value_t high_r[NUM_LINES];
  table_value_t next_r[NUM_LINES];

  always_ff @(posedge i_clk) begin
    if (capture_valid_r && loaded_overlap_r) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        if (capture_prefetch_r) begin
          next_r[l] <= table_value;
        end else if (capture_index_r[0]) begin
          high_r[l] <= table_value;
        end else begin
          low_r[l] <= table_value;
        end
      end
    end else if (capture_valid_r) begin
      if (capture_prefetch_r) begin
        next_r[capture_index_r[LINE_WIDTH-1:0]] <= table_value;
      end else if (capture_index_r[0]) begin
        high_r[capture_index_r[LOAD_INDEX_WIDTH-1:1]] <= table_value;
      end else begin
        low_r[capture_index_r[LOAD_INDEX_WIDTH-1:1]] <= table_value;
      end
    end

    if (i_pop && o_shift_hit) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        low_r[l]  <= high_r[l];
        high_r[l] <= next_r[l];
      end
    end
  end

  // Lines 4 to 15 sit on the wide clock, which runs only for 8- and 16-line
  // windows.
  gain_t                        upper_low_r   [UPPER_LINES];
  gain_t                        upper_high_r  [UPPER_LINES];
  gain_t                        upper_next_r  [UPPER_LINES];
  logic  [LINE_GROUP_WIDTH-1:0] capture_group;

  assign capture_group = upper_capture_prefetch_r ? upper_capture_index_r[LINE_GROUP_WIDTH-1:0] :
      upper_capture_index_r[UPPER_INDEX_WIDTH-1:1];

  always_ff @(posedge i_wide_clk) begin
    if (upper_capture_r) begin
      for (int j = 0; j < LINES_PER_GROUP; j++) begin
        if (upper_capture_prefetch_r) begin
          upper_next_r[LINES_PER_GROUP*32'(capture_group)+j] <= i_upper_data[GAIN_WIDTH*j+:GAIN_WIDTH];
        end else if (upper_capture_index_r[0]) begin
          upper_high_r[LINES_PER_GROUP*32'(capture_group)+j] <= i_upper_data[GAIN_WIDTH*j+:GAIN_WIDTH];
        end else begin
          upper_low_r[LINES_PER_GROUP*32'(capture_group)+j] <= i_upper_data[GAIN_WIDTH*j+:GAIN_WIDTH];
        end
      end
    end

    if (i_pop && o_shift_hit && loaded_upper_r != '0) begin
      for (int l = 0; l < UPPER_LINES; l++) begin
        upper_low_r[l]  <= upper_high_r[l];
        upper_high_r[l] <= upper_next_r[l];
      end
    end
  end

  // Points of the head's lines, shifted by one segment on a shift hit
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [CORRECTOR_LINE_WIDTH-1:0] line;
    logic [CORRECTOR_LINE_WIDTH-1:0] upper_line;

    assign line = i_head_line[lane];
    assign upper_line = line - CORRECTOR_LINE_WIDTH'(NUM_LINES);

    always_comb begin
      if (line < CORRECTOR_LINE_WIDTH'(NUM_LINES)) begin
        o_low[lane]  = o_shift_hit ? high_r[line[LINE_WIDTH-1:0]] : low_r[line[LINE_WIDTH-1:0]];
        o_high[lane] = o_shift_hit ? next_r[line[LINE_WIDTH-1:0]] : high_r[line[LINE_WIDTH-1:0]];
      end else begin
        o_low[lane] = table_value_t'({
          1'b0, o_shift_hit ? upper_high_r[upper_line] : upper_low_r[upper_line]
        });
        o_high[lane] = table_value_t'({
          1'b0, o_shift_hit ? upper_next_r[upper_line] : upper_high_r[upper_line]
        });
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_table_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_table_req |-> o_table_addr < WEIGHT_BASE + TABLE_ADDR_WIDTH'(TABLE_POINTS));

  a_upper_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upper_req |-> o_upper_addr < UPPER_TABLE_ADDR_WIDTH'(UPPER_GAIN_GROUPS * TABLE_POINTS));

  a_no_reload_while_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_reload |-> !capture_valid_r);

  a_pop_on_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_hit || o_shift_hit);

  // The upper port reads at most six words per load, the table port eight,
  // so the upper load has ended whenever the table load has.
  a_upper_ends_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_valid_r && capture_last |-> !upper_active_r && !upper_capture_r);

  a_upper_idle_at_prefetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_prefetch |-> !upper_active_r);

  a_no_upper_in_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upper_req |-> !loaded_overlap_r);
`endif

endmodule
