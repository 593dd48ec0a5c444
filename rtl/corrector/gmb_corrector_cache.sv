// ============================================================================
// gmb_corrector_cache.sv  Gain and depth-weight table cache of the corrector
// ============================================================================

module gmb_corrector_cache
  import gmb_pkg::*;
#(
    localparam int POINT_WIDTH       = TABLE_INDEX_WIDTH,
    localparam int TABLE_VALUE_WIDTH = DEPTH_WEIGHT_WIDTH + 1,
    localparam int TABLE_ADDR_WIDTH  = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    // Head of the input FIFO
    input logic                         i_head_valid,
    input window_id_t                   i_head_window,
    input logic       [POINT_WIDTH-1:0] i_head_point,
    input logic       [ LINE_WIDTH-1:0] i_head_line,
    input logic                         i_head_bank,
    input logic                         i_head_overlap,
    input logic                         i_pop,
    input logic                         i_drop,

    // Points k and k + 1 of the head's line
    output logic                                o_hit,
    output logic                                o_shift_hit,
    output logic signed [TABLE_VALUE_WIDTH-1:0] o_low,
    output logic signed [TABLE_VALUE_WIDTH-1:0] o_high,

    // Table read port
    output logic                          o_table_req,
    output logic                          o_table_bank,
    output logic [  TABLE_ADDR_WIDTH-1:0] o_table_addr,
    input  logic [DEPTH_WEIGHT_WIDTH-1:0] i_table_data
);

  localparam int RELOAD_READS = 2 * NUM_LINES;
  localparam int LOAD_INDEX_WIDTH = $clog2(RELOAD_READS);
  localparam logic [POINT_WIDTH-1:0] LAST_POINT = POINT_WIDTH'(TABLE_POINTS - 1);
  localparam logic [TABLE_ADDR_WIDTH-1:0] WEIGHT_BASE = TABLE_ADDR_WIDTH'(NUM_LINES * TABLE_POINTS);

  typedef logic signed [TABLE_VALUE_WIDTH-1:0] table_value_t;

  function automatic logic [LOAD_INDEX_WIDTH-1:0] load_final(input logic overlap,
                                                             input logic prefetch);
    if (overlap) begin
      return prefetch ? '0 : LOAD_INDEX_WIDTH'(1);
    end
    return prefetch ? LOAD_INDEX_WIDTH'(NUM_LINES - 1) : LOAD_INDEX_WIDTH'(RELOAD_READS - 1);
  endfunction

  // Gain windows cache GAIN[l], overlap windows DEPTH_WEIGHT in every line
  logic                                loaded_valid_r;
  window_id_t                          loaded_window_r;
  logic                                loaded_bank_r;
  logic                                loaded_overlap_r;
  logic         [     POINT_WIDTH-1:0] loaded_point_r;
  table_value_t                        low_r              [NUM_LINES];
  table_value_t                        high_r             [NUM_LINES];
  table_value_t                        next_r             [NUM_LINES];
  logic                                next_valid_r;

  logic                                load_active_r;
  logic                                load_prefetch_r;
  logic         [LOAD_INDEX_WIDTH-1:0] load_index_r;
  logic         [     POINT_WIDTH-1:0] load_point_r;
  logic                                capture_valid_r;
  logic                                capture_prefetch_r;
  logic         [LOAD_INDEX_WIDTH-1:0] capture_index_r;

  logic                                head_window_match;
  logic                                start_reload;
  logic                                load_last;
  logic                                capture_last;
  logic                                start_prefetch;
  logic         [     POINT_WIDTH-1:0] prefetch_point;
  logic         [      LINE_WIDTH-1:0] request_line;
  logic         [     POINT_WIDTH-1:0] request_point;
  table_value_t                        table_value;

  assign head_window_match = loaded_valid_r && (i_head_window == loaded_window_r);
  assign o_hit = head_window_match && (i_head_point == loaded_point_r);
  assign o_shift_hit = head_window_match && next_valid_r && (i_head_point == loaded_point_r + 1'b1);
  assign start_reload = i_head_valid && !o_hit && !o_shift_hit && !load_active_r &&
      !capture_valid_r;

  // An overlap window shares one weight table across its lines, so it reads
  // each point once and fills every line with it.
  assign load_last = (load_index_r == load_final(loaded_overlap_r, load_prefetch_r));
  assign capture_last = (capture_index_r == load_final(loaded_overlap_r, capture_prefetch_r));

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

  // Request address
  always_comb begin
    if (load_prefetch_r) begin
      request_line  = load_index_r[LINE_WIDTH-1:0];
      request_point = load_point_r;
    end else begin
      request_line  = load_index_r[LOAD_INDEX_WIDTH-1:1];
      request_point = load_point_r + POINT_WIDTH'(load_index_r[0]);
    end
  end

  assign o_table_req = load_active_r;
  assign o_table_bank = loaded_bank_r;
  assign o_table_addr = loaded_overlap_r ? WEIGHT_BASE + TABLE_ADDR_WIDTH'(request_point) :
      TABLE_ADDR_WIDTH'(request_line) * TABLE_ADDR_WIDTH'(TABLE_POINTS) + TABLE_ADDR_WIDTH'(request_point);
  assign table_value = loaded_overlap_r ? table_value_t'(i_table_data[DEPTH_WEIGHT_WIDTH-1:0]) :
      table_value_t'(i_table_data[GAIN_WIDTH-1:0]);

  // Load sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_valid_r     <= 1'b0;
      loaded_window_r    <= '0;
      loaded_bank_r      <= 1'b0;
      loaded_overlap_r   <= 1'b0;
      loaded_point_r     <= '0;
      next_valid_r       <= 1'b0;
      load_active_r      <= 1'b0;
      load_prefetch_r    <= 1'b0;
      load_index_r       <= '0;
      load_point_r       <= '0;
      capture_valid_r    <= 1'b0;
      capture_prefetch_r <= 1'b0;
      capture_index_r    <= '0;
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

      if (start_reload) begin
        loaded_valid_r   <= 1'b0;
        next_valid_r     <= 1'b0;
        loaded_window_r  <= i_head_window;
        loaded_bank_r    <= i_head_bank;
        loaded_overlap_r <= i_head_overlap;
        load_active_r    <= 1'b1;
        load_prefetch_r  <= 1'b0;
        load_index_r     <= '0;
        load_point_r     <= i_head_point;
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
        load_active_r   <= 1'b1;
        load_prefetch_r <= 1'b1;
        load_index_r    <= '0;
        load_point_r    <= prefetch_point;
      end

      // The last token of a window drops the cache, so that a later window
      // with the same id loads its own bank.
      if (i_drop) begin
        loaded_valid_r  <= 1'b0;
        next_valid_r    <= 1'b0;
        load_active_r   <= 1'b0;
        capture_valid_r <= 1'b0;
      end
    end
  end

  // Cached points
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

  // Points of the head's line, shifted by one segment on a shift hit
  always_comb begin
    if (o_shift_hit) begin
      o_low  = high_r[i_head_line];
      o_high = next_r[i_head_line];
    end else begin
      o_low  = low_r[i_head_line];
      o_high = high_r[i_head_line];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_table_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_table_req |-> o_table_addr < WEIGHT_BASE + TABLE_ADDR_WIDTH'(TABLE_POINTS));

  a_no_reload_while_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_reload |-> !capture_valid_r);

  a_pop_on_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_hit || o_shift_hit);
`endif

endmodule
