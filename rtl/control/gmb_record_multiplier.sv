// ============================================================================
// gmb_record_multiplier.sv  Bit-serial multiply-add and compare of the record check
// ============================================================================

module gmb_record_multiplier #(
    parameter int WIDTH            = 96,
    parameter int CHUNK_WIDTH      = 32,
    parameter int MULTIPLIER_WIDTH = 40,
    parameter int COUNT_WIDTH      = 6,
    parameter int DIGIT_WIDTH      = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request
    input logic                        i_start,
    input logic                        i_compare,
    input logic                        i_accumulate,
    input logic [           WIDTH-1:0] i_a,
    input logic [MULTIPLIER_WIDTH-1:0] i_b,
    input logic [     COUNT_WIDTH-1:0] i_length,
    input logic [           WIDTH-1:0] i_compare_y,

    // Result
    output logic             o_idle,
    output logic             o_done,
    output logic [WIDTH-1:0] o_result,
    output logic             o_carry
);

  localparam int CHUNKS = WIDTH / CHUNK_WIDTH;
  localparam int CHUNK_COUNT_WIDTH = $clog2(CHUNKS + 1);

  // Bit-serial multiply into a carry-save accumulator, then a carry-propagate
  // pass of one chunk per cycle. Each pass rotates the accumulator by one
  // chunk, so the adder always reads the low bits and the accumulator is
  // back in place for a following multiply-add. A compare runs the chunk
  // pass alone on x + ~y + 1, whose carry out is x >= y. With a digit wider
  // than one bit, each shift cycle adds one partial product per digit bit
  // into the carry-save pair, and the length counts digits.
  typedef enum logic [1:0] {
    MUL_IDLE,
    MUL_SHIFT,
    MUL_RESOLVE
  } state_e;

  state_e                         state_r;
  logic   [            WIDTH-1:0] a_r;
  logic   [ MULTIPLIER_WIDTH-1:0] b_r;
  logic   [      COUNT_WIDTH-1:0] count_r;
  logic   [            WIDTH-1:0] sum_r;
  logic   [            WIDTH-1:0] carry_r;
  logic   [            WIDTH-1:0] result_r;
  logic   [CHUNK_COUNT_WIDTH-1:0] chunk_r;
  logic                           carry_in_r;
  logic                           done_r;

  logic   [            WIDTH-1:0] addend;
  logic   [            WIDTH-1:0] shift_sum;
  logic   [            WIDTH-1:0] shift_carry;
  logic   [        CHUNK_WIDTH:0] chunk_sum;

  assign addend = b_r[0] ? a_r : '0;

  // Carry-save chain over the bits of one digit
  always_comb begin
    logic [WIDTH-1:0] partial;
    logic [WIDTH-1:0] sum;
    logic [WIDTH-1:0] carry;
    sum   = sum_r;
    carry = carry_r;
    for (int d = 0; d < DIGIT_WIDTH; d++) begin
      partial = b_r[d] ? (a_r << d) : '0;
      {sum, carry} = {
        sum ^ carry ^ partial, ((sum & carry) | (sum & partial) | (carry & partial)) << 1
      };
    end
    shift_sum   = sum;
    shift_carry = carry;
  end
  assign chunk_sum = {1'b0, sum_r[CHUNK_WIDTH-1:0]} + {1'b0, carry_r[CHUNK_WIDTH-1:0]} +
      (CHUNK_WIDTH + 1)'(carry_in_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= MUL_IDLE;
      done_r     <= 1'b0;
      chunk_r    <= '0;
      carry_in_r <= 1'b0;
      count_r    <= '0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        MUL_IDLE: begin
          if (i_start) begin
            a_r     <= i_a;
            b_r     <= i_b;
            count_r <= i_length;
            chunk_r <= '0;
            if (i_compare) begin
              sum_r      <= i_a;
              carry_r    <= ~i_compare_y;
              carry_in_r <= 1'b1;
              state_r    <= MUL_RESOLVE;
            end else begin
              if (!i_accumulate) begin
                sum_r   <= '0;
                carry_r <= '0;
              end
              carry_in_r <= 1'b0;
              state_r    <= MUL_SHIFT;
            end
          end
        end
        MUL_SHIFT: begin
          if (DIGIT_WIDTH == 1) begin
            sum_r   <= sum_r ^ carry_r ^ addend;
            carry_r <= ((sum_r & carry_r) | (sum_r & addend) | (carry_r & addend)) << 1;
          end else begin
            sum_r   <= shift_sum;
            carry_r <= shift_carry;
          end
          a_r <= a_r << DIGIT_WIDTH;
          b_r <= b_r >> DIGIT_WIDTH;
          count_r <= count_r - 1'b1;
          if (count_r == COUNT_WIDTH'(1)) begin
            state_r <= MUL_RESOLVE;
          end
        end
        default: begin
          sum_r      <= {sum_r[CHUNK_WIDTH-1:0], sum_r[WIDTH-1:CHUNK_WIDTH]};
          carry_r    <= {carry_r[CHUNK_WIDTH-1:0], carry_r[WIDTH-1:CHUNK_WIDTH]};
          result_r   <= {chunk_sum[CHUNK_WIDTH-1:0], result_r[WIDTH-1:CHUNK_WIDTH]};
          carry_in_r <= chunk_sum[CHUNK_WIDTH];
          chunk_r    <= chunk_r + 1'b1;
          if (chunk_r == CHUNK_COUNT_WIDTH'(CHUNKS - 1)) begin
            state_r <= MUL_IDLE;
            done_r  <= 1'b1;
          end
        end
      endcase
    end
  end

  assign o_idle   = (state_r == MUL_IDLE);
  assign o_done   = done_r;
  assign o_result = result_r;
  assign o_carry  = carry_in_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == MUL_IDLE);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == MUL_SHIFT |-> b_r[DIGIT_WIDTH-1:0] == '0 || a_r[WIDTH-1-:DIGIT_WIDTH] == '0);
`endif

endmodule
