// ============================================================================
// gmb_fv_bind_record.sv  Record binding checks bound into simulation
// ============================================================================

module gmb_fv_bind_record
  import gmb_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    // Binding before the deadline
    input logic                                      i_accept,
    input logic                                      i_bind_valid,
    input logic                                      i_bind_ready,
    input logic                                      i_bind_reject,
    input logic                                      i_bind_bus_error,
    input logic              [RECORD_SLOT_WIDTH-1:0] i_bind_slot,
    input record_t                                   i_bind_record,
    input record_extension_t                         i_bind_extension,
    // Windows after the deadline
    input logic                                      i_record_valid,
    input logic                                      i_skip,
    input record_t                                   i_record,
    input wide_record_t                              i_wide_record,
    input window_id_t                                i_window_id,
    input descriptor_t                               i_desc          [NUM_RECORD_SLOTS],
    input record_t                                   i_record_table  [NUM_RECORD_SLOTS],
    input wide_record_t                              i_wide_table    [NUM_RECORD_SLOTS],
    input logic                                      i_window_done,
    input window_id_t                                i_window_done_id,
    // Record fetches
    input logic                                      i_arvalid,
    input logic                                      i_arready,
    input logic              [     AXI_ID_WIDTH-1:0] i_arid
);

  localparam int NUM_WINDOWS = 2 ** WINDOW_ID_WIDTH;

  typedef logic [RECORD_SLOT_WIDTH-1:0] slot_t;

  // ==========================================================================
  // New fetches
  // ==========================================================================

  logic held_r;
  logic new_address;

  assign new_address = i_arvalid && !held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= i_arvalid && !i_arready;
    end
  end

  // ==========================================================================
  // Newest window until its deadline
  // ==========================================================================

  logic         binding_r;
  logic         bound_r;
  slot_t        bound_slot_r;
  logic         armed_r;
  wide_record_t armed_record_r;
  logic         armed;
  wide_record_t bind_wide;
  record_t      armed_four;

  assign armed      = i_bind_valid && i_bind_ready && !i_bind_reject && !i_bind_bus_error;
  assign bind_wide  = extend_record(i_bind_record, i_bind_extension);
  assign armed_four = four_line_record(armed_record_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      binding_r <= 1'b0;
      bound_r   <= 1'b0;
      armed_r   <= 1'b0;
    end else if (i_accept) begin
      binding_r <= 1'b1;
      bound_r   <= 1'b0;
      armed_r   <= 1'b0;
    end else if (i_record_valid) begin
      binding_r <= 1'b0;
    end else if (binding_r) begin
      if (i_bind_valid && !bound_r) begin
        bound_r      <= 1'b1;
        bound_slot_r <= i_bind_slot;
      end
      if (armed && !armed_r) begin
        armed_r        <= 1'b1;
        armed_record_r <= bind_wide;
      end
    end
  end

  // ==========================================================================
  // Windows in flight
  // ==========================================================================

  logic         [NUM_WINDOWS-1:0] flight_r;
  slot_t                          flight_slot_r  [NUM_WINDOWS];
  wide_record_t                   flight_record_r[NUM_WINDOWS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      if (i_window_done) begin
        flight_r[i_window_done_id] <= 1'b0;
      end
      if (i_record_valid && !i_skip) begin
        flight_r[i_window_id]        <= 1'b1;
        flight_slot_r[i_window_id]   <= bound_slot_r;
        flight_record_r[i_window_id] <= armed_record_r;
      end
    end
  end

  logic slot_refetched;
  logic slot_moved;
  logic record_changed;

  always_comb begin
    slot_refetched = 1'b0;
    slot_moved     = 1'b0;
    record_changed = 1'b0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (flight_r[w]) begin
        slot_refetched = slot_refetched || (new_address && i_arid == AXI_ID_WIDTH'(flight_slot_r[w]));
        slot_moved = slot_moved || i_desc[w].slot != flight_slot_r[w];
        record_changed = record_changed || i_wide_table[w] != flight_record_r[w] ||
            i_record_table[w] != four_line_record(flight_record_r[w]);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_bind_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      binding_r && bound_r && !i_record_valid |-> i_bind_valid && i_bind_slot == bound_slot_r);

  a_armed_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      binding_r && armed_r && !i_record_valid |-> i_bind_ready && bind_wide == armed_record_r);

  a_armed_not_refetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      binding_r && armed_r && !i_record_valid |-> !(new_address && i_arid == AXI_ID_WIDTH'(bound_slot_r)));

  a_record_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      binding_r && i_record_valid && !i_skip |-> armed_r && i_record == armed_four &&
      i_wide_record == armed_record_r && i_desc[i_window_id].slot == bound_slot_r);

  a_flight_not_refetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_refetched);

  a_flight_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_moved);

  a_flight_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !record_changed);

endmodule

// Bound into the top level, where the window control meets the sequencer
bind gmb_top gmb_fv_bind_record u_fv_bind_record (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_accept        (accept),
    .i_bind_valid    (bind_valid),
    .i_bind_ready    (bind_ready),
    .i_bind_reject   (bind_reject),
    .i_bind_bus_error(bind_bus_error),
    .i_bind_slot     (bind_slot),
    .i_bind_record   (bind_record),
    .i_bind_extension(bind_extension),
    .i_record_valid  (record_valid),
    .i_skip          (skip),
    .i_record        (record),
    .i_wide_record   (wide_record),
    .i_window_id     (window_id),
    .i_desc          (window_desc),
    .i_record_table  (window_record),
    .i_wide_table    (window_wide_record),
    .i_window_done   (window_done),
    .i_window_done_id(window_done_id),
    .i_arvalid       (o_axi_arvalid),
    .i_arready       (i_axi_arready),
    .i_arid          (o_axi_arid)
);
