// ============================================================================
// gmb_pkg.sv  Shared types, widths and layouts
// ============================================================================

package gmb_pkg;

  // ==========================================================================
  // Timing
  // ==========================================================================

  localparam int CYCLES_PER_PERIOD = 9;
  localparam int SLOT_WIDTH = 4;
  localparam int WRITE_SLOT = 8;
  localparam int READ_LAG = 272;
  localparam int RECORD_DEADLINE = 240;
  localparam int DELAY_LAG = READ_LAG - 2;
  localparam int OFFSET_LAG = READ_LAG - 4;
  localparam int WAKE_LEAD = 16;
  localparam int WAKE_PERIOD = RECORD_DEADLINE + 2;
  localparam int RECORD_LEAD = 264;
  localparam int RESUME_WAKE = WAKE_PERIOD + RECORD_LEAD + 1;
  localparam int PERIOD_WIDTH = 16;
  localparam int TICK_SKEW = 4;
  localparam int TICK_LEAD = TICK_SKEW + 1;
  localparam int MAX_WINDOW = 16384;
  localparam int MIN_WINDOW = 256;

  // ==========================================================================
  // Slices and channels
  // ==========================================================================

  localparam int LANES_PER_STREAM = 16;
  localparam int CHANNELS_PER_SLICE = 8;
  localparam int SLICES_PER_STREAM = 2;
  localparam int NUM_LINES = 4;
  localparam int LINE_WIDTH = 2;
  localparam int CHANNEL_INDEX_WIDTH = 3;

  // ==========================================================================
  // Samples and buffer words
  // ==========================================================================

  localparam int AFE_DATA_WIDTH = 256;
  localparam int CONTAINER_WIDTH = 16;
  localparam int SAMPLE_WIDTH = 14;
  localparam int REMAP_WIDTH = 4;
  localparam int SAMPLES_PER_WORD = 8;
  localparam int WORD_WIDTH = SAMPLES_PER_WORD * SAMPLE_WIDTH;
  localparam int WINDOW_WORDS = 3;
  localparam int WINDOW_SAMPLES = WINDOW_WORDS * SAMPLES_PER_WORD;
  localparam int NUM_BANKS = 3;
  localparam int ROWS_PER_CHANNEL = 22;
  localparam int BANK_DEPTH = ROWS_PER_CHANNEL * CHANNELS_PER_SLICE;
  localparam int BANK_ADDR_WIDTH = 8;
  localparam int RING_WORDS = NUM_BANKS * ROWS_PER_CHANNEL;

  typedef logic signed [SAMPLE_WIDTH-1:0] sample_t;
  typedef logic [WORD_WIDTH-1:0] word_t;
  typedef logic [WINDOW_WORDS*WORD_WIDTH-1:0] window_t;

  // ==========================================================================
  // Bank and row of a buffer word
  // ==========================================================================

  // With x = k + 66 = 64 h + l, k mod 3 is (h + l) mod 3 and (k / 3) mod 22
  // is ((h + l) / 3 - h) mod 22, because 64 is 1 modulo 3 and 21 is -1
  // modulo 22. The read scheduler and the write pointer both register every
  // step, one per pipeline stage. The row bias keeps the unwrapped row
  // positive for h up to 132.
  localparam int BANK_INDEX_WIDTH = 2;
  localparam int ROW_INDEX_WIDTH = 5;
  localparam int PLACE_WORD_WIDTH = 14;
  localparam int PLACE_DIGIT_SHIFT = 6;
  localparam int PLACE_DIGIT_WIDTH = PLACE_WORD_WIDTH - PLACE_DIGIT_SHIFT;
  localparam int PLACE_THIRD_MULTIPLIER = 171;
  localparam int PLACE_THIRD_SHIFT = 9;
  localparam int PLACE_ROW_BIAS = ROWS_PER_CHANNEL * 6;
  localparam int PLACE_ROW_STEPS = 4;

  typedef logic [PLACE_DIGIT_WIDTH-1:0] place_digit_t;

  typedef struct packed {
    place_digit_t high;
    place_digit_t sum;
  } word_digits_t;

  typedef struct packed {
    logic [BANK_INDEX_WIDTH-1:0] bank;
    place_digit_t                row;
  } word_place_t;

  function automatic word_digits_t word_digits(input logic [PLACE_WORD_WIDTH-1:0] word);
    logic         [PLACE_WORD_WIDTH-1:0] ring_index;
    word_digits_t                        digits;

    ring_index  = word + PLACE_WORD_WIDTH'(RING_WORDS);
    digits.high = place_digit_t'(ring_index >> PLACE_DIGIT_SHIFT);
    digits.sum  = digits.high + place_digit_t'(ring_index[PLACE_DIGIT_SHIFT-1:0]);
    return digits;
  endfunction

  function automatic word_place_t word_place(input word_digits_t digits);
    logic         [PLACE_DIGIT_WIDTH+8:0] product;
    place_digit_t                         third;
    word_place_t                          place;

    product    = (PLACE_DIGIT_WIDTH + 9)'(digits.sum) * (PLACE_DIGIT_WIDTH + 9)'(PLACE_THIRD_MULTIPLIER);
    third = place_digit_t'(product >> PLACE_THIRD_SHIFT);
    place.bank = BANK_INDEX_WIDTH'(digits.sum - third * place_digit_t'(NUM_BANKS));
    place.row = third - digits.high + place_digit_t'(PLACE_ROW_BIAS);
    return place;
  endfunction

  function automatic logic [ROW_INDEX_WIDTH-1:0] wrap_row(input place_digit_t row);
    place_digit_t remainder;

    remainder = row;
    for (int step = PLACE_ROW_STEPS - 1; step >= 0; step--) begin
      if (remainder >= place_digit_t'(ROWS_PER_CHANNEL << step)) begin
        remainder = remainder - place_digit_t'(ROWS_PER_CHANNEL << step);
      end
    end
    return ROW_INDEX_WIDTH'(remainder);
  endfunction

  // ==========================================================================
  // Indexes and tags
  // ==========================================================================

  localparam int SAMPLE_INDEX_WIDTH = 15;
  localparam int WINDOW_ID_WIDTH = 2;
  localparam int TX_INDEX_WIDTH = 12;
  localparam int FRAME_WIDTH = 16;

  typedef logic [SAMPLE_INDEX_WIDTH-1:0] sample_index_t;
  typedef logic [WINDOW_ID_WIDTH-1:0] window_id_t;

  localparam sample_index_t NEVER_WAKE = '1;

  typedef struct packed {
    window_id_t            window;
    sample_index_t sample;
    logic                  last;
  } tag_t;

  typedef struct packed {
    tag_t                  tag;
    logic [LINE_WIDTH-1:0] line;
  } line_tag_t;

  // ==========================================================================
  // Geometry and delays
  // ==========================================================================

  localparam int PITCH_WIDTH = 12;
  localparam int POSITION_WIDTH = 20;
  localparam int SINE_WIDTH = 16;
  localparam int FNUMBER_WIDTH = 8;
  localparam int SINE_LIMIT_45 = 23170;
  localparam int DELAY_WIDTH = 22;
  localparam int DELAY_INT_WIDTH = DELAY_WIDTH - 6;
  localparam int PHASE_WIDTH = 6;
  localparam int ROOT_WIDTH = 21;
  localparam int FINE_ROOT_WIDTH = 24;
  localparam int OFFSET_WIDTH = 24;
  localparam int MAX_REL_DELAY = 248;
  localparam int MAX_SPREAD = 13;
  localparam int TAP_OFFSET_WIDTH = 5;

  typedef logic signed [POSITION_WIDTH-1:0] position_t;
  typedef logic signed [SINE_WIDTH-1:0] sine_t;
  typedef logic [DELAY_WIDTH-1:0] delay_t;
  typedef logic [DELAY_INT_WIDTH-1:0] delay_int_t;
  typedef logic [PHASE_WIDTH-1:0] phase_t;

  // ==========================================================================
  // Delays of multi-line banks
  // ==========================================================================

  localparam int NUM_ROOT_ENGINES = 3;
  localparam int ENGINE_RADICAND_WIDTH = 47;
  localparam int ROOT_LATENCY = 29;
  localparam int FOUR_LINE_KNOT_SLOTS = 3;
  localparam int WIDE_KNOT_SLOTS = 4;
  localparam int SOURCE_USED_WIDTH = 20;
  localparam int SOURCE_SQUARE_WIDTH = 38;
  localparam int COSINE_WIDTH = 23;
  localparam int MIN_APERTURE_DEPTH = 8;
  localparam int FOUR_LINE_APERTURE_DEPTH = 32;

  // ==========================================================================
  // Filter, weights and sums
  // ==========================================================================

  localparam int NUM_PHASES = 64;
  localparam int NUM_TAPS = 4;
  localparam int COEFF_WIDTH = 16;
  localparam int COEFF_FRAC = 14;
  localparam int FILTER_WIDTH = 16;
  localparam int WEIGHT_WIDTH = 15;
  localparam int WEIGHT_INDEX_WIDTH = 7;
  localparam int NUM_SHAPES = 4;
  localparam int SHAPE_WIDTH = 2;
  localparam int PRODUCT_SHIFT = 11;
  localparam int CONTRIB_WIDTH = 19;
  localparam int PARTIAL_WIDTH = 22;
  localparam int SUM_WIDTH = 27;
  localparam int OUT_WIDTH = 24;
  localparam int OUT16_WIDTH = 16;

  typedef logic signed [COEFF_WIDTH-1:0] coeff_t;
  typedef logic [WEIGHT_WIDTH-1:0] weight_t;
  typedef logic signed [PARTIAL_WIDTH-1:0] partial_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_t;
  typedef logic signed [OUT_WIDTH-1:0] out_t;

  // ==========================================================================
  // Line groups of the buffer and the accumulator
  // ==========================================================================

  localparam int FILL_LEAD = 8;
  localparam int MAX_REL_DELAY_8 = 247;
  localparam int MAX_REL_DELAY_16 = 245;
  localparam int GROUP_WINDOW_WORDS = 4;
  localparam int FIRST_QUEUE_DEPTH = 2;
  localparam int GROUP_QUEUE_DEPTH = 4;

  // ==========================================================================
  // Corrector tables
  // ==========================================================================

  localparam int TABLE_POINTS = 65;
  localparam int TABLE_INDEX_WIDTH = 7;
  localparam int TABLE_STEP_SHIFT = 8;
  localparam int GAIN_WIDTH = 16;
  localparam int GAIN_FRAC = 14;
  localparam int DEPTH_WEIGHT_WIDTH = 17;
  localparam int DEPTH_WEIGHT_ONE = 32768;

  // ==========================================================================
  // Corrector lanes and compounding store
  // ==========================================================================

  localparam int CORRECTOR_LINES = 16;
  localparam int CORRECTOR_LINE_WIDTH = 4;
  localparam int LANE_RECORD_WIDTH = 3;
  localparam int CONTRIBUTIONS_WIDTH = 4;
  localparam int HEADER_LINES_WIDTH = 5;
  localparam int GROUP_SIZE_FIELD_WIDTH = 4;
  localparam int GROUP_POSITION_FIELD_WIDTH = 3;
  localparam int STORE_ADDR_WIDTH = 14;
  localparam int STORE_PARTS = 4;
  localparam int STORE_PART_WIDTH = 2;
  localparam int STORE_SLOTS = 8;
  localparam int STORE_SLOT_WIDTH = 3;
  localparam int UPPER_GAIN_GROUPS = 3;
  localparam int UPPER_TABLE_ADDR_WIDTH = 8;
  localparam int LOST_COUNT_WIDTH = 5;

  typedef sine_t [CORRECTOR_LINES-1:0] line_sines_t;

  // Compounding fields of a window's record
  typedef struct packed {
    logic                                  compound;
    logic                                  diverging;
    logic [GROUP_SIZE_FIELD_WIDTH-1:0]     group_size;
    logic [GROUP_POSITION_FIELD_WIDTH-1:0] position;
  } compound_fields_t;

  // Operations of a corrector lane
  typedef enum logic [1:0] {
    LANE_GAIN,
    LANE_COMBINE,
    LANE_PASS,
    LANE_NONE
  } lane_op_t;

  // Line sample in a corrector lane
  typedef struct packed {
    logic                            orphan;
    logic                            kept;
    logic                            dropped;
    lane_op_t                        op;
    logic                            store;
    logic                            read;
    logic                            add;
    logic                            gather;
    logic                            emit;
    logic                            first;
    logic                            last;
    logic                            window_last;
    logic [LANE_RECORD_WIDTH-1:0]    record;
    window_id_t                      window;
    sample_index_t sample;
    logic [CORRECTOR_LINE_WIDTH-1:0] line;
  } lane_entry_t;

  // ==========================================================================
  // Frame-table record
  // ==========================================================================

  localparam int RECORD_BYTES = 64;
  localparam int NUM_ZONES = 4;
  localparam int ZONE_BOUND_WIDTH = 15;
  localparam int SPACING_WIDTH = 4;
  localparam int MIN_SPACING_LOG2 = 3;
  localparam int MAX_SPACING_LOG2 = 8;
  localparam int NUM_RECORD_SLOTS = 4;
  localparam int RECORD_SLOT_WIDTH = 2;

  typedef struct packed {
    logic [TX_INDEX_WIDTH-1:0]                  tx_index;
    logic                                       overlap;
    logic [SHAPE_WIDTH-1:0]                     shape;
    logic [FNUMBER_WIDTH-1:0]                   fnumber;
    sine_t                                      sine_tx;
    sine_t [NUM_LINES-1:0]                      sine;
    sine_t [NUM_LINES-1:0]                      cosine;
    logic [NUM_ZONES-2:0][ZONE_BOUND_WIDTH-1:0] zone_bound;
    logic [NUM_ZONES-1:0][SPACING_WIDTH-1:0]    spacing_log2;
  } record_t;

  // ==========================================================================
  // Records of multi-line banks
  // ==========================================================================

  localparam int MAX_RECORD_LINES = 16;
  localparam int RECORD_STORED_BITS = 784;
  localparam int RECORD_LOW_BITS = 272;
  localparam int GROUP_SIZE_WIDTH = 4;
  localparam int GROUP_POSITION_WIDTH = 3;
  localparam int UPPER_GAIN_WORDS = 195;
  localparam int UPPER_GAIN_WIDTH = 64;
  localparam int UPPER_GAIN_ADDR_WIDTH = 8;
  localparam int REGS_IQ_STEP_WIDTH = 5;

  // Equal to LINE_MODE_WIDTH and SOURCE_WIDTH, which are declared further down
  localparam int RECORD_LINE_MODE_WIDTH = 2;
  localparam int RECORD_SOURCE_WIDTH = 32;

  typedef struct packed {
    logic [TX_INDEX_WIDTH-1:0]                  tx_index;
    logic [RECORD_LINE_MODE_WIDTH-1:0]          line_mode;
    logic                                       overlap;
    logic [SHAPE_WIDTH-1:0]                     shape;
    logic                                       diverging;
    logic                                       compound;
    logic [FNUMBER_WIDTH-1:0]                   fnumber;
    sine_t                                      sine_tx;
    logic [GROUP_SIZE_WIDTH-1:0]                group_size;
    logic [GROUP_POSITION_WIDTH-1:0]            position;
    logic signed [RECORD_SOURCE_WIDTH-1:0]      source_x;
    logic signed [RECORD_SOURCE_WIDTH-1:0]      source_z;
    logic [NUM_ZONES-2:0][ZONE_BOUND_WIDTH-1:0] zone_bound;
    logic [NUM_ZONES-1:0][SPACING_WIDTH-1:0]    spacing_log2;
    sine_t [MAX_RECORD_LINES-1:0]               sine;
    sine_t [MAX_RECORD_LINES-1:0]               cosine;
  } wide_record_t;

  // Fields of a wide record beyond the released record_t
  typedef struct packed {
    logic [RECORD_LINE_MODE_WIDTH-1:0]     line_mode;
    logic                                  diverging;
    logic                                  compound;
    logic [GROUP_SIZE_WIDTH-1:0]           group_size;
    logic [GROUP_POSITION_WIDTH-1:0]       position;
    logic signed [RECORD_SOURCE_WIDTH-1:0] source_x;
    logic signed [RECORD_SOURCE_WIDTH-1:0] source_z;
    sine_t [MAX_RECORD_LINES-1:NUM_LINES]  sine;
    sine_t [MAX_RECORD_LINES-1:NUM_LINES]  cosine;
  } record_extension_t;

  function automatic wide_record_t extend_record(input record_t record,
                                                 input record_extension_t extension);
    wide_record_t wide;

    wide.tx_index                             = record.tx_index;
    wide.line_mode                            = extension.line_mode;
    wide.overlap                              = record.overlap;
    wide.shape                                = record.shape;
    wide.diverging                            = extension.diverging;
    wide.compound                             = extension.compound;
    wide.fnumber                              = record.fnumber;
    wide.sine_tx                              = record.sine_tx;
    wide.group_size                           = extension.group_size;
    wide.position                             = extension.position;
    wide.source_x                             = extension.source_x;
    wide.source_z                             = extension.source_z;
    wide.zone_bound                           = record.zone_bound;
    wide.spacing_log2                         = record.spacing_log2;
    wide.sine[NUM_LINES-1:0]                  = record.sine;
    wide.cosine[NUM_LINES-1:0]                = record.cosine;
    wide.sine[MAX_RECORD_LINES-1:NUM_LINES]   = extension.sine;
    wide.cosine[MAX_RECORD_LINES-1:NUM_LINES] = extension.cosine;
    return wide;
  endfunction

  // Lines 4 to 15 and the new fields are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_t four_line_record(input wide_record_t wide);
    record_t record;

    record.tx_index     = wide.tx_index;
    record.overlap      = wide.overlap;
    record.shape        = wide.shape;
    record.fnumber      = wide.fnumber;
    record.sine_tx      = wide.sine_tx;
    record.sine         = wide.sine[NUM_LINES-1:0];
    record.cosine       = wide.cosine[NUM_LINES-1:0];
    record.zone_bound   = wide.zone_bound;
    record.spacing_log2 = wide.spacing_log2;
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Window descriptor
  // ==========================================================================

  typedef struct packed {
    logic [RECORD_SLOT_WIDTH-1:0] slot;
    logic                         bank;
    logic [FRAME_WIDTH-1:0]       frame;
    logic [TX_INDEX_WIDTH-1:0]    tx_index;
    sample_index_t                length;
    logic                         skip;
  } descriptor_t;

  // ==========================================================================
  // Line status and ring header
  // ==========================================================================

  localparam int STATUS_WIDTH = 8;
  localparam int ST_MISSING_SAMPLE = 0;
  localparam int ST_WINDOW_FAULT = 1;
  localparam int ST_DROPPED = 2;
  localparam int ST_BUS_ERROR = 3;
  localparam int ST_NO_PARTNER = 4;
  localparam int ST_COMBINED = 5;
  localparam int ST_TAG_ERROR = 6;
  localparam int ST_NO_FIT = 7;

  typedef logic [STATUS_WIDTH-1:0] status_t;

  localparam int HEADER_BYTES = 32;
  localparam int AXI_DATA_WIDTH = 128;
  localparam int AXI_ADDR_WIDTH = 40;
  localparam int AXI_ID_WIDTH = 4;
  localparam int MAX_BURST_BEATS = 16;
  localparam int LINE_FIFO_DEPTH = 256;
  localparam int LINE_RECORDS = 6;
  localparam int LINE_REGION_BEATS = 42;

  // ==========================================================================
  // IQ demodulation
  // ==========================================================================

  localparam int IQ_DECIM_WIDTH = 2;
  localparam int IQ_PHASE_WIDTH = 16;
  localparam int IQ_BRANCH_TAPS = 8;
  localparam int IQ_MAX_TAPS = 64;
  localparam int IQ_COEFF_INDEX_WIDTH = 6;
  localparam int IQ_COEFF_WIDTH = 18;
  localparam int IQ_COEFF_FRAC = 16;
  localparam int IQ_TABLE_PHASE_WIDTH = 10;
  localparam int IQ_TABLE_ROUND = 32;
  localparam int IQ_QUARTER = 256;
  localparam int IQ_TRIG_WIDTH = 18;
  localparam int IQ_TRIG_AMPLITUDE = 131071;
  localparam int IQ_MIX_SHIFT = 17;
  localparam int IQ_PRODUCT_WIDTH = OUT_WIDTH + IQ_COEFF_WIDTH;
  localparam int IQ_TERM_SHIFT = 8;
  localparam int IQ_TERM_WIDTH = IQ_PRODUCT_WIDTH - IQ_TERM_SHIFT;
  localparam int IQ_ACC_WIDTH = 40;
  localparam int IQ_OUT_SHIFT = 8;
  localparam int IQ_LEAD = 4;
  localparam int IQ_TAIL = 4;
  localparam int IQ_MAX_PUSH = IQ_TAIL + 1;
  localparam int IQ_QUEUE_DEPTH = 32;
  localparam int IQ_MAX_LATENCY = 10;
  localparam int IQ_OPS_WIDTH = 64;
  localparam int IQ_OPS_STEP_WIDTH = 4;
  localparam int IQ_SAT_STEP_WIDTH = 4;
  localparam int IQ_TABLE_ENTRIES = IQ_QUARTER + 1;
  localparam int IQ_TABLE_INDEX_WIDTH = 9;
  localparam int IQ_ANGLE_WIDTH = IQ_TABLE_PHASE_WIDTH - 2;
  localparam int IQ_MAGNITUDE_WIDTH = IQ_TRIG_WIDTH - 1;
  localparam int IQ_RECORD_WIDTH = $clog2(LINE_RECORDS);
  localparam int IQ_PUSH_COUNT_WIDTH = 3;
  localparam int IQ_MIX_STAGES = 4;
  localparam int IQ_LATENCY = 9;

  typedef logic signed [IQ_COEFF_WIDTH-1:0] iq_coeff_t;
  typedef logic signed [IQ_TRIG_WIDTH-1:0] iq_trig_t;
  typedef logic signed [IQ_ACC_WIDTH-1:0] iq_acc_t;
  typedef logic [IQ_PHASE_WIDTH-1:0] iq_phase_t;
  typedef iq_coeff_t [IQ_MAX_TAPS-1:0] iq_table_t;

  // IQ fields of one register bank
  typedef struct packed {
    logic                      iq;
    logic [IQ_DECIM_WIDTH-1:0] decim;
    iq_phase_t                 phase_inc;
  } iq_bank_t;

  // Settings a record takes with its first token
  typedef struct packed {
    logic                      iq;
    logic [IQ_DECIM_WIDTH-1:0] decim;
    iq_phase_t                 phase_inc;
    logic                      format16;
    logic                      bank;
  } iq_settings_t;

  // Token in the pipeline of the demodulator
  typedef struct packed {
    logic                       valid;
    logic                       iq;
    logic                       data;
    logic                       first;
    logic                       last;
    logic [IQ_RECORD_WIDTH-1:0] record;
  } iq_token_t;

  // Output queue entry
  typedef struct packed {
    logic [IQ_RECORD_WIDTH-1:0] record;
    logic                       open;
    logic                       data;
    logic                       last;
    logic                       saturated;
    out_t                       value;
    out_t                       value_q;
  } iq_entry_t;

  // Header status bit kept beside status_t by the DMA
  localparam int ST_SATURATED = 8;

  // ==========================================================================
  // Back-end lanes
  // ==========================================================================

  // LINE_NUMBER_WIDTH is declared after this section, so the header line
  // width has a name of its own here, and the lanes check the two agree.
  localparam int HEADER_LINE_WIDTH = 4;
  localparam int CONTRIB_COUNT_WIDTH = 4;
  localparam int LINES_FIELD_WIDTH = 5;
  localparam int IQ_EVENT_OPS_WIDTH = 5;
  localparam int IQ_EVENT_SAT_WIDTH = 5;
  localparam int DMA_CONTEXTS = 32;
  localparam int FOUR_LINE_CONTEXTS = 8;
  localparam int CONTEXT_GROUP = 8;
  localparam int DMA_REGIONS = 16;
  localparam int LINE_FIFO_ROWS = 1024;
  localparam int LINE_FIFO_BANK_ROWS = 256;
  localparam int LANE_FIFO_BASE = 512;

  // Header fields of the multi-line modes
  typedef struct packed {
    logic                           compound;
    logic                           diverging;
    logic [CONTRIB_COUNT_WIDTH-1:0] contrib;
    logic [LINES_FIELD_WIDTH-1:0]   lines;
    logic                           incomplete;
    logic                           stored;
  } lane_fields_t;

  // Header fields of a record, kept from its first token
  typedef struct packed {
    window_id_t                   window;
    logic [FRAME_WIDTH-1:0]       frame;
    logic [TX_INDEX_WIDTH-1:0]    tx_index;
    logic [HEADER_LINE_WIDTH-1:0] number;
    logic                         overlap;
    logic [15:0]                  direction;
    sine_t                        angle;
    sample_index_t                length;
    status_t                      status;
    lane_fields_t                 fields;
  } iq_header_t;

  // ==========================================================================
  // Multi-line acquisition and compounding
  // ==========================================================================

  localparam int LINES_PER_GROUP = 4;
  localparam int MAX_GROUPS = 4;
  localparam int LINE_GROUP_WIDTH = 2;
  localparam int LINE_NUMBER_WIDTH = 4;
  localparam int LINE_MODE_WIDTH = 2;
  localparam int LINE_MODE_4 = 0;
  localparam int LINE_MODE_8 = 1;
  localparam int LINE_MODE_16 = 2;
  localparam int WIDE_RECORD_BYTES = 128;
  localparam int WIDE_RECORD_BEATS = 8;
  localparam int NUM_LANES = 2;
  localparam int LANE_RECORDS = 8;
  localparam int MAX_GROUP_SIZE = 8;
  localparam int COMPOUND_SAMPLES = 131072;
  localparam int COMPOUND_WORDS = 16384;
  localparam int COMPOUND_WORD_WIDTH = 8 * OUT_WIDTH;
  localparam int SOURCE_WIDTH = 32;
  localparam int ST_INCOMPLETE = 9;

  // ==========================================================================
  // Interrupt causes
  // ==========================================================================

  localparam int NUM_CAUSES = 7;
  localparam int IRQ_RECORD_DONE = 0;
  localparam int IRQ_TRIG_OVERRUN = 1;
  localparam int IRQ_RECORD_ERROR = 2;
  localparam int IRQ_LINE_DROP = 3;
  localparam int IRQ_BUS_ERROR = 4;
  localparam int IRQ_STREAM_ERROR = 5;
  localparam int IRQ_FAULT = 6;
  localparam int IRQ_COMPOUND_LOSS = 7;

endpackage
