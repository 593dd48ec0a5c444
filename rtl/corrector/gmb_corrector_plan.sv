// ============================================================================
// gmb_corrector_plan.sv  Window plans and stored-line fields of the corrector
// ============================================================================

module gmb_corrector_plan
  import gmb_pkg::*;
#(
    localparam int NUM_WINDOWS = 2 ** WINDOW_ID_WIDTH,
    localparam int GEN_WIDTH   = 16
) (
    input logic i_clk,
    input logic i_wide_clk,
    input logic i_rst_n,

    // Record deadline of every accepted window
    input logic       i_record_valid,
    input window_id_t i_window_id,
    input logic       i_skip,

    // Window information, indexed by window id
    input descriptor_t                            i_desc        [NUM_WINDOWS],
    input record_t                                i_record      [NUM_WINDOWS],
    input compound_fields_t                       i_compound    [NUM_WINDOWS],
    input line_sines_t                            i_line_sine   [NUM_WINDOWS],
    input status_t                                i_status      [NUM_WINDOWS],
    input logic             [   TX_INDEX_WIDTH:0] i_tx_per_frame[          2],
    input logic                                   i_format      [          2],
    input iq_bank_t                               i_iq_bank     [          2],
    input logic             [LINE_MODE_WIDTH-1:0] i_line_mode   [          2],
    input logic             [      GEN_WIDTH-1:0] i_bank_gen,

    // Window end and flush activity in the pipeline
    input logic       i_window_end,
    input window_id_t i_end_id,
    input logic       i_flush_busy,

    // Plans per window
    output logic    [NUM_WINDOWS-1:0] o_plan_valid,
    output logic    [NUM_WINDOWS-1:0] o_plan_overlap,
    output logic    [NUM_WINDOWS-1:0] o_plan_partner,
    output logic    [NUM_WINDOWS-1:0] o_plan_store,
    output logic                      o_window_open,
    output status_t                   o_partner_status,

    // Flush of the stored overlap lines
    output logic                               o_flush_start,
    output logic                               o_flush_drop,
    output sample_index_t                      o_store_length,
    output logic          [TX_INDEX_WIDTH-1:0] o_flush_tx,
    output logic          [   FRAME_WIDTH-1:0] o_flush_frame,
    output iq_settings_t                       o_flush_settings,
    output sample_index_t                      o_flush_length,
    output sine_t         [               1:0] o_flush_sine,
    output status_t                            o_flush_status,

    // Plan of the open window of an 8- or 16-line bank
    output logic                                  o_wide_plan,
    output logic                                  o_plan_wide,
    output logic [           LINE_MODE_WIDTH-1:0] o_plan_line_mode,
    output logic                                  o_plan_read,
    output logic                                  o_plan_add,
    output logic                                  o_plan_gather,
    output logic                                  o_plan_emit,
    output logic                                  o_plan_kept,
    output logic                                  o_plan_compound,
    output logic                                  o_plan_diverging,
    output logic [GROUP_POSITION_FIELD_WIDTH-1:0] o_plan_position,
    output logic [       CONTRIBUTIONS_WIDTH-1:0] o_plan_contributions,
    output logic                                  o_plan_incomplete,

    // Group in the store, and the drop of a stale IQ group
    output logic                                           o_drop_start,
    output logic          [               FRAME_WIDTH-1:0] o_group_frame,
    output logic          [            TX_INDEX_WIDTH-1:0] o_group_tx,
    output logic          [GROUP_POSITION_FIELD_WIDTH-1:0] o_group_position,
    output logic                                           o_group_diverging,
    output logic          [           LINE_MODE_WIDTH-1:0] o_group_line_mode,
    output logic          [       CONTRIBUTIONS_WIDTH-1:0] o_group_contributions,
    output sample_index_t                                  o_group_length,
    output line_sines_t                                    o_group_sine,
    output iq_settings_t                                   o_group_settings,
    output status_t                                        o_group_status,

    // Lines lost to compounding
    output logic [LOST_COUNT_WIDTH-1:0] o_lost_count
);

  localparam int EVENT_WIDTH = WINDOW_ID_WIDTH + 1;
  localparam status_t CARRIED_STATUS =
      status_t'((1 << ST_MISSING_SAMPLE) | (1 << ST_WINDOW_FAULT) | (1 << ST_TAG_ERROR));
  localparam status_t NO_PARTNER = status_t'(1 << ST_NO_PARTNER);
  localparam status_t DROPPED = status_t'(1 << ST_DROPPED);
  localparam int OVERLAP_LINES = 2;
  localparam int EIGHT_LINES = 8;
  localparam int SIXTEEN_LINES = 16;

  // Settings that a continuing window must share with its group
  typedef struct packed {
    logic     format16;
    iq_bank_t iq;
  } output_settings_t;

  function automatic logic [LOST_COUNT_WIDTH-1:0] mode_lines(
      input logic [LINE_MODE_WIDTH-1:0] mode);
    return (mode == LINE_MODE_WIDTH'(LINE_MODE_16)) ? LOST_COUNT_WIDTH'(SIXTEEN_LINES) :
        LOST_COUNT_WIDTH'(EIGHT_LINES);
  endfunction

  // Deadlines queue up while an earlier window still has tokens or a flush
  // in the corrector, so that every plan sees the store as its predecessor
  // left it.
  logic       [EVENT_WIDTH-1:0] event_rdata;
  logic       [EVENT_WIDTH-1:0] event_count;
  logic                         event_empty;
  logic                         event_full;
  logic                         event_pop;
  window_id_t                   apply_id;
  logic                         apply_skip;

  gmb_sync_fifo #(
      .DEPTH(NUM_WINDOWS),
      .WIDTH(EVENT_WIDTH)
  ) u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (i_record_valid),
      .i_wdata({i_window_id, i_skip}),
      .i_pop  (event_pop),
      .o_rdata(event_rdata),
      .o_full (event_full),
      .o_empty(event_empty),
      .o_count(event_count)
  );

  assign {apply_id, apply_skip} = event_rdata;

  // ==========================================================================
  // Overlap plans
  // ==========================================================================

  logic          [    NUM_WINDOWS-1:0] plan_valid_r;
  logic          [    NUM_WINDOWS-1:0] plan_overlap_r;
  logic          [    NUM_WINDOWS-1:0] plan_partner_r;
  logic          [    NUM_WINDOWS-1:0] plan_store_r;
  logic                                window_open_r;
  status_t                             partner_status_r;

  // Overlap lines in the store
  logic                                store_valid_r;
  logic                                store_pending_r;
  logic          [ TX_INDEX_WIDTH-1:0] store_tx_r;
  logic          [    FRAME_WIDTH-1:0] store_frame_r;
  logic                                store_format16_r;
  iq_bank_t                            store_iq_r;
  logic          [      GEN_WIDTH-1:0] store_gen_r;
  sample_index_t                       store_length_r;
  sine_t         [                1:0] store_sine_r;
  status_t                             store_status_r;

  // Overlap lines being flushed
  logic          [ TX_INDEX_WIDTH-1:0] flush_tx_r;
  logic          [    FRAME_WIDTH-1:0] flush_frame_r;
  iq_settings_t                        flush_settings_r;
  sample_index_t                       flush_length_r;
  sine_t         [                1:0] flush_sine_r;
  status_t                             flush_status_r;

  descriptor_t                         apply_desc;
  record_t                             apply_record;
  logic          [LINE_MODE_WIDTH-1:0] apply_mode;
  logic                                apply_wide;
  logic                                apply_overlap;
  logic                                apply_last;
  logic                                apply_follows;
  logic                                apply_partner;
  logic                                apply_flush;
  logic                                apply_drop;
  logic                                apply_stale;
  logic                                apply_store;
  iq_settings_t                        kept_settings;

  assign apply_desc = i_desc[apply_id];
  assign apply_record = i_record[apply_id];
  assign apply_mode = i_line_mode[apply_desc.bank];
  assign apply_wide = (apply_mode != LINE_MODE_WIDTH'(LINE_MODE_4));
  assign apply_overlap = !apply_skip && !apply_wide && apply_record.overlap;
  assign apply_last = ({1'b0, apply_desc.tx_index} == i_tx_per_frame[apply_desc.bank] - 1'b1);
  assign apply_follows = ({1'b0, store_tx_r} + 1'b1 == {1'b0, apply_desc.tx_index});
  assign apply_partner = apply_overlap && store_valid_r && apply_follows &&
      (store_frame_r == apply_desc.frame) && (store_sine_r == apply_record.sine[1:0]);

  // A window that forms 8 or 16 lines discards stored overlap lines, and
  // a skipped window of any bank flushes them as a four-line one does.
  assign apply_flush = store_valid_r && !apply_partner && (!apply_wide || apply_skip);
  assign apply_stale = store_iq_r.iq && (store_gen_r != i_bank_gen);
  assign apply_drop = (store_length_r != apply_desc.length) || apply_stale;
  assign apply_store = apply_overlap && !apply_last;
  assign event_pop = !event_empty && !window_open_r && !i_flush_busy;

  // A flushed line reads the coefficients of the flushing window's bank
  assign kept_settings = '{
          iq: store_iq_r.iq,
          decim: store_iq_r.decim,
          phase_inc: store_iq_r.phase_inc,
          format16: store_format16_r,
          bank: apply_desc.bank
      };

  // ==========================================================================
  // Group plans
  // ==========================================================================

  // Group in the store, valid once its last writing window has left
  logic                                              group_valid_r;
  logic             [               FRAME_WIDTH-1:0] group_frame_r;
  logic             [                 GEN_WIDTH-1:0] group_gen_r;
  logic             [           LINE_MODE_WIDTH-1:0] group_mode_r;
  sample_index_t                                     group_length_r;
  line_sines_t                                       group_sine_r;
  output_settings_t                                  group_settings_r;
  logic             [GROUP_POSITION_FIELD_WIDTH-1:0] group_position_r;
  logic             [            TX_INDEX_WIDTH-1:0] group_tx_r;
  logic                                              group_diverging_r;
  logic             [       CONTRIBUTIONS_WIDTH-1:0] group_contributions_r;
  status_t                                           group_status_r;

  // What the open window does to the group when it leaves
  logic                                              commit_r;
  logic                                              commit_new_r;
  logic             [                 GEN_WIDTH-1:0] commit_gen_r;
  logic             [           LINE_MODE_WIDTH-1:0] commit_mode_r;
  output_settings_t                                  commit_settings_r;

  // Plan of the open window
  logic                                              plan_wide_r;
  logic             [           LINE_MODE_WIDTH-1:0] plan_mode_r;
  logic                                              plan_read_r;
  logic                                              plan_add_r;
  logic                                              plan_gather_r;
  logic                                              plan_emit_r;
  logic                                              plan_kept_r;
  logic                                              plan_compound_r;
  logic                                              plan_diverging_r;
  logic             [GROUP_POSITION_FIELD_WIDTH-1:0] plan_position_r;
  logic             [       CONTRIBUTIONS_WIDTH-1:0] plan_contributions_r;
  logic                                              plan_incomplete_r;
  logic                                              plan_bank_r;
  logic             [          LOST_COUNT_WIDTH-1:0] lost_count_r;

  compound_fields_t                                  apply_fields;
  line_sines_t                                       apply_sine;
  output_settings_t                                  apply_settings;
  logic                                              apply_compound;
  logic                                              apply_final;
  logic                                              apply_goes_out;
  logic                                              apply_sixteen;
  logic                                              sines_match;
  logic                                              apply_continues;
  logic                                              group_stale;
  logic                                              group_flush;
  logic                                              group_drop;
  logic                                              group_discard;
  logic                                              overlap_discard;
  logic             [       CONTRIBUTIONS_WIDTH-1:0] apply_contributions;

  assign apply_fields = i_compound[apply_id];
  assign apply_sine = i_line_sine[apply_id];
  assign apply_settings = '{format16: i_format[apply_desc.bank], iq: i_iq_bank[apply_desc.bank]};
  assign apply_sixteen = (apply_mode == LINE_MODE_WIDTH'(LINE_MODE_16));
  assign apply_compound = apply_fields.compound && (apply_fields.group_size >= GROUP_SIZE_FIELD_WIDTH'(2));
  assign apply_final = (GROUP_SIZE_FIELD_WIDTH'(apply_fields.position) + 1'b1 == apply_fields.group_size);
  assign apply_goes_out = !apply_compound || apply_final;

  // Lines 8 to 15 count only in 16-line banks
  always_comb begin
    sines_match = 1'b1;
    for (int l = 0; l < CORRECTOR_LINES; l++) begin
      if ((l < EIGHT_LINES || apply_sixteen) && (apply_sine[l] != group_sine_r[l])) begin
        sines_match = 1'b0;
      end
    end
  end

  assign apply_continues = apply_compound && group_valid_r && (group_frame_r == apply_desc.frame) &&
      (group_gen_r == i_bank_gen) && (group_mode_r == apply_mode) &&
      (group_length_r == apply_desc.length) && sines_match && (group_settings_r == apply_settings) &&
      (apply_fields.position > group_position_r);

  // A stale group is flushed only by a window that stores lines of the same
  // count and length, because the flush rides on that window's reads.
  assign group_stale = group_valid_r && !apply_continues;
  assign group_flush = group_stale && !apply_goes_out && (group_mode_r == apply_mode) &&
      (group_length_r == apply_desc.length);
  assign group_drop = group_flush && group_settings_r.iq.iq && (group_gen_r != i_bank_gen);
  assign group_discard = event_pop && (apply_wide ? (!apply_skip && group_stale && !group_flush) :
      (!apply_skip && group_valid_r));
  assign overlap_discard = event_pop && apply_wide && !apply_skip && store_valid_r;
  assign apply_contributions = apply_continues ? group_contributions_r + 1'b1 :
      CONTRIBUTIONS_WIDTH'(1);

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_valid_r    <= '0;
      window_open_r   <= 1'b0;
      store_valid_r   <= 1'b0;
      store_pending_r <= 1'b0;
      group_valid_r   <= 1'b0;
      commit_r        <= 1'b0;
      plan_wide_r     <= 1'b0;
      lost_count_r    <= '0;
    end else begin
      if (event_pop) begin
        plan_valid_r[apply_id] <= !apply_skip;
        window_open_r          <= !apply_skip;
        store_valid_r          <= 1'b0;
        store_pending_r        <= apply_store;
      end

      // A skipped window leaves a group alone. Every other window either
      // leaves a group behind (its lines go into the store) or empties it.
      if (event_pop && !apply_skip) begin
        plan_wide_r   <= apply_wide;
        group_valid_r <= apply_wide && !apply_goes_out;
        commit_r      <= apply_wide && !apply_goes_out;
      end

      // The stored lines count once their window has left
      if (i_window_end) begin
        plan_valid_r[i_end_id] <= 1'b0;
        window_open_r          <= 1'b0;
        store_valid_r          <= store_pending_r;
        store_pending_r        <= 1'b0;
        commit_r               <= 1'b0;
      end

      if (group_discard) begin
        lost_count_r <= mode_lines(group_mode_r);
      end else if (overlap_discard) begin
        lost_count_r <= LOST_COUNT_WIDTH'(OVERLAP_LINES);
      end else begin
        lost_count_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (event_pop) begin
      plan_overlap_r[apply_id] <= apply_overlap;
      plan_partner_r[apply_id] <= apply_partner;
      plan_store_r[apply_id]   <= apply_store;
    end

    if (event_pop && apply_partner) begin
      partner_status_r <= store_status_r;
    end

    if (event_pop && apply_flush) begin
      flush_tx_r       <= store_tx_r;
      flush_frame_r    <= store_frame_r;
      flush_settings_r <= kept_settings;
      flush_length_r   <= store_length_r;
      flush_sine_r     <= store_sine_r;
      flush_status_r   <= store_status_r | NO_PARTNER | (apply_drop ? DROPPED : '0);
    end

    if (event_pop && apply_store) begin
      store_tx_r       <= apply_desc.tx_index;
      store_frame_r    <= apply_desc.frame;
      // FORMAT and the IQ settings are kept with the stored lines, because
      // their bank can be rewritten once their window has left.
      store_format16_r <= i_format[apply_desc.bank];
      store_iq_r       <= i_iq_bank[apply_desc.bank];
      store_gen_r      <= i_bank_gen;
      store_length_r   <= apply_desc.length;
      store_sine_r     <= apply_record.sine[3:2];
    end

    if (i_window_end && store_pending_r) begin
      store_status_r <= i_status[i_end_id] & CARRIED_STATUS;
    end
  end

  // Group plan and the fields a new group takes from its bank at the plan
  always_ff @(posedge i_wide_clk) begin
    if (event_pop && !apply_skip && apply_wide) begin
      plan_mode_r          <= apply_mode;
      plan_bank_r          <= apply_desc.bank;
      plan_read_r          <= apply_continues || (group_flush && !group_drop);
      plan_add_r           <= apply_continues;
      plan_gather_r        <= !apply_goes_out;
      plan_emit_r          <= apply_goes_out;
      plan_kept_r          <= group_flush && !group_drop;
      plan_compound_r      <= apply_fields.compound;
      plan_diverging_r     <= apply_fields.diverging;
      plan_position_r      <= apply_fields.compound ? apply_fields.position : '0;
      plan_contributions_r <= apply_contributions;
      plan_incomplete_r    <= apply_compound && (apply_contributions < apply_fields.group_size);
      commit_new_r         <= !apply_continues;
      commit_gen_r         <= i_bank_gen;
      commit_mode_r        <= apply_mode;
      commit_settings_r    <= apply_settings;
    end

    // A window that stores its lines sets the group's fields as it leaves,
    // so a flush during the window still sees the stale group's fields.
    if (i_window_end && commit_r) begin
      group_position_r  <= i_compound[i_end_id].position;
      group_tx_r        <= i_desc[i_end_id].tx_index;
      group_diverging_r <= i_compound[i_end_id].diverging;
      if (commit_new_r) begin
        group_frame_r         <= i_desc[i_end_id].frame;
        group_gen_r           <= commit_gen_r;
        group_mode_r          <= commit_mode_r;
        group_length_r        <= i_desc[i_end_id].length;
        group_sine_r          <= i_line_sine[i_end_id];
        group_settings_r      <= commit_settings_r;
        group_contributions_r <= CONTRIBUTIONS_WIDTH'(1);
        group_status_r        <= i_status[i_end_id] & CARRIED_STATUS;
      end else begin
        group_contributions_r <= group_contributions_r + 1'b1;
        group_status_r        <= group_status_r | (i_status[i_end_id] & CARRIED_STATUS);
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_plan_valid = plan_valid_r;
  assign o_plan_overlap = plan_overlap_r;
  assign o_plan_partner = plan_partner_r;
  assign o_plan_store = plan_store_r;
  assign o_window_open = window_open_r;
  assign o_partner_status = partner_status_r;
  assign o_flush_start = event_pop && apply_flush;
  assign o_flush_drop = apply_drop;
  assign o_store_length = store_length_r;
  assign o_flush_tx = flush_tx_r;
  assign o_flush_frame = flush_frame_r;
  assign o_flush_settings = flush_settings_r;
  assign o_flush_length = flush_length_r;
  assign o_flush_sine = flush_sine_r;
  assign o_flush_status = flush_status_r;

  assign o_wide_plan = event_pop && !apply_skip && apply_wide;
  assign o_plan_wide = plan_wide_r;
  assign o_plan_line_mode = plan_mode_r;
  assign o_plan_read = plan_read_r;
  assign o_plan_add = plan_add_r;
  assign o_plan_gather = plan_gather_r;
  assign o_plan_emit = plan_emit_r;
  assign o_plan_kept = plan_kept_r;
  assign o_plan_compound = plan_compound_r;
  assign o_plan_diverging = plan_diverging_r;
  assign o_plan_position = plan_position_r;
  assign o_plan_contributions = plan_contributions_r;
  assign o_plan_incomplete = plan_incomplete_r;

  assign o_drop_start = event_pop && !apply_skip && apply_wide && group_drop;
  assign o_group_frame = group_frame_r;
  assign o_group_tx = group_tx_r;
  assign o_group_position = group_position_r;
  assign o_group_diverging = group_diverging_r;
  assign o_group_line_mode = group_mode_r;
  assign o_group_contributions = group_contributions_r;
  assign o_group_length = group_length_r;
  assign o_group_sine = group_sine_r;
  assign o_group_status = group_status_r;
  assign o_lost_count = lost_count_r;

  // A flushed partial reads the coefficients of the flushing window's bank
  assign o_group_settings = '{
          iq: group_settings_r.iq.iq,
          decim: group_settings_r.iq.decim,
          phase_inc: group_settings_r.iq.phase_inc,
          format16: group_settings_r.format16,
          bank: plan_bank_r
      };

  // Record fields that the plans do not read
  logic unused_inputs;
  assign unused_inputs = ^{
    apply_desc.slot,
    apply_desc.skip,
    apply_record.tx_index,
    apply_record.shape,
    apply_record.fnumber,
    apply_record.sine_tx,
    apply_record.cosine,
    apply_record.zone_bound,
    apply_record.spacing_log2,
    event_count
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_events_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_valid |-> !event_full);

  a_end_of_open_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_end |-> window_open_r);

  a_partner_only_with_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_pop && apply_partner |-> !apply_flush && !apply_skip);

  // The sequencer rejects a position at or beyond the group size and a
  // compounding window larger than the store.
  a_position_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_pop && !apply_skip && apply_wide && apply_fields.compound |->
      GROUP_SIZE_FIELD_WIDTH'(apply_fields.position) < apply_fields.group_size);

  a_group_fits_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_pop && !apply_skip && apply_wide && apply_compound |->
      (32'(apply_desc.length) << (apply_sixteen ? 4 : 3)) <= COMPOUND_SAMPLES);

  a_one_store_content :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(group_valid_r && store_valid_r));

  a_one_discard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(group_discard && overlap_discard));
`endif

endmodule
