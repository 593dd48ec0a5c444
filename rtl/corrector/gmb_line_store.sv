// ============================================================================
// gmb_line_store.sv  Compounding store, overlap lines and orphan flush
// ============================================================================

module gmb_line_store
  import gmb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wide_enable,

    // Overlap token accesses from the first corrector stage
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
    output sample_index_t o_flush_covered,

    // Partials of 8- and 16-line groups: word read from the first stage,
    // partials of each lane in the second, results gathered from the last
    input  logic                        i_group_read,
    input  logic [STORE_ADDR_WIDTH-1:0] i_group_read_addr,
    input  logic [STORE_SLOT_WIDTH-1:0] i_partial_slot   [NUM_LANES],
    output out_t                        o_partial        [NUM_LANES],
    input  logic                        i_gather,
    input  logic [STORE_SLOT_WIDTH-1:0] i_gather_slot,
    input  logic [STORE_ADDR_WIDTH-1:0] i_gather_addr,
    input  out_t                        i_gather_value   [NUM_LANES],
    output logic                        o_write_pending
);

  localparam int STORE_DEPTHS = 4;
  localparam int STORE_DEPTH_WIDTH = $clog2(STORE_DEPTHS);
  localparam int PART_WORDS = COMPOUND_WORDS / STORE_PARTS;
  localparam int PART_ADDR_WIDTH = $clog2(PART_WORDS);
  localparam int STORE_LINES = 2;
  localparam int STORE_WIDTH = STORE_DEPTHS * STORE_LINES * OUT_WIDTH;
  localparam int CREDIT_WIDTH = 3;
  localparam int CYCLE_WIDTH = $clog2(CYCLES_PER_PERIOD);
  localparam logic [CYCLE_WIDTH-1:0] LAST_CYCLE = CYCLE_WIDTH'(CYCLES_PER_PERIOD - 1);
  localparam logic [STORE_SLOT_WIDTH-1:0] LAST_PAIR_SLOT = STORE_SLOT_WIDTH'(STORE_SLOTS - 2);

  typedef logic [PART_ADDR_WIDTH-1:0] overlap_addr_t;
  typedef logic [STORE_ADDR_WIDTH-1:0] store_addr_t;
  typedef logic [STORE_WIDTH-1:0] store_word_t;

  function automatic int slot_base(input logic [STORE_DEPTH_WIDTH-1:0] depth, input logic line);
    return OUT_WIDTH * (STORE_LINES * 32'(depth) + 32'(line));
  endfunction

  // ==========================================================================
  // Overlap word assembly
  // ==========================================================================

  // Lines 2 and 3 of four depths are gathered here, and the word is
  // written with the last sample of the group, which bypasses the register.
  store_word_t overlap_r;
  store_word_t overlap_word;

  always_ff @(posedge i_clk) begin
    if (i_collect) begin
      overlap_r[slot_base(i_sample[STORE_DEPTH_WIDTH-1:0], i_line)+:OUT_WIDTH] <= i_value;
    end
  end

  always_comb begin
    overlap_word = overlap_r;
    overlap_word[slot_base(i_sample[STORE_DEPTH_WIDTH-1:0], i_line)+:OUT_WIDTH] = i_value;
  end

  // ==========================================================================
  // Group word assembly
  // ==========================================================================

  // The eight results of a word arrive two per cycle, lanes 0 and 1 in
  // slots 2 i and 2 i + 1. The word moves to the write register with its
  // last pair and waits there for a cycle without a read.
  logic        [OUT_WIDTH*(STORE_SLOTS-2)-1:0] gather_r;
  store_word_t                                 write_word_r;
  store_addr_t                                 write_addr_r;
  logic                                        write_valid_r;
  logic                                        word_done;
  logic                                        group_write;

  assign word_done   = i_gather && (i_gather_slot == LAST_PAIR_SLOT);
  assign group_write = write_valid_r && !i_group_read;

  // Wide clock of the store, gated on the corrector's wide enable, so that
  // the store takes no clock but i_clk
  logic wide_clk;

  gmb_clock_gate u_wide_gate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_wide_enable),
      .o_gclk (wide_clk)
  );

  always_ff @(posedge wide_clk) begin
    if (i_gather && !word_done) begin
      gather_r[OUT_WIDTH*32'(i_gather_slot)+:OUT_WIDTH]     <= i_gather_value[0];
      gather_r[OUT_WIDTH*(32'(i_gather_slot)+1)+:OUT_WIDTH] <= i_gather_value[1];
    end

    if (word_done) begin
      write_word_r <= {i_gather_value[1], i_gather_value[0], gather_r};
      write_addr_r <= i_gather_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else if (word_done) begin
      write_valid_r <= 1'b1;
    end else if (group_write) begin
      write_valid_r <= 1'b0;
    end
  end

  assign o_write_pending = write_valid_r;

  // ==========================================================================
  // Store RAM
  // ==========================================================================

  // Four parts of 4,096 words, of which overlap lines use part 0 alone
  logic                                 flush_read;
  overlap_addr_t                        flush_addr;
  logic                                 overlap_access;
  logic                                 ram_en;
  logic                                 ram_we;
  store_addr_t                          ram_addr;
  store_word_t                          ram_wdata;
  logic          [STORE_PART_WIDTH-1:0] ram_part;
  logic          [STORE_PART_WIDTH-1:0] read_part_r;
  store_word_t                          part_rdata     [STORE_PARTS];
  store_word_t                          ram_rdata;

  assign overlap_access = i_read || i_write || flush_read;
  assign ram_en = overlap_access || i_group_read || group_write;
  assign ram_we = i_write || group_write;

  always_comb begin
    if (i_read || i_write) begin
      ram_addr  = store_addr_t'(i_sample[STORE_DEPTH_WIDTH+:PART_ADDR_WIDTH]);
      ram_wdata = overlap_word;
    end else if (flush_read) begin
      ram_addr  = store_addr_t'(flush_addr);
      ram_wdata = overlap_word;
    end else if (i_group_read) begin
      ram_addr  = i_group_read_addr;
      ram_wdata = write_word_r;
    end else begin
      ram_addr  = write_addr_r;
      ram_wdata = write_word_r;
    end
  end

  assign ram_part = ram_addr[STORE_ADDR_WIDTH-1:PART_ADDR_WIDTH];

  // Each part takes its address through its own select, so that no single
  // net drives the address pins of all 40 macros. A part that is not
  // selected sees address 0.
  logic [PART_ADDR_WIDTH-1:0] part_addr[STORE_PARTS];

  for (genvar part = 0; part < STORE_PARTS; part++) begin : g_part
    assign part_addr[part] = ram_addr[PART_ADDR_WIDTH-1:0] &
        {PART_ADDR_WIDTH{ram_part == STORE_PART_WIDTH'(part)}};

    gmb_ram_1rw #(
        .DEPTH(PART_WORDS),
        .WIDTH(STORE_WIDTH)
    ) u_store (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (ram_en && (ram_part == STORE_PART_WIDTH'(part))),
        .i_we   (ram_we),
        .i_addr (part_addr[part]),
        .i_wdata(ram_wdata),
        .o_rdata(part_rdata[part])
    );
  end

  // Each part holds its read data until its next read, so the register
  // that selects a part loads only on a read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_part_r <= '0;
    end else if (ram_en && !ram_we) begin
      read_part_r <= ram_part;
    end
  end

  assign ram_rdata = part_rdata[read_part_r];

  // The RAM holds its read data until the next read, so a partner word
  // serves four depths without a copy.
  logic unused_partner_word;
  assign unused_partner_word = ^i_partner_sample[SAMPLE_INDEX_WIDTH-1:STORE_DEPTH_WIDTH];
  assign o_partner = ram_rdata[slot_base(
      i_partner_sample[STORE_DEPTH_WIDTH-1:0], i_partner_line
  )+:OUT_WIDTH];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_partial
    assign o_partial[lane] = ram_rdata[OUT_WIDTH*32'(i_partial_slot[lane])+:OUT_WIDTH];
  end

  // ==========================================================================
  // Orphan flush
  // ==========================================================================

  typedef enum logic [1:0] {
    FLUSH_IDLE,
    FLUSH_READ,
    FLUSH_EMIT
  } flush_state_t;

  flush_state_t                      state_r;
  logic                              drop_r;
  sample_index_t                     length_r;
  sample_index_t                     sample_r;
  logic                              line_r;
  logic                              started_r;
  logic          [ CREDIT_WIDTH-1:0] credit_r;
  logic          [  CYCLE_WIDTH-1:0] cycle_r;
  logic          [PART_ADDR_WIDTH:0] words_r;

  logic                              period_end;
  logic                              sample_done;
  logic                              flush_end;

  assign flush_read = (state_r == FLUSH_READ) && !i_read && !i_write;
  assign flush_addr = sample_r[STORE_DEPTH_WIDTH+:PART_ADDR_WIDTH];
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

  // Overlap lines and group partials never share a window
  a_one_kind_of_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(overlap_access && (i_group_read || write_valid_r || i_gather)));

  // Reads come at least four cycles apart, so a word waits at most one
  // cycle for the port and the write register is free at the next word.
  a_write_waits_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_valid_r && !group_write |=> group_write);

  a_write_register_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_done |-> !write_valid_r || group_write);

  a_gather_pairs_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gather |-> !i_gather_slot[0]);
`endif

endmodule
