// ============================================================================
// gmb_line_store.sv  Overlap line store and orphan flush
// ============================================================================

module gmb_line_store
  import gmb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Token accesses from the first corrector stage
    input logic          i_read,
    input logic          i_collect,
    input logic          i_write,
    input sample_index_t i_sample,
    input logic          i_line,
    input out_t          i_value,

    // Partner sample, second corrector stage
    input  sample_index_t i_partner_sample,
    input  logic          i_partner_line,
    output out_t          o_partner,

    // Orphan flush
    input  logic          i_flush_start,
    input  logic          i_flush_drop,
    input  sample_index_t i_flush_length,
    input  logic          i_flush_hurry,
    input  logic          i_flush_take,
    output logic          o_flush_valid,
    output logic          o_flush_line,
    output sample_index_t o_flush_sample,
    output logic          o_flush_first,
    output logic          o_flush_last,
    output out_t          o_flush_value,
    output logic          o_flush_active,
    output logic          o_flush_started,
    output sample_index_t o_flush_covered
);

  localparam int STORE_DEPTHS = 4;
  localparam int STORE_DEPTH_WIDTH = $clog2(STORE_DEPTHS);
  localparam int STORE_WORDS = MAX_WINDOW / STORE_DEPTHS;
  localparam int STORE_ADDR_WIDTH = $clog2(STORE_WORDS);
  localparam int STORE_LINES = 2;
  localparam int STORE_WIDTH = STORE_DEPTHS * STORE_LINES * OUT_WIDTH;
  localparam int CREDIT_WIDTH = 3;
  localparam int CYCLE_WIDTH = $clog2(CYCLES_PER_PERIOD);
  localparam logic [CYCLE_WIDTH-1:0] LAST_CYCLE = CYCLE_WIDTH'(CYCLES_PER_PERIOD - 1);

  typedef logic [STORE_ADDR_WIDTH-1:0] store_addr_t;

  function automatic int slot_base(input logic [STORE_DEPTH_WIDTH-1:0] depth, input logic line);
    return OUT_WIDTH * (STORE_LINES * 32'(depth) + 32'(line));
  endfunction

  // ==========================================================================
  // Word assembly
  // ==========================================================================

  // Lines 2 and 3 of four depths are gathered here, and the word is
  // written with the last sample of the group, which bypasses the register.
  logic [STORE_WIDTH-1:0] gather_r;
  logic [STORE_WIDTH-1:0] write_word;

  always_ff @(posedge i_clk) begin
    if (i_collect) begin
      gather_r[slot_base(i_sample[STORE_DEPTH_WIDTH-1:0], i_line)+:OUT_WIDTH] <= i_value;
    end
  end

  always_comb begin
    write_word = gather_r;
    write_word[slot_base(i_sample[STORE_DEPTH_WIDTH-1:0], i_line)+:OUT_WIDTH] = i_value;
  end

  // ==========================================================================
  // Store RAM
  // ==========================================================================

  logic                          flush_read;
  store_addr_t                   flush_addr;
  logic                          ram_en;
  store_addr_t                   ram_addr;
  logic        [STORE_WIDTH-1:0] ram_rdata;

  assign ram_en = i_read || i_write || flush_read;
  assign ram_addr = (i_read || i_write) ? i_sample[STORE_DEPTH_WIDTH+:STORE_ADDR_WIDTH] : flush_addr;

  gmb_ram_1rw #(
      .DEPTH(STORE_WORDS),
      .WIDTH(STORE_WIDTH)
  ) u_store (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (i_write),
      .i_addr (ram_addr),
      .i_wdata(write_word),
      .o_rdata(ram_rdata)
  );

  // The RAM holds its read data until the next read, so a partner word
  // serves four depths without a copy.
  logic unused_partner_word;
  assign unused_partner_word = ^i_partner_sample[SAMPLE_INDEX_WIDTH-1:STORE_DEPTH_WIDTH];
  assign o_partner = ram_rdata[slot_base(
      i_partner_sample[STORE_DEPTH_WIDTH-1:0], i_partner_line
  )+:OUT_WIDTH];

  // ==========================================================================
  // Orphan flush
  // ==========================================================================

  typedef enum logic [1:0] {
    FLUSH_IDLE,
    FLUSH_READ,
    FLUSH_EMIT
  } flush_state_t;

  flush_state_t                       state_r;
  logic                               drop_r;
  sample_index_t                      length_r;
  sample_index_t                      sample_r;
  logic                               line_r;
  logic                               started_r;
  logic          [  CREDIT_WIDTH-1:0] credit_r;
  logic          [   CYCLE_WIDTH-1:0] cycle_r;
  logic          [STORE_ADDR_WIDTH:0] words_r;

  logic                               period_end;
  logic                               sample_done;
  logic                               flush_end;

  assign flush_read = (state_r == FLUSH_READ) && !i_read && !i_write;
  assign flush_addr = sample_r[STORE_DEPTH_WIDTH+:STORE_ADDR_WIDTH];
  assign period_end = (state_r != FLUSH_IDLE) && (cycle_r == LAST_CYCLE);
  assign sample_done = i_flush_take && line_r;
  assign flush_end = sample_done && (drop_r || sample_r == length_r - 1'b1);

  // A blocked store token may push the flush ahead of its period pace, so
  // the token never waits more than one word.
  assign o_flush_valid = (state_r == FLUSH_EMIT) && (drop_r || credit_r != '0 || i_flush_hurry);
  assign o_flush_line = line_r;
  assign o_flush_sample = sample_r;
  assign o_flush_first = drop_r || (sample_r == '0);
  assign o_flush_last = drop_r || (sample_r == length_r - 1'b1);
  assign o_flush_value = drop_r ? '0 : ram_rdata[slot_base(
      sample_r[STORE_DEPTH_WIDTH-1:0], line_r
  )+:OUT_WIDTH];
  assign o_flush_active = (state_r != FLUSH_IDLE);
  assign o_flush_started = started_r;
  assign o_flush_covered = {words_r, {STORE_DEPTH_WIDTH{1'b0}}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= FLUSH_IDLE;
      drop_r    <= 1'b0;
      length_r  <= '0;
      sample_r  <= '0;
      line_r    <= 1'b0;
      started_r <= 1'b0;
      credit_r  <= '0;
      cycle_r   <= '0;
      words_r   <= '0;
    end else if (i_flush_start) begin
      state_r   <= i_flush_drop ? FLUSH_EMIT : FLUSH_READ;
      drop_r    <= i_flush_drop;
      length_r  <= i_flush_length;
      sample_r  <= '0;
      line_r    <= 1'b0;
      started_r <= 1'b0;
      credit_r  <= CREDIT_WIDTH'(1);
      cycle_r   <= '0;
      words_r   <= '0;
    end else if (state_r != FLUSH_IDLE) begin
      // Period pace
      cycle_r <= period_end ? '0 : cycle_r + 1'b1;
      if (period_end && !sample_done && credit_r != '1) begin
        credit_r <= credit_r + 1'b1;
      end else if (sample_done && !period_end && credit_r != '0) begin
        credit_r <= credit_r - 1'b1;
      end

      if (flush_read) begin
        state_r <= FLUSH_EMIT;
        words_r <= words_r + 1'b1;
      end

      if (i_flush_take) begin
        line_r <= !line_r;
      end

      if (sample_done) begin
        started_r <= 1'b1;
        sample_r  <= sample_r + 1'b1;
        if (flush_end) begin
          state_r <= FLUSH_IDLE;
        end else if (sample_r[STORE_DEPTH_WIDTH-1:0] == '1) begin
          state_r <= FLUSH_READ;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_token_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && i_write));

  a_write_collects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> i_collect);

  a_no_partner_during_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush_active |-> !i_read);

  a_take_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_take |-> o_flush_valid);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_start |-> !o_flush_active);

  a_sample_in_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_read || i_write) |-> i_sample < SAMPLE_INDEX_WIDTH'(MAX_WINDOW));

  a_flush_length_in_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_start && !i_flush_drop |-> i_flush_length <= SAMPLE_INDEX_WIDTH'(MAX_WINDOW) &&
      i_flush_length != '0);
`endif

endmodule
