// ============================================================================
// gmb_top.sv  Beamformer top level shared by both builds
// ============================================================================

module gmb_top
  import gmb_pkg::*;
#(
    parameter  int NUM_STREAMS  = 4,
    localparam int NUM_CHANNELS = NUM_STREAMS * LANES_PER_STREAM,
    localparam int NUM_SLICES   = NUM_STREAMS * SLICES_PER_STREAM
) (
    input logic i_clk,
    input logic i_rst_n,

    // AFE streams
    input  logic                      i_afe_tvalid[NUM_STREAMS],
    input  logic [AFE_DATA_WIDTH-1:0] i_afe_tdata [NUM_STREAMS],
    output logic                      o_afe_tready[NUM_STREAMS],

    // Trigger
    input logic                      i_trig_valid,
    input logic [TX_INDEX_WIDTH-1:0] i_trig_tx_index,
    input logic                      i_trig_frame_start,

    // AXI4-Lite registers
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [15:0] i_axil_awaddr,
    input  logic [ 2:0] i_axil_awprot,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [15:0] i_axil_araddr,
    input  logic [ 2:0] i_axil_arprot,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    // AXI4 master
    output logic [    AXI_ID_WIDTH-1:0] o_axi_awid,
    output logic [  AXI_ADDR_WIDTH-1:0] o_axi_awaddr,
    output logic [                 7:0] o_axi_awlen,
    output logic [                 2:0] o_axi_awsize,
    output logic [                 1:0] o_axi_awburst,
    output logic                        o_axi_awlock,
    output logic [                 3:0] o_axi_awcache,
    output logic [                 2:0] o_axi_awprot,
    output logic                        o_axi_awvalid,
    input  logic                        i_axi_awready,
    output logic [  AXI_DATA_WIDTH-1:0] o_axi_wdata,
    output logic [AXI_DATA_WIDTH/8-1:0] o_axi_wstrb,
    output logic                        o_axi_wlast,
    output logic                        o_axi_wvalid,
    input  logic                        i_axi_wready,
    input  logic [    AXI_ID_WIDTH-1:0] i_axi_bid,
    input  logic [                 1:0] i_axi_bresp,
    input  logic                        i_axi_bvalid,
    output logic                        o_axi_bready,
    output logic [    AXI_ID_WIDTH-1:0] o_axi_arid,
    output logic [  AXI_ADDR_WIDTH-1:0] o_axi_araddr,
    output logic [                 7:0] o_axi_arlen,
    output logic [                 2:0] o_axi_arsize,
    output logic [                 1:0] o_axi_arburst,
    output logic                        o_axi_arlock,
    output logic [                 3:0] o_axi_arcache,
    output logic [                 2:0] o_axi_arprot,
    output logic                        o_axi_arvalid,
    input  logic                        i_axi_arready,
    input  logic [    AXI_ID_WIDTH-1:0] i_axi_rid,
    input  logic [  AXI_DATA_WIDTH-1:0] i_axi_rdata,
    input  logic [                 1:0] i_axi_rresp,
    input  logic                        i_axi_rlast,
    input  logic                        i_axi_rvalid,
    output logic                        o_axi_rready,

    // Interrupt
    output logic o_irq
);

  localparam int GEN_WIDTH = 16;
  localparam int TPF_WIDTH = 13;
  localparam int TABLE_ADDR = 9;
  localparam int ISSUE_WIDTH = 8;
  localparam int SLICE_ISSUE_WIDTH = 3;
  localparam int EXTRA_WIDTH = 4;
  localparam int LEVELS = $clog2(NUM_SLICES);

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic                                   enable;
  logic                                   commit_pending;
  logic                                   active_bank;
  logic          [         GEN_WIDTH-1:0] bank_gen;
  logic          [SAMPLE_INDEX_WIDTH-1:0] bank_window_len        [               2];
  logic          [         TPF_WIDTH-1:0] bank_tx_per_frame      [               2];
  logic          [    AXI_ADDR_WIDTH-1:0] bank_frame_table       [               2];
  logic          [       PITCH_WIDTH-1:0] bank_pitch             [               2];
  logic                                   bank_format            [               2];
  logic          [      NUM_CHANNELS-1:0] bank_dead              [               2];
  logic          [       REMAP_WIDTH-1:0] channel_remap          [    NUM_CHANNELS];
  logic signed   [      SAMPLE_WIDTH-1:0] channel_offset         [    NUM_CHANNELS];
  logic          [      NUM_CHANNELS-1:0] active_dead;
  logic          [       PITCH_WIDTH-1:0] active_pitch;

  logic                                   table_req;
  logic                                   table_bank;
  logic          [        TABLE_ADDR-1:0] table_addr;
  logic          [DEPTH_WEIGHT_WIDTH-1:0] table_data;

  logic          [    AXI_ADDR_WIDTH-1:0] ring_base;
  logic          [                  15:0] ring_slots;
  logic          [                   4:0] ring_slot_shift;
  logic          [                  15:0] ring_consumer;
  logic                                   ring_clear;
  logic          [                  15:0] ring_producer;
  logic                                   dma_idle;

  // Window control
  logic                                   accept;
  logic                                   swap;
  logic                                   overrun;
  logic                                   recording;
  logic          [       FRAME_WIDTH-1:0] frame;
  logic          [    TX_INDEX_WIDTH-1:0] last_tx;
  logic          [                   1:0] bank_busy;
  logic                                   deadline;
  logic                                   record_reject_event;
  logic                                   record_late_event;
  logic                                   record_bus_error_event;
  logic                                   window_start;
  window_id_t                             window_id;
  logic          [      PERIOD_WIDTH-1:0] period;
  logic                                   record_valid;
  logic                                   skip;
  record_t                                record;
  sample_index_t                          length;
  descriptor_t                            window_desc            [NUM_RECORD_SLOTS];
  record_t                                window_record          [NUM_RECORD_SLOTS];
  status_t                                window_status          [NUM_RECORD_SLOTS];
  logic          [  NUM_RECORD_SLOTS-1:0] window_final;

  // Sequencer
  logic                                   bind_valid;
  logic                                   bind_ready;
  logic                                   bind_reject;
  logic                                   bind_bus_error;
  logic          [ RECORD_SLOT_WIDTH-1:0] bind_slot;
  record_t                                bind_record;
  logic                                   slot_release;
  logic          [ RECORD_SLOT_WIDTH-1:0] slot_release_index;

  // Ingress front
  logic                                   tick;
  logic          [        SLOT_WIDTH-1:0] slot;
  logic                                   tick_locked;
  logic                                   beat_valid;
  logic          [    AFE_DATA_WIDTH-1:0] beat                   [     NUM_STREAMS];
  logic                                   missing                [     NUM_STREAMS];
  logic                                   missing_event          [     NUM_STREAMS];
  logic          [       EXTRA_WIDTH-1:0] extra_count            [     NUM_STREAMS];
  logic          [       NUM_STREAMS-1:0] missing_events;

  // Power controller
  logic          [        NUM_SLICES-1:0] record_en;
  logic          [        NUM_SLICES-1:0] compute_en;
  logic          [        NUM_SLICES-1:0] wake;
  window_id_t                             wake_window;
  sample_index_t                          wake_sample            [      NUM_SLICES];
  logic                                   wake_valid;
  sample_index_t                          resume_sample          [      NUM_SLICES];
  logic          [        NUM_SLICES-1:0] resume;
  logic          [        NUM_SLICES-1:0] handover_valid;
  logic          [        NUM_SLICES-1:0] handover_stop;
  logic          [        NUM_SLICES-1:0] handover_last;
  logic          [        NUM_SLICES-1:0] abandon;
  window_id_t                             abandon_id;

  // Slices and cascade
  logic          [        NUM_SLICES-1:0] fault_events;
  logic          [        NUM_SLICES-1:0] tag_error_events;
  window_id_t                             tag_error_window       [      NUM_SLICES];
  logic          [ SLICE_ISSUE_WIDTH-1:0] issue_count            [      NUM_SLICES];
  logic          [       ISSUE_WIDTH-1:0] issue_increment;

  logic                                   chain_valid            [    NUM_SLICES+1];
  logic                                   chain_stop             [    NUM_SLICES+1];
  tag_t                                   chain_tag              [    NUM_SLICES+1];
  logic          [  LINE_GROUP_WIDTH-1:0] chain_group            [    NUM_SLICES+1];
  sum_t          [   LINES_PER_GROUP-1:0] chain_value            [    NUM_SLICES+1];
  logic                                   line_token_valid;
  logic                                   line_token_stop;
  line_tag_t                              line_token_tag;
  sum_t                                   line_token_value;

  // Corrector to DMA
  localparam int RECORD_WIDTH = $clog2(LINE_RECORDS);

  logic                               line_valid;
  logic          [  RECORD_WIDTH-1:0] line_record;
  logic                               line_first;
  logic                               line_last;
  out_t                               line_value;
  logic                               line_format16;
  window_id_t                         line_window;
  logic          [   FRAME_WIDTH-1:0] line_frame;
  logic          [TX_INDEX_WIDTH-1:0] line_tx_index;
  logic          [    LINE_WIDTH-1:0] line_number;
  logic                               line_overlap;
  logic          [              15:0] line_direction;
  sine_t                              line_angle;
  sample_index_t                      line_length;
  status_t                            line_status;
  sample_index_t                      line_sample;
  iq_settings_t                       line_settings;
  logic                               window_done;
  window_id_t                         window_done_id;

  logic                               iq_valid;
  logic          [  RECORD_WIDTH-1:0] iq_record;
  logic                               iq_open;
  logic                               iq_data;
  logic                               iq_last;
  out_t                               iq_value;
  out_t                               iq_value_q;
  logic                               iq_saturated;
  logic                               iq_format16;
  logic                               iq_mode;
  logic          [IQ_DECIM_WIDTH-1:0] iq_decim;
  window_id_t                         iq_window;
  logic          [   FRAME_WIDTH-1:0] iq_frame;
  logic          [TX_INDEX_WIDTH-1:0] iq_tx_index;
  logic          [    LINE_WIDTH-1:0] iq_number;
  logic                               iq_overlap;
  logic          [              15:0] iq_direction;
  sine_t                              iq_angle;
  sample_index_t                      iq_length;
  status_t                            iq_status;
  logic          [               1:0] iq_bank_hold;
  logic       [IQ_OPS_STEP_WIDTH-1:0] iq_ops_increment;
  logic       [IQ_SAT_STEP_WIDTH-1:0] iq_sat_increment;

  logic                               record_done;
  logic                               line_drop_event;
  logic                               bus_error_event;
  logic                               header_error;
  logic          [              15:0] header_error_slot;

  assign active_dead  = bank_dead[active_bank];
  assign active_pitch = bank_pitch[active_bank];

  iq_bank_t  bank_iq      [2];
  iq_table_t bank_iq_coeff[2];

  gmb_regs #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_regs (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_axil_awvalid          (i_axil_awvalid),
      .o_axil_awready          (o_axil_awready),
      .i_axil_awaddr           (i_axil_awaddr),
      .i_axil_awprot           (i_axil_awprot),
      .i_axil_wvalid           (i_axil_wvalid),
      .o_axil_wready           (o_axil_wready),
      .i_axil_wdata            (i_axil_wdata),
      .i_axil_wstrb            (i_axil_wstrb),
      .o_axil_bvalid           (o_axil_bvalid),
      .i_axil_bready           (i_axil_bready),
      .o_axil_bresp            (o_axil_bresp),
      .i_axil_arvalid          (i_axil_arvalid),
      .o_axil_arready          (o_axil_arready),
      .i_axil_araddr           (i_axil_araddr),
      .i_axil_arprot           (i_axil_arprot),
      .o_axil_rvalid           (o_axil_rvalid),
      .i_axil_rready           (i_axil_rready),
      .o_axil_rdata            (o_axil_rdata),
      .o_axil_rresp            (o_axil_rresp),
      .o_irq                   (o_irq),
      .o_enable                (enable),
      .o_commit_pending        (commit_pending),
      .o_active_bank           (active_bank),
      .o_bank_gen              (bank_gen),
      .o_window_len            (bank_window_len),
      .o_tx_per_frame          (bank_tx_per_frame),
      .o_frame_table           (bank_frame_table),
      .o_pitch                 (bank_pitch),
      .o_format                (bank_format),
      .o_dead                  (bank_dead),
      .o_iq_bank               (bank_iq),
      .o_iq_coeff              (bank_iq_coeff),
      .o_remap                 (channel_remap),
      .o_offset                (channel_offset),
      .i_table_req             (table_req),
      .i_table_bank            (table_bank),
      .i_table_addr            (table_addr),
      .o_table_data            (table_data),
      .o_ring_base             (ring_base),
      .o_ring_slots            (ring_slots),
      .o_ring_slot_shift       (ring_slot_shift),
      .o_ring_consumer         (ring_consumer),
      .o_ring_clear            (ring_clear),
      .i_ring_producer         (ring_producer),
      .i_dma_idle              (dma_idle),
      .i_swap                  (swap),
      .i_accept                (accept),
      .i_overrun               (overrun),
      .i_recording             (recording),
      .i_frame                 (frame),
      .i_last_tx               (last_tx),
      .i_bank_busy             (bank_busy | iq_bank_hold),
      .i_record_reject_event   (record_reject_event),
      .i_record_late_event     (record_late_event),
      .i_record_bus_error_event(record_bus_error_event),
      .i_tick_locked           (tick_locked),
      .i_missing_event         (missing_events),
      .i_extra_count           (extra_count),
      .i_fault_event           (fault_events | abandon),
      .i_tag_error_event       (tag_error_events),
      .i_issue_increment       (issue_increment),
      .i_iq_ops_increment      (iq_ops_increment),
      .i_iq_sat_increment      (iq_sat_increment),
      .i_record_done           (record_done),
      .i_line_drop_event       (line_drop_event),
      .i_bus_error_event       (bus_error_event),
      .i_header_error          (header_error),
      .i_header_error_slot     (header_error_slot)
  );

  // ==========================================================================
  // Window control and sequencer
  // ==========================================================================

  gmb_window_ctrl #(
      .NUM_SLICES(NUM_SLICES)
  ) u_window_ctrl (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_tick                  (tick),
      .i_slot                  (slot),
      .i_trig_valid            (i_trig_valid),
      .i_trig_tx_index         (i_trig_tx_index),
      .i_trig_frame_start      (i_trig_frame_start),
      .i_enable                (enable),
      .i_commit_pending        (commit_pending),
      .i_active_bank           (active_bank),
      .i_window_len            (bank_window_len),
      .o_accept                (accept),
      .o_swap                  (swap),
      .o_overrun               (overrun),
      .o_recording             (recording),
      .o_frame                 (frame),
      .o_last_tx               (last_tx),
      .o_bank_busy             (bank_busy),
      .o_deadline              (deadline),
      .i_bind_valid            (bind_valid),
      .i_bind_ready            (bind_ready),
      .i_bind_reject           (bind_reject),
      .i_bind_bus_error        (bind_bus_error),
      .i_bind_slot             (bind_slot),
      .i_bind_record           (bind_record),
      .o_release               (slot_release),
      .o_release_slot          (slot_release_index),
      .o_record_reject_event   (record_reject_event),
      .o_record_late_event     (record_late_event),
      .o_record_bus_error_event(record_bus_error_event),
      .o_window_start          (window_start),
      .o_window_id             (window_id),
      .o_period                (period),
      .o_record_valid          (record_valid),
      .o_skip                  (skip),
      .o_record                (record),
      .o_length                (length),
      .o_desc                  (window_desc),
      .o_record_table          (window_record),
      .o_status                (window_status),
      .o_status_final          (window_final),
      .i_missing_event         (|missing_events),
      .i_fault_event           (|fault_events),
      .i_tag_error_event       (tag_error_events),
      .i_tag_error_window      (tag_error_window),
      .i_abandon_event         (|abandon),
      .i_abandon_id            (abandon_id),
      .i_window_done           (window_done),
      .i_window_done_id        (window_done_id)
  );

  gmb_sequencer #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sequencer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_accept        (accept),
      .i_tx_index      (last_tx),
      .i_deadline      (deadline),
      .o_bind_valid    (bind_valid),
      .o_bind_ready    (bind_ready),
      .o_bind_reject   (bind_reject),
      .o_bind_bus_error(bind_bus_error),
      .o_bind_slot     (bind_slot),
      .o_bind_record   (bind_record),
      .i_release       (slot_release),
      .i_release_slot  (slot_release_index),
      .i_active_bank   (active_bank),
      .i_bank_gen      (bank_gen),
      .i_commit_pending(commit_pending),
      .i_frame_table   (bank_frame_table),
      .i_tx_per_frame  (bank_tx_per_frame),
      .i_window_len    (bank_window_len),
      .i_pitch         (bank_pitch),
      .i_dead          (bank_dead),
      .o_axi_arid      (o_axi_arid),
      .o_axi_araddr    (o_axi_araddr),
      .o_axi_arlen     (o_axi_arlen),
      .o_axi_arsize    (o_axi_arsize),
      .o_axi_arburst   (o_axi_arburst),
      .o_axi_arlock    (o_axi_arlock),
      .o_axi_arcache   (o_axi_arcache),
      .o_axi_arprot    (o_axi_arprot),
      .o_axi_arvalid   (o_axi_arvalid),
      .i_axi_arready   (i_axi_arready),
      .i_axi_rid       (i_axi_rid),
      .i_axi_rdata     (i_axi_rdata),
      .i_axi_rresp     (i_axi_rresp),
      .i_axi_rlast     (i_axi_rlast),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (o_axi_rready)
  );

  // ==========================================================================
  // Ingress front
  // ==========================================================================

  gmb_ingress_front #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_ingress_front (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_afe_tvalid   (i_afe_tvalid),
      .i_afe_tdata    (i_afe_tdata),
      .o_afe_tready   (o_afe_tready),
      .i_enable       (enable),
      .i_recording    (recording),
      .o_tick         (tick),
      .o_slot         (slot),
      .o_tick_locked  (tick_locked),
      .o_beat_valid   (beat_valid),
      .o_beat         (beat),
      .o_missing      (missing),
      .o_missing_event(missing_event),
      .o_extra_count  (extra_count)
  );

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      missing_events[s] = missing_event[s];
    end
  end

  // ==========================================================================
  // Power controller
  // ==========================================================================

  gmb_power_ctrl #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_power_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tick         (tick),
      .i_slot         (slot),
      .i_period       (period),
      .i_window_start (window_start),
      .i_window_id    (window_id),
      .i_recording    (recording),
      .i_beat_valid   (beat_valid),
      .i_record_valid (record_valid),
      .i_fnumber      (record.fnumber),
      .i_skip         (skip),
      .i_length       (length),
      .i_pitch        (active_pitch),
      .i_dead         (active_dead),
      .i_acc_valid    (handover_valid),
      .i_acc_stop     (handover_stop),
      .i_acc_last     (handover_last),
      .o_record_en    (record_en),
      .o_compute_en   (compute_en),
      .o_wake         (wake),
      .o_wake_window  (wake_window),
      .o_wake_sample  (wake_sample),
      .o_wake_valid   (wake_valid),
      .o_resume_sample(resume_sample),
      .o_resume       (resume),
      .o_abandon      (abandon),
      .o_abandon_id   (abandon_id)
  );

  // ==========================================================================
  // Slices and cascade
  // ==========================================================================

  // No bank line mode reaches the slices and the head yet, so they run four lines
  localparam logic [LINE_MODE_WIDTH-1:0] SLICE_LINE_MODE = LINE_MODE_WIDTH'(LINE_MODE_4);

  assign chain_valid[0] = 1'b0;
  assign chain_tag[0]   = '0;
  assign chain_group[0] = '0;
  assign chain_value[0] = '0;

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_slice
    localparam int STREAM = k / SLICES_PER_STREAM;

    logic        [     REMAP_WIDTH-1:0] remap       [CHANNELS_PER_SLICE];
    logic signed [    SAMPLE_WIDTH-1:0] offset      [CHANNELS_PER_SLICE];
    logic                               dead        [CHANNELS_PER_SLICE];
    logic                               acc_valid;
    logic                               acc_stop;
    tag_t                               acc_tag;
    logic        [LINE_GROUP_WIDTH-1:0] acc_group;
    partial_t    [ LINES_PER_GROUP-1:0] acc_partial;
    logic                               acc_final;

    always_comb begin
      for (int c = 0; c < CHANNELS_PER_SLICE; c++) begin
        remap[c]  = channel_remap[CHANNELS_PER_SLICE*k+c];
        offset[c] = channel_offset[CHANNELS_PER_SLICE*k+c];
        dead[c]   = active_dead[CHANNELS_PER_SLICE*k+c];
      end
    end

    gmb_slice #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .SLICE_INDEX (k)
    ) u_slice (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_tick         (tick),
        .i_slot         (slot),
        .i_window_start (window_start),
        .i_window_id    (window_id),
        .i_period       (period),
        .i_recording    (recording),
        .i_record_en    (record_en[k]),
        .i_compute_en   (compute_en[k]),
        .i_wake         (wake[k]),
        .i_wake_window  (wake_window),
        .i_wake_sample  (wake_sample[k]),
        .i_resume       (resume[k]),
        .i_resume_sample(resume_sample[k]),
        .i_abandon      (abandon[k]),
        .i_line_mode    (SLICE_LINE_MODE),
        .i_record       (record),
        .i_length       (length),
        .i_pitch        (active_pitch),
        .i_remap        (remap),
        .i_offset       (offset),
        .i_dead         (dead),
        .i_beat_valid   (beat_valid),
        .i_beat         (beat[STREAM]),
        .i_missing      (missing[STREAM]),
        .o_acc_valid    (acc_valid),
        .i_acc_stop     (acc_stop),
        .o_acc_tag      (acc_tag),
        .o_acc_group    (acc_group),
        .o_acc_partial  (acc_partial),
        .o_acc_final    (acc_final),
        .o_issue_count  (issue_count[k]),
        .o_fault_event  (fault_events[k])
    );

    assign handover_valid[k] = acc_valid;
    assign handover_stop[k]  = acc_stop;
    assign handover_last[k]  = acc_final;

    gmb_cascade_node #(
        .SLICE_INDEX(k),
        .IS_HEAD    (k == 0)
    ) u_cascade_node (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_tick            (tick),
        .i_acc_valid       (acc_valid),
        .o_acc_stop        (acc_stop),
        .i_acc_tag         (acc_tag),
        .i_acc_group       (acc_group),
        .i_acc_partial     (acc_partial),
        .i_chain_valid     (chain_valid[k]),
        .o_chain_stop      (chain_stop[k]),
        .i_chain_tag       (chain_tag[k]),
        .i_chain_group     (chain_group[k]),
        .i_chain_value     (chain_value[k]),
        .o_chain_valid     (chain_valid[k+1]),
        .i_chain_stop      (chain_stop[k+1]),
        .o_chain_tag       (chain_tag[k+1]),
        .o_chain_group     (chain_group[k+1]),
        .o_chain_value     (chain_value[k+1]),
        .i_window_id       (window_id),
        .i_record_valid    (record_valid),
        .i_line_mode       (SLICE_LINE_MODE),
        .i_skip            (skip),
        .i_length          (length),
        .i_wake_valid      (wake_valid),
        .i_wake_sample     (wake_sample[k]),
        .i_abandon         (abandon[k]),
        .i_abandon_id      (abandon_id),
        .o_tag_error_event (tag_error_events[k]),
        .o_tag_error_window(tag_error_window[k])
    );
  end

  // The head node takes no chain input, so its stop goes nowhere
  logic unused_head_stop;

  assign unused_head_stop = chain_stop[0];

  // ==========================================================================
  // Four-line adapter
  // ==========================================================================

  // The corrector of this tree takes line tokens. Each group token of a
  // four-line bank is offered as lines 0 to 3 in consecutive cycles, line 0
  // in the cycle the token arrives, and the last node holds its output until
  // line 3 is taken. The corrector therefore sees the lines of a sample in
  // exactly the cycles of four line tokens.
  logic [LINE_WIDTH-1:0] adapter_line_r;
  logic                  adapter_take;

  assign adapter_take = line_token_valid && !line_token_stop;
  assign line_token_valid = chain_valid[NUM_SLICES];
  assign line_token_tag = '{tag: chain_tag[NUM_SLICES], line: adapter_line_r};
  assign line_token_value = chain_value[NUM_SLICES][adapter_line_r];
  assign chain_stop[NUM_SLICES] = line_token_stop || (adapter_line_r != LINE_WIDTH'(NUM_LINES - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adapter_line_r <= '0;
    end else if (adapter_take) begin
      adapter_line_r <= adapter_line_r + 1'b1;
    end
  end

  // Every token of a four-line bank is group 0
  logic unused_chain_group;
  assign unused_chain_group = ^chain_group[NUM_SLICES];

  // ==========================================================================
  // Issued-operation sum
  // ==========================================================================

  // One register level per adder level, so each stage adds two small values
  logic [ISSUE_WIDTH-1:0] issue_tree_r[LEVELS+1][NUM_SLICES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int level = 0; level <= LEVELS; level++) begin
        for (int k = 0; k < NUM_SLICES; k++) begin
          issue_tree_r[level][k] <= '0;
        end
      end
    end else begin
      for (int k = 0; k < NUM_SLICES; k++) begin
        issue_tree_r[0][k] <= ISSUE_WIDTH'(issue_count[k]);
      end
      for (int level = 1; level <= LEVELS; level++) begin
        for (int k = 0; k < (NUM_SLICES >> level); k++) begin
          issue_tree_r[level][k] <= issue_tree_r[level-1][2*k] + issue_tree_r[level-1][2*k+1];
        end
      end
    end
  end

  assign issue_increment = issue_tree_r[LEVELS][0];

  // ==========================================================================
  // Corrector, IQ demodulator and output DMA
  // ==========================================================================

  gmb_corrector u_corrector (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_chain_valid   (line_token_valid),
      .o_chain_stop    (line_token_stop),
      .i_chain_tag     (line_token_tag),
      .i_chain_value   (line_token_value),
      .i_record_valid  (record_valid),
      .i_window_id     (window_id),
      .i_skip          (skip),
      .i_desc          (window_desc),
      .i_record        (window_record),
      .i_status        (window_status),
      .i_tx_per_frame  (bank_tx_per_frame),
      .i_format        (bank_format),
      .i_iq_bank       (bank_iq),
      .i_bank_gen      (bank_gen),
      .o_table_req     (table_req),
      .o_table_bank    (table_bank),
      .o_table_addr    (table_addr),
      .i_table_data    (table_data),
      .o_line_valid    (line_valid),
      .o_line_record   (line_record),
      .o_line_first    (line_first),
      .o_line_last     (line_last),
      .o_line_sample   (line_sample),
      .o_line_value    (line_value),
      .o_line_settings (line_settings),
      .o_line_format16 (line_format16),
      .o_line_window   (line_window),
      .o_line_frame    (line_frame),
      .o_line_tx_index (line_tx_index),
      .o_line_number   (line_number),
      .o_line_overlap  (line_overlap),
      .o_line_direction(line_direction),
      .o_line_angle    (line_angle),
      .o_line_length   (line_length),
      .o_line_status   (line_status),
      .o_window_done   (window_done),
      .o_window_done_id(window_done_id)
  );

  // The format bit also travels in the settings
  logic unused_line_format16;

  assign unused_line_format16 = line_format16;

  gmb_iq_demod u_iq_demod (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_line_valid    (line_valid),
      .i_line_record   (line_record),
      .i_line_first    (line_first),
      .i_line_last     (line_last),
      .i_line_sample   (line_sample),
      .i_line_value    (line_value),
      .i_line_settings (line_settings),
      .i_line_window   (line_window),
      .i_line_frame    (line_frame),
      .i_line_tx_index (line_tx_index),
      .i_line_number   (line_number),
      .i_line_overlap  (line_overlap),
      .i_line_direction(line_direction),
      .i_line_angle    (line_angle),
      .i_line_length   (line_length),
      .i_line_status   (line_status),
      .i_coeff         (bank_iq_coeff),
      .o_out_valid     (iq_valid),
      .o_out_record    (iq_record),
      .o_out_open      (iq_open),
      .o_out_data      (iq_data),
      .o_out_last      (iq_last),
      .o_out_value     (iq_value),
      .o_out_value_q   (iq_value_q),
      .o_out_saturated (iq_saturated),
      .o_out_format16  (iq_format16),
      .o_out_iq        (iq_mode),
      .o_out_decim     (iq_decim),
      .o_out_window    (iq_window),
      .o_out_frame     (iq_frame),
      .o_out_tx_index  (iq_tx_index),
      .o_out_number    (iq_number),
      .o_out_overlap   (iq_overlap),
      .o_out_direction (iq_direction),
      .o_out_angle     (iq_angle),
      .o_out_length    (iq_length),
      .o_out_status    (iq_status),
      .o_bank_hold     (iq_bank_hold),
      .o_ops_increment (iq_ops_increment),
      .o_sat_increment (iq_sat_increment)
  );

  gmb_output_dma u_output_dma (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_line_valid       (iq_valid),
      .i_line_record      (iq_record),
      .i_line_open        (iq_open),
      .i_line_data        (iq_data),
      .i_line_last        (iq_last),
      .i_line_value       (iq_value),
      .i_line_value_q     (iq_value_q),
      .i_line_saturated   (iq_saturated),
      .i_line_format16    (iq_format16),
      .i_line_iq          (iq_mode),
      .i_line_decim       (iq_decim),
      .i_line_window      (iq_window),
      .i_line_frame       (iq_frame),
      .i_line_tx_index    (iq_tx_index),
      .i_line_number      (iq_number),
      .i_line_overlap     (iq_overlap),
      .i_line_direction   (iq_direction),
      .i_line_angle       (iq_angle),
      .i_line_length      (iq_length),
      .i_line_status      (iq_status),
      .i_window_status    (window_status),
      .i_window_final     (window_final),
      .o_axi_awid         (o_axi_awid),
      .o_axi_awaddr       (o_axi_awaddr),
      .o_axi_awlen        (o_axi_awlen),
      .o_axi_awsize       (o_axi_awsize),
      .o_axi_awburst      (o_axi_awburst),
      .o_axi_awlock       (o_axi_awlock),
      .o_axi_awcache      (o_axi_awcache),
      .o_axi_awprot       (o_axi_awprot),
      .o_axi_awvalid      (o_axi_awvalid),
      .i_axi_awready      (i_axi_awready),
      .o_axi_wdata        (o_axi_wdata),
      .o_axi_wstrb        (o_axi_wstrb),
      .o_axi_wlast        (o_axi_wlast),
      .o_axi_wvalid       (o_axi_wvalid),
      .i_axi_wready       (i_axi_wready),
      .i_axi_bid          (i_axi_bid),
      .i_axi_bresp        (i_axi_bresp),
      .i_axi_bvalid       (i_axi_bvalid),
      .o_axi_bready       (o_axi_bready),
      .i_ring_base        (ring_base),
      .i_ring_slots       (ring_slots),
      .i_ring_slot_shift  (ring_slot_shift),
      .i_ring_consumer    (ring_consumer),
      .i_ring_clear       (ring_clear),
      .o_ring_producer    (ring_producer),
      .o_dma_idle         (dma_idle),
      .o_record_done      (record_done),
      .o_line_drop_event  (line_drop_event),
      .o_bus_error_event  (bus_error_event),
      .o_header_error     (header_error),
      .o_header_error_slot(header_error_slot)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_adapter_four_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_valid[NUM_SLICES] |-> chain_group[NUM_SLICES] == '0);

  a_ports_idle_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_axil_awready && !o_axil_wready && !o_axil_arready && !o_axil_bvalid &&
      !o_axil_rvalid && !o_axi_rready && !o_irq);

  a_issue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_increment <= ISSUE_WIDTH'(NUM_LINES * NUM_SLICES));
`endif

endmodule
