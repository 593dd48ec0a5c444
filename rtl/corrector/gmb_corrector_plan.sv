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
    input logic i_rst_n,

    // Record deadline of every accepted window
    input logic       i_record_valid,
    input window_id_t i_window_id,
    input logic       i_skip,

    // Window information, indexed by window id
    input descriptor_t                    i_desc        [NUM_WINDOWS],
    input record_t                        i_record      [NUM_WINDOWS],
    input status_t                        i_status      [NUM_WINDOWS],
    input logic        [TX_INDEX_WIDTH:0] i_tx_per_frame[          2],
    input logic                           i_format      [          2],
    input iq_bank_t                       i_iq_bank     [          2],
    input logic        [   GEN_WIDTH-1:0] i_bank_gen,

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

    // Flush of the stored lines
    output logic                               o_flush_start,
    output logic                               o_flush_drop,
    output sample_index_t                      o_store_length,
    output logic          [TX_INDEX_WIDTH-1:0] o_flush_tx,
    output logic          [   FRAME_WIDTH-1:0] o_flush_frame,
    output iq_settings_t                       o_flush_settings,
    output sample_index_t                      o_flush_length,
    output sine_t         [               1:0] o_flush_sine,
    output status_t                            o_flush_status
);

  localparam int EVENT_WIDTH = WINDOW_ID_WIDTH + 1;
  localparam status_t CARRIED_STATUS =
      status_t'((1 << ST_MISSING_SAMPLE) | (1 << ST_WINDOW_FAULT) | (1 << ST_TAG_ERROR));
  localparam status_t NO_PARTNER = status_t'(1 << ST_NO_PARTNER);
  localparam status_t DROPPED = status_t'(1 << ST_DROPPED);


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

  logic          [   NUM_WINDOWS-1:0] plan_valid_r;
  logic          [   NUM_WINDOWS-1:0] plan_overlap_r;
  logic          [   NUM_WINDOWS-1:0] plan_partner_r;
  logic          [   NUM_WINDOWS-1:0] plan_store_r;
  logic                               window_open_r;
  status_t                            partner_status_r;

  // Lines in the store
  logic                               store_valid_r;
  logic                               store_pending_r;
  logic          [TX_INDEX_WIDTH-1:0] store_tx_r;
  logic          [   FRAME_WIDTH-1:0] store_frame_r;
  logic                               store_format16_r;
  iq_bank_t                           store_iq_r;
  logic          [     GEN_WIDTH-1:0] store_gen_r;
  sample_index_t                      store_length_r;
  sine_t         [               1:0] store_sine_r;
  status_t                            store_status_r;

  // Lines being flushed
  logic          [TX_INDEX_WIDTH-1:0] flush_tx_r;
  logic          [   FRAME_WIDTH-1:0] flush_frame_r;
  iq_settings_t                       flush_settings_r;
  sample_index_t                      flush_length_r;
  sine_t         [               1:0] flush_sine_r;
  status_t                            flush_status_r;

  descriptor_t                        apply_desc;
  record_t                            apply_record;
  logic                               apply_overlap;
  logic                               apply_last;
  logic                               apply_follows;
  logic                               apply_partner;
  logic                               apply_flush;
  logic                               apply_drop;
  logic                               apply_stale;
  logic                               apply_store;
  iq_settings_t                       kept_settings;

  assign apply_desc = i_desc[apply_id];
  assign apply_record = i_record[apply_id];
  assign apply_overlap = !apply_skip && apply_record.overlap;
  assign apply_last = ({1'b0, apply_desc.tx_index} == i_tx_per_frame[apply_desc.bank] - 1'b1);
  assign apply_follows = ({1'b0, store_tx_r} + 1'b1 == {1'b0, apply_desc.tx_index});
  assign apply_partner = apply_overlap && store_valid_r && apply_follows &&
      (store_frame_r == apply_desc.frame) && (store_sine_r == apply_record.sine[1:0]);
  assign apply_flush = store_valid_r && !apply_partner;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_valid_r    <= '0;
      window_open_r   <= 1'b0;
      store_valid_r   <= 1'b0;
      store_pending_r <= 1'b0;
    end else begin
      if (event_pop) begin
        plan_valid_r[apply_id] <= !apply_skip;
        window_open_r          <= !apply_skip;
        store_valid_r          <= 1'b0;
        store_pending_r        <= apply_store;
      end

      // The stored lines count once their window has left
      if (i_window_end) begin
        plan_valid_r[i_end_id] <= 1'b0;
        window_open_r          <= 1'b0;
        store_valid_r          <= store_pending_r;
        store_pending_r        <= 1'b0;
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

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_plan_valid     = plan_valid_r;
  assign o_plan_overlap   = plan_overlap_r;
  assign o_plan_partner   = plan_partner_r;
  assign o_plan_store     = plan_store_r;
  assign o_window_open    = window_open_r;
  assign o_partner_status = partner_status_r;
  assign o_flush_start    = event_pop && apply_flush;
  assign o_flush_drop     = apply_drop;
  assign o_store_length   = store_length_r;
  assign o_flush_tx       = flush_tx_r;
  assign o_flush_frame    = flush_frame_r;
  assign o_flush_settings = flush_settings_r;
  assign o_flush_length   = flush_length_r;
  assign o_flush_sine     = flush_sine_r;
  assign o_flush_status   = flush_status_r;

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
`endif

endmodule
