// ============================================================================
// gmb_fv_bind_sum.sv  Contribution count checks for simulation
// ============================================================================

module gmb_fv_bind_sum
  import gmb_pkg::*;
#(
    parameter int NUM_SLICES = 8
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    // Window records
    input logic                            i_record_valid,
    input window_id_t                      i_window_id,
    // Line engines into every slice accumulator
    input logic                            i_engine_valid [NUM_SLICES],
    input logic                            i_engine_stop  [NUM_SLICES],
    input tag_t                            i_engine_tag   [NUM_SLICES],
    input logic                            i_engine_issued[NUM_SLICES][NUM_LINES],
    input logic signed [CONTRIB_WIDTH-1:0] i_engine_z     [NUM_SLICES][NUM_LINES],
    // Last cascade node
    input logic                            i_tail_valid,
    input logic                            i_tail_stop,
    input line_tag_t                       i_tail_tag,
    input sum_t                            i_tail_value
);

  localparam int NUM_WINDOWS = 2 ** WINDOW_ID_WIDTH;
  localparam int INDEX_WIDTH = $clog2(MAX_WINDOW);

  typedef logic [INDEX_WIDTH-1:0] index_t;

  // ==========================================================================
  // Issued contributions per slice, window, sample and line
  // ==========================================================================

  sum_t expected_r[ NUM_SLICES][NUM_WINDOWS][MAX_WINDOW] [NUM_LINES];
  logic seen_r    [NUM_WINDOWS][ MAX_WINDOW][ NUM_LINES];
  logic tail_fire;

  assign tail_fire = i_tail_valid && !i_tail_stop;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    always_ff @(posedge i_clk) begin
      if (i_record_valid) begin
        for (int n = 0; n < MAX_WINDOW; n++) begin
          for (int l = 0; l < NUM_LINES; l++) begin
            expected_r[s][i_window_id][n][l] <= '0;
          end
        end
      end else if (i_rst_n && i_engine_valid[s] && !i_engine_stop[s] &&
                   i_engine_tag[s].sample < SAMPLE_INDEX_WIDTH'(MAX_WINDOW)) begin
        for (int l = 0; l < NUM_LINES; l++) begin
          if (i_engine_issued[s][l]) begin
            expected_r[s][i_engine_tag[s].window][index_t'(i_engine_tag[s].sample)][l] <=
                expected_r[s][i_engine_tag[s].window][index_t'(i_engine_tag[s].sample)][l] +
                SUM_WIDTH'(i_engine_z[s][l]);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_record_valid) begin
      for (int n = 0; n < MAX_WINDOW; n++) begin
        for (int l = 0; l < NUM_LINES; l++) begin
          seen_r[i_window_id][n][l] <= 1'b0;
        end
      end
    end else if (i_rst_n && tail_fire && i_tail_tag.tag.sample < SAMPLE_INDEX_WIDTH'(MAX_WINDOW)) begin
      seen_r[i_tail_tag.tag.window][index_t'(i_tail_tag.tag.sample)][i_tail_tag.line] <= 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  sum_t total;
  logic seen;

  always_comb begin
    total = '0;
    seen  = 1'b0;
    if (i_tail_tag.tag.sample < SAMPLE_INDEX_WIDTH'(MAX_WINDOW)) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        total = total + expected_r[s][i_tail_tag.tag.window][index_t'(i_tail_tag.tag.sample)][i_tail_tag.line];
      end
      seen = seen_r[i_tail_tag.tag.window][index_t'(i_tail_tag.tag.sample)][i_tail_tag.line];
    end
  end

  a_sum_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_fire |-> i_tail_value == total);

  a_token_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_fire |-> !seen);

  a_sample_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_fire |-> i_tail_tag.tag.sample < SAMPLE_INDEX_WIDTH'(MAX_WINDOW));

endmodule
