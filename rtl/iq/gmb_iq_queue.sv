// ============================================================================
// gmb_iq_queue.sv  Output queue and output register of the demodulator
// ============================================================================

module gmb_iq_queue
  import gmb_pkg::*;
#(
    parameter int NUM_RECORDS = LINE_RECORDS
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Entries of the token in the last stage, in order
    input  logic         [IQ_PUSH_COUNT_WIDTH-1:0] i_push_count,
    input  iq_entry_t                              i_push_entry[IQ_MAX_PUSH],
    // Record table
    input  iq_settings_t                           i_settings  [NUM_RECORDS],
    input  iq_header_t                             i_header    [NUM_RECORDS],
    // Output register
    output logic                                   o_valid,
    output iq_entry_t                              o_entry,
    output iq_settings_t                           o_settings,
    output iq_header_t                             o_header,
    output logic                                   o_busy
);

  localparam int DEPTH = IQ_QUEUE_DEPTH;
  localparam int INDEX_WIDTH = $clog2(IQ_QUEUE_DEPTH);
  localparam int COUNT_WIDTH = INDEX_WIDTH + 1;

  typedef logic [INDEX_WIDTH-1:0] index_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  // ==========================================================================
  // Storage
  // ==========================================================================

  iq_entry_t entry_r       [DEPTH];
  index_t    write_index_r;
  index_t    read_index_r;
  count_t    count_r;
  logic      pop;
  iq_entry_t head;

  assign pop    = count_r != '0;
  assign head   = entry_r[read_index_r];
  assign o_busy = pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_index_r <= '0;
      read_index_r  <= '0;
      count_r       <= '0;
    end else begin
      write_index_r <= write_index_r + index_t'(i_push_count);
      read_index_r  <= read_index_r + index_t'(pop);
      count_r       <= count_r + count_t'(i_push_count) - count_t'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < IQ_MAX_PUSH; entry++) begin
      if (IQ_PUSH_COUNT_WIDTH'(entry) < i_push_count) begin
        entry_r[write_index_r+index_t'(entry)] <= i_push_entry[entry];
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  iq_settings_t head_settings;
  iq_header_t   head_header;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= pop;
    end
  end

  // Header fields and settings are read from the record table when the
  // open entry leaves, which is safe because a record is never reopened
  // while any of its entries is still in the unit. The last entry reads the
  // header again, because the corrector gives the final status with the
  // last sample and the table takes it then.
  always_comb begin
    head_settings = '0;
    head_header   = '0;
    for (int record = 0; record < NUM_RECORDS; record++) begin
      if (head.record == IQ_RECORD_WIDTH'(record)) begin
        head_settings = i_settings[record];
        head_header   = i_header[record];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      o_entry <= head;
      if (head.open) begin
        o_settings <= head_settings;
      end
      if (head.open || head.last) begin
        o_header <= head_header;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_push_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_count <= IQ_PUSH_COUNT_WIDTH'(IQ_MAX_PUSH));

  a_never_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r + count_t'(i_push_count) - count_t'(pop) <= count_t'(DEPTH));

  a_count_matches_indexes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_index_r - read_index_r == index_t'(count_r));

  // Cycle in which each entry was written
  logic [15:0] cycle_r;
  logic [15:0] written_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
    end
    for (int entry = 0; entry < IQ_MAX_PUSH; entry++) begin
      if (IQ_PUSH_COUNT_WIDTH'(entry) < i_push_count) begin
        written_r[write_index_r+index_t'(entry)] <= cycle_r;
      end
    end
  end

  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop |-> cycle_r - written_r[read_index_r] <= 16'(DEPTH));

  a_head_record_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> 32'(head.record) < NUM_RECORDS);

  a_open_carries_no_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop && head.open && head.data |-> !head.saturated && head.value_q == '0);
`endif

endmodule
