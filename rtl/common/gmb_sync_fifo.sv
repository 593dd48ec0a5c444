// ============================================================================
// gmb_sync_fifo.sv  Flop FIFO with first-word fall-through
// ============================================================================

module gmb_sync_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_wdata,
    input  logic                       i_pop,
    output logic [          WIDTH-1:0] o_rdata,
    output logic                       o_full,
    output logic                       o_empty,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int SLOTS = 2 ** POINTER_WIDTH;
  localparam logic [POINTER_WIDTH-1:0] LAST = POINTER_WIDTH'(DEPTH - 1);

  logic [        WIDTH-1:0] mem_r         [DEPTH];
  logic [POINTER_WIDTH-1:0] write_ptr_r;
  logic [POINTER_WIDTH-1:0] write_ptr_nxt;
  logic [POINTER_WIDTH-1:0] read_ptr_r;
  logic [POINTER_WIDTH-1:0] read_ptr_nxt;
  logic [  COUNT_WIDTH-1:0] count_r;
  logic [  COUNT_WIDTH-1:0] count_nxt;
  logic                     push;
  logic                     pop;

  assign push = i_push && !o_full;
  assign pop  = i_pop && !o_empty;

  // Pointers and count
  always_comb begin
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt = read_ptr_r;
    count_nxt = count_r;

    if (push) begin
      write_ptr_nxt = (write_ptr_r == LAST) ? '0 : write_ptr_r + 1'b1;
    end

    if (pop) begin
      read_ptr_nxt = (read_ptr_r == LAST) ? '0 : read_ptr_r + 1'b1;
    end

    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end

    // A clear wins over a push or pop in its cycle
    if (i_clear) begin
      write_ptr_nxt = '0;
      read_ptr_nxt = '0;
      count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r <= read_ptr_nxt;
      count_r <= count_nxt;
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (push && !i_clear) begin
      mem_r[write_ptr_r] <= i_wdata;
    end
  end

  // The read covers every pointer value, so it never indexes past the
  // storage. Slots from DEPTH on are never reached and read as zero.
  logic [WIDTH-1:0] slot_data[SLOTS];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    if (slot < DEPTH) begin : g_used
      assign slot_data[slot] = mem_r[slot];
    end else begin : g_spare
      assign slot_data[slot] = '0;
    end
  end

  assign o_rdata = slot_data[read_ptr_r];
  assign o_full  = (count_r == COUNT_WIDTH'(DEPTH));
  assign o_empty = (count_r == '0);
  assign o_count = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full |-> !i_push);

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty |-> !i_pop);

  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> o_empty);

  // The storage is indexed by the pointers alone, so a depth that is not a
  // power of two relies on their wrap at LAST.
  if (DEPTH < 2 ** POINTER_WIDTH) begin : g_pointer_check
    a_pointers_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_ptr_r <= LAST && write_ptr_r <= LAST);
  end

  if (DEPTH < 2 ** COUNT_WIDTH - 1) begin : g_count_check
    a_count_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_WIDTH'(DEPTH));
  end
`endif

endmodule
