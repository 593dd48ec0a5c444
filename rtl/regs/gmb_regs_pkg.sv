// ============================================================================
// gmb_regs_pkg.sv  Register offsets, decode types and byte merge
// ============================================================================

package gmb_regs_pkg;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [31:0] BLOCK_ID = 32'h474D_4231;

  localparam int TABLE_ADDR = 9;
  localparam int UPPER_GAIN_ENTRIES = 780;
  localparam int UPPER_ENTRY_WIDTH = 10;

  // Interrupt causes, up to IRQ_COMPOUND_LOSS
  localparam int CAUSE_COUNT = 8;
  localparam int STICKY_COUNT = 3;

  // ==========================================================================
  // Register offsets
  // ==========================================================================

  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_BUILD = 16'h0004;
  localparam logic [15:0] A_CTRL = 16'h0008;
  localparam logic [15:0] A_COMMIT = 16'h000C;
  localparam logic [15:0] A_STATUS = 16'h0010;
  localparam logic [15:0] A_BANK_GEN = 16'h0014;
  localparam logic [15:0] A_LAST_TX = 16'h0018;
  localparam logic [15:0] A_FRAME = 16'h001C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] A_IRQ_MOD_COUNT = 16'h0028;
  localparam logic [15:0] A_IRQ_MOD_HOLDOFF = 16'h002C;
  localparam logic [15:0] A_RING_BASE_LO = 16'h0030;
  localparam logic [15:0] A_RING_BASE_HI = 16'h0034;
  localparam logic [15:0] A_RING_SLOTS = 16'h0038;
  localparam logic [15:0] A_RING_SLOT_SHIFT = 16'h003C;
  localparam logic [15:0] A_RING_PRODUCER = 16'h0040;
  localparam logic [15:0] A_RING_CONSUMER = 16'h0044;
  localparam logic [15:0] A_RING_ERR_SLOT = 16'h0048;
  localparam logic [15:0] A_COUNTERS = 16'h0050;
  localparam logic [15:0] A_STICKY_ERR = 16'h0074;
  localparam logic [15:0] A_ISSUED_LO = 16'h0078;
  localparam logic [15:0] A_ISSUED_HI = 16'h007C;
  localparam logic [15:0] A_CNT_MISSING = 16'h0080;
  localparam logic [15:0] A_CNT_EXTRA = 16'h00A0;
  localparam logic [15:0] A_CNT_IQ_SAT = 16'h00C0;
  localparam logic [15:0] A_IQ_OPS_LO = 16'h00C4;
  localparam logic [15:0] A_IQ_OPS_HI = 16'h00C8;
  localparam logic [15:0] A_CNT_LOST_COMP = 16'h00CC;
  localparam logic [15:0] A_WINDOW_LEN = 16'h1000;
  localparam logic [15:0] A_LINE_MODE = 16'h1020;
  localparam logic [15:0] A_CHANNEL = 16'h1100;
  localparam logic [15:0] A_GAIN = 16'h1400;
  localparam logic [15:0] A_DEPTH_WEIGHT = 16'h1900;
  localparam logic [15:0] A_IQ_COEFF = 16'h1B00;
  localparam logic [15:0] A_UPPER_GAIN = 16'h2000;

  // Counters in register order, then the stream counters, CNT_IQ_SAT and
  // CNT_LOST_COMP
  localparam int NUM_GLOBAL_COUNTERS = 9;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  typedef enum logic [2:0] {
    K_NONE,
    K_GLOBAL,
    K_BANK,
    K_CHANNEL,
    K_TABLE,
    K_COEFF,
    K_UPPER
  } kind_e;

  typedef struct packed {
    kind_e                 kind;
    logic [TABLE_ADDR-1:0] index;
  } decode_t;

  // ==========================================================================
  // Byte strobes
  // ==========================================================================

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = {8{strobe[b]}};
    end
    return result;
  endfunction

endpackage
