// ============================================================================
// gmb_fv_record_binding.sv  Proof harness, one record per transmit
// ============================================================================

module gmb_fv_record_binding
  import gmb_pkg::*;
(
    input logic i_clk,

    // Free choices of the solver
    input logic [        SLOT_WIDTH-1:0] i_slot,
    input logic                          i_trig_valid,
    input logic [    TX_INDEX_WIDTH-1:0] i_trig_tx_index,
    input logic                          i_trig_frame_start,
    input logic                          i_commit,
    input logic [SAMPLE_INDEX_WIDTH-1:0] i_window_len      [2],
    input logic [                  12:0] i_tx_per_frame    [2],
    input logic                          i_done,
    input logic [   WINDOW_ID_WIDTH-1:0] i_done_id,
    input logic                          i_arready,
    input logic                          i_rvalid,
    input logic [      AXI_ID_WIDTH-1:0] i_rid,
    input logic [    AXI_DATA_WIDTH-1:0] i_rdata,
    input logic [                   1:0] i_rresp,
    input logic                          i_check_finish,
    input logic                          i_check_pass,
    input logic [   LINE_MODE_WIDTH-1:0] i_line_mode       [2],
    input logic                          i_watch_pick,
    input logic                          i_frame_odd       [2]
);

  localparam int NUM_WINDOWS = 2 ** WINDOW_ID_WIDTH;
  localparam int NUM_SLOTS = NUM_RECORD_SLOTS;
  localparam int GEN_WIDTH = 16;
  localparam int NUM_CHANNELS = 64;
  localparam int RECORD_BEATS = RECORD_BYTES / (AXI_DATA_WIDTH / 8);
  localparam int MAX_BEATS = WIDE_RECORD_BEATS;
  localparam int BEAT_WIDTH = $clog2(MAX_BEATS);
  localparam logic [SLOT_WIDTH-1:0] LAST_SLOT = SLOT_WIDTH'(CYCLES_PER_PERIOD - 1);

  typedef logic [RECORD_SLOT_WIDTH-1:0] slot_t;

  // Unit signals
  logic                           accept;
  logic                           swap;
  logic                           deadline;
  logic                           bind_valid;
  logic                           bind_ready;
  logic                           bind_reject;
  logic                           bind_bus_error;
  slot_t                          bind_slot;
  record_t                        bind_record;
  logic                           release_valid;
  slot_t                          release_slot;
  window_id_t                     window_id;
  logic                           record_valid;
  logic                           skip;
  record_t                        record;
  descriptor_t                    desc           [NUM_RECORD_SLOTS];
  record_t                        record_table   [NUM_RECORD_SLOTS];
  wide_record_t                   wide_record;
  wide_record_t                   wide_table     [NUM_RECORD_SLOTS];
  wide_record_t                   bind_wide;
  logic        [               7:0] arlen;
  logic        [AXI_ID_WIDTH-1:0] arid;
  logic                           arvalid;
  logic                           rlast;
  logic                           check_start;

  // ==========================================================================
  // Reset and time base
  // ==========================================================================

  // Only the tick and slot 8 matter to the units. While a window records,
  // the ingress front counts the slots, so the tick follows slot 8 and comes
  // at no other time. Slots 1 to 7 may last any number of cycles here, so a
  // period lasts two cycles or more, which contains the real nine. Outside
  // recording the slot is free, because the front may realign it.
  logic                           rst_n = 1'b0;
  logic        [  SLOT_WIDTH-1:0] slot_r;
  logic        [  SLOT_WIDTH-1:0] slot_d_r;
  logic                           recording;
  logic                           recording_d_r;
  logic                           tick;

  assign slot_r = i_slot;
  assign tick   = (slot_r == '0);

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
    if (!rst_n) begin
      slot_d_r      <= '0;
      recording_d_r <= 1'b0;
    end else begin
      slot_d_r      <= slot_r;
      recording_d_r <= recording;
    end
  end

  always_comb begin
    assume (i_slot <= LAST_SLOT);
    if (rst_n && recording_d_r) begin
      assume ((slot_d_r == LAST_SLOT) == (i_slot == '0));
    end
  end

  // ==========================================================================
  // Register banks
  // ==========================================================================

  // Commit, swap and generation as the registers keep them
  logic                 active_bank_r;
  logic                 commit_pending_r;
  logic [GEN_WIDTH-1:0] bank_gen_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      active_bank_r    <= 1'b0;
      commit_pending_r <= 1'b0;
      bank_gen_r       <= '0;
    end else begin
      if (swap) begin
        active_bank_r <= !active_bank_r;
        bank_gen_r    <= bank_gen_r + 1'b1;
      end
      commit_pending_r <= (commit_pending_r && !swap) || i_commit;
    end
  end

  // ==========================================================================
  // Windows in flight, as the corrector sees them
  // ==========================================================================

  // A trigger is only given when the next identifier is free, and a window
  // is reported done once, after its deadline, when it was not skipped.
  logic       [NUM_WINDOWS-1:0] in_flight_r;
  logic       [NUM_WINDOWS-1:0] formed_r;
  window_id_t                   next_id_r;
  logic                         trig_valid;
  logic                         window_done;

  assign trig_valid  = i_trig_valid && !in_flight_r[next_id_r];
  assign window_done = rst_n && i_done && formed_r[i_done_id];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_flight_r <= '0;
      formed_r    <= '0;
      next_id_r   <= '0;
    end else begin
      if (window_done) begin
        in_flight_r[i_done_id] <= 1'b0;
        formed_r[i_done_id]    <= 1'b0;
      end
      if (record_valid) begin
        if (skip) begin
          in_flight_r[window_id] <= 1'b0;
        end else begin
          formed_r[window_id] <= 1'b1;
        end
      end
      if (accept) begin
        in_flight_r[next_id_r] <= 1'b1;
        next_id_r              <= next_id_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Window control and sequencer
  // ==========================================================================

  logic [TX_INDEX_WIDTH-1:0] unused_last_tx;

  // Line modes of both banks are free, so four-, eight- and sixteen-line
  // records and the unread mode 3 all take part
  logic              full_rate_off[2];
  record_extension_t bind_extension;

  assign full_rate_off[0] = 1'b0;
  assign full_rate_off[1] = 1'b0;
  assign bind_wide        = extend_record(bind_record, bind_extension);

  gmb_window_ctrl #(
      .NUM_SLICES(1)
  ) u_window_ctrl (
      .i_clk                   (i_clk),
      .i_rst_n                 (rst_n),
      .i_bind_extension        (bind_extension),
      .i_tick                  (tick),
      .i_slot                  (slot_r),
      .i_trig_valid            (trig_valid),
      .i_trig_tx_index         (i_trig_tx_index),
      .i_trig_frame_start      (i_trig_frame_start),
      .i_enable                (1'b1),
      .i_commit_pending        (commit_pending_r),
      .i_active_bank           (active_bank_r),
      .i_window_len            (i_window_len),
      .o_accept                (accept),
      .o_swap                  (swap),
      .o_overrun               (),
      .o_recording             (recording),
      .o_frame                 (),
      .o_last_tx               (unused_last_tx),
      .o_bank_busy             (),
      .o_deadline              (deadline),
      .i_bind_valid            (bind_valid),
      .i_bind_ready            (bind_ready),
      .i_bind_reject           (bind_reject),
      .i_bind_bus_error        (bind_bus_error),
      .i_bind_slot             (bind_slot),
      .i_bind_record           (bind_record),
      .o_release               (release_valid),
      .o_release_slot          (release_slot),
      .o_record_reject_event   (),
      .o_record_late_event     (),
      .o_record_bus_error_event(),
      .o_window_start          (),
      .o_window_id             (window_id),
      .o_period                (),
      .o_record_valid          (record_valid),
      .o_skip                  (skip),
      .o_record                (record),
      .o_wide_record           (wide_record),
      .o_length                (),
      .o_desc                  (desc),
      .o_record_table          (record_table),
      .o_wide_record_table     (wide_table),
      .o_status                (),
      .i_missing_event         (1'b0),
      .i_fault_event           (1'b0),
      .i_tag_error_event       ('0),
      .i_tag_error_window      ('{default: '0}),
      .i_window_done           (window_done),
      .i_window_done_id        (i_done_id)
  );

  logic [AXI_ADDR_WIDTH-1:0] frame_table[2];
  logic [   PITCH_WIDTH-1:0] pitch      [2];
  logic [  NUM_CHANNELS-1:0] dead       [2];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      frame_table[b] = AXI_ADDR_WIDTH'(i_frame_odd[b]) << ($clog2(WIDE_RECORD_BYTES) - 1);
      pitch[b]       = PITCH_WIDTH'(16);
      dead[b]        = '0;
    end
  end

  gmb_sequencer #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sequencer (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_line_mode     (i_line_mode),
      .i_iq_full_rate  (full_rate_off),
      .o_bind_extension(bind_extension),
      .i_accept        (accept),
      .i_tx_index      (unused_last_tx),
      .i_deadline      (deadline),
      .o_bind_valid    (bind_valid),
      .o_bind_ready    (bind_ready),
      .o_bind_reject   (bind_reject),
      .o_bind_bus_error(bind_bus_error),
      .o_bind_slot     (bind_slot),
      .o_bind_record   (bind_record),
      .i_release       (release_valid),
      .i_release_slot  (release_slot),
      .i_active_bank   (active_bank_r),
      .i_bank_gen      (bank_gen_r),
      .i_commit_pending(commit_pending_r),
      .i_frame_table   (frame_table),
      .i_tx_per_frame  (i_tx_per_frame),
      .i_window_len    (i_window_len),
      .i_pitch         (pitch),
      .i_dead          (dead),
      .o_axi_arid      (arid),
      .o_axi_araddr    (),
      .o_axi_arlen     (arlen),
      .o_axi_arsize    (),
      .o_axi_arburst   (),
      .o_axi_arlock    (),
      .o_axi_arcache   (),
      .o_axi_arprot    (),
      .o_axi_arvalid   (arvalid),
      .i_axi_arready   (i_arready),
      .i_axi_rid       (i_rid),
      .i_axi_rdata     (i_rdata),
      .i_axi_rresp     (i_rresp),
      .i_axi_rlast     (rlast),
      .i_axi_rvalid    (i_rvalid && rst_n),
      .o_axi_rready    ()
  );

  // ==========================================================================
  // Memory
  // ==========================================================================

  // Each accepted address gets the beats of its burst length, four or
  // eight, for its identifier, with free data. Beats of different
  // identifiers may interleave.
  logic [NUM_SLOTS-1:0] burst_open_r;
  logic [BEAT_WIDTH-1:0] beat_r         [NUM_SLOTS];
  logic [BEAT_WIDTH-1:0] burst_last_r   [NUM_SLOTS];
  logic                  new_address;
  logic                  arvalid_held_r;
  slot_t                 read_slot;

  assign read_slot   = i_rid[RECORD_SLOT_WIDTH-1:0];
  assign rlast       = beat_r[read_slot] == burst_last_r[read_slot];
  assign new_address = arvalid && !arvalid_held_r;

  always_comb begin
    if (rst_n && i_rvalid) begin
      assume (i_rid < AXI_ID_WIDTH'(NUM_SLOTS));
      assume (burst_open_r[read_slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      burst_open_r   <= '0;
      arvalid_held_r <= 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        beat_r[s]       <= '0;
        burst_last_r[s] <= '0;
      end
    end else begin
      arvalid_held_r <= arvalid && !i_arready;
      if (i_rvalid) begin
        beat_r[read_slot] <= beat_r[read_slot] + 1'b1;
        if (rlast) begin
          burst_open_r[read_slot] <= 1'b0;
          beat_r[read_slot]       <= '0;
        end
      end
      if (arvalid && i_arready) begin
        burst_open_r[arid[RECORD_SLOT_WIDTH-1:0]] <= 1'b1;
        burst_last_r[arid[RECORD_SLOT_WIDTH-1:0]] <= BEAT_WIDTH'(arlen);
      end
    end
  end

  // ==========================================================================
  // Record check
  // ==========================================================================

  // Both validation units are cut out. In their place the solver ends each
  // check at any time after its start, with any result, on the outputs of
  // the unit that was started. The other unit stays idle.
  logic check_running_r;
  logic check_done_r;
  logic check_wide_r;
  logic check_busy;

  assign check_start = u_sequencer.check_start;
  assign check_busy  = check_running_r || check_done_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      check_running_r <= 1'b0;
      check_done_r    <= 1'b0;
      check_wide_r    <= 1'b0;
    end else begin
      check_done_r <= check_running_r && i_check_finish;
      if (check_start) begin
        check_running_r <= 1'b1;
        check_wide_r    <= u_sequencer.check_wide;
      end else if (check_running_r && i_check_finish) begin
        check_running_r <= 1'b0;
      end
    end
  end

  always_comb begin
    assume (u_sequencer.u_check.o_busy == (check_busy && !check_wide_r));
    assume (u_sequencer.u_check.o_done == (check_done_r && !check_wide_r));
    assume (u_sequencer.u_check.o_pass == i_check_pass);
    assume (u_sequencer.u_check_wide.o_busy == (check_busy && check_wide_r));
    assume (u_sequencer.u_check_wide.o_done == (check_done_r && check_wide_r));
    assume (u_sequencer.u_check_wide.o_pass == i_check_pass);
  end

  // ==========================================================================
  // Watched window
  // ==========================================================================

  // One window, picked by the solver at its trigger, is followed from its
  // binding to its release.
  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_BINDING,
    WATCH_FLIGHT,
    WATCH_DONE
  } watch_e;

  watch_e     watch_r;
  window_id_t watch_id_r;
  logic       watch_bound_r;
  slot_t      watch_slot_r;
  logic       watch_armed_r;
  wide_record_t watch_record_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_r       <= WATCH_IDLE;
      watch_id_r    <= '0;
      watch_bound_r <= 1'b0;
      watch_slot_r  <= '0;
      watch_armed_r <= 1'b0;
    end else begin
      case (watch_r)
        WATCH_IDLE: begin
          if (accept && i_watch_pick) begin
            watch_r    <= WATCH_BINDING;
            watch_id_r <= next_id_r;
          end
        end
        WATCH_BINDING: begin
          if (bind_valid && !watch_bound_r) begin
            watch_bound_r <= 1'b1;
            watch_slot_r  <= bind_slot;
          end
          if (bind_valid && bind_ready && !bind_reject && !bind_bus_error && !watch_armed_r) begin
            watch_armed_r  <= 1'b1;
            watch_record_r <= bind_wide;
          end
          if (record_valid) begin
            watch_r <= skip ? WATCH_DONE : WATCH_FLIGHT;
          end
        end
        WATCH_FLIGHT: begin
          if (window_done && i_done_id == watch_id_r) begin
            watch_r <= WATCH_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic in_binding;
  logic in_flight;

  assign in_binding = watch_r == WATCH_BINDING && !record_valid;
  assign in_flight  = watch_r == WATCH_FLIGHT;

  always_comb begin
    if (rst_n) begin
      if (in_binding && watch_bound_r) begin
        a_bind_held : assert (bind_valid && bind_slot == watch_slot_r);
      end
      if (in_binding && watch_armed_r) begin
        a_armed_record_held : assert (bind_ready && bind_wide == watch_record_r);
        a_armed_not_refetched : assert (!(new_address && arid == AXI_ID_WIDTH'(watch_slot_r)));
      end
      if (watch_r == WATCH_BINDING && record_valid && !skip) begin
        a_armed_at_deadline : assert (watch_armed_r);
        a_record_bound : assert (record == four_line_record(watch_record_r) &&
            wide_record == watch_record_r);
        a_descriptor_slot : assert (desc[watch_id_r].slot == watch_slot_r);
      end
      if (in_flight) begin
        a_flight_slot : assert (desc[watch_id_r].slot == watch_slot_r);
        a_flight_record :
        assert (record_table[watch_id_r] == four_line_record(watch_record_r) &&
            wide_table[watch_id_r] == watch_record_r);
        a_flight_not_refetched : assert (!(new_address && arid == AXI_ID_WIDTH'(watch_slot_r)));
        a_flight_not_released_early : assert (!(release_valid && release_slot == watch_slot_r));
      end
      if (new_address) begin
        a_no_open_burst_refetch : assert (!burst_open_r[arid[RECORD_SLOT_WIDTH-1:0]]);
      end
    end
  end

  // Reach of the watched window, of wide reads and of slot reuse, run in
  // cover mode
  logic [NUM_SLOTS-1:0] released_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      released_r <= '0;
    end else if (release_valid) begin
      released_r[release_slot] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_watch_flight : cover (in_flight);
      c_watch_released :
      cover (watch_r == WATCH_DONE && release_valid && release_slot == watch_slot_r);
      c_eight_beat_read :
      cover (i_rvalid && rlast && burst_last_r[read_slot] == BEAT_WIDTH'(MAX_BEATS - 1));
      c_watch_eight_lines :
      cover (in_flight && watch_record_r.line_mode == LINE_MODE_WIDTH'(LINE_MODE_8) &&
          watch_record_r.cosine[0][0]);
      c_watch_sixteen_lines :
      cover (in_flight && watch_record_r.line_mode == LINE_MODE_WIDTH'(LINE_MODE_16) &&
          watch_record_r.cosine[8][0]);
      c_watch_compound :
      cover (in_flight && watch_record_r.line_mode != '0 && watch_record_r.diverging &&
          watch_record_r.compound && watch_record_r.source_z != '0 && watch_record_r.position != '0);
      c_released_refetched : cover (new_address && released_r[arid[RECORD_SLOT_WIDTH-1:0]]);
      c_crossing_rejected :
      cover (u_sequencer.allocate && u_sequencer.alloc_unread && u_sequencer.alloc_mode != '1);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // The deadline of the newest window has passed
  logic deadline_done_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      deadline_done_r <= 1'b0;
    end else if (accept) begin
      deadline_done_r <= 1'b0;
    end else if (deadline) begin
      deadline_done_r <= 1'b1;
    end
  end

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_FETCH = 2'd1;
  localparam logic [1:0] SLOT_CHECK = 2'd2;
  localparam logic [1:0] SLOT_ARMED = 2'd3;
  localparam logic [PERIOD_WIDTH-1:0] DEADLINE_PERIOD = PERIOD_WIDTH'(RECORD_DEADLINE);
  localparam logic [PERIOD_WIDTH-1:0] LAG = PERIOD_WIDTH'(READ_LAG);

  logic                     started;
  logic                     binding_phase;
  logic  [PERIOD_WIDTH-1:0] period;
  logic  [             1:0] slot_state    [  NUM_SLOTS];
  slot_t                    window_slot   [NUM_WINDOWS];

  assign started       = u_window_ctrl.started_r;
  assign period        = u_window_ctrl.period_r;
  assign binding_phase = u_window_ctrl.recording_r && !deadline_done_r;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_state[s] = u_sequencer.state_r[s];
    end
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      window_slot[w] = desc[w].slot;
    end
  end

  always_comb begin
    if (rst_n) begin
      // Window timeline
      inv_started : assert (!started || (u_window_ctrl.recording_r && recording_d_r));
      inv_pending :
      assert (!u_window_ctrl.start_pending_r ||
          (u_window_ctrl.recording_r && !started && period == '0 && !deadline_done_r));
      inv_recording :
      assert (!u_window_ctrl.recording_r || u_window_ctrl.start_pending_r || started);
      inv_end :
      assert (!u_window_ctrl.recording_r ||
          u_window_ctrl.end_period_r == PERIOD_WIDTH'(u_window_ctrl.length_r) + LAG);
      inv_period_end : assert (!started || period <= u_window_ctrl.end_period_r);
      inv_period_tick :
      assert (!started || !(period == u_window_ctrl.end_period_r ||
          (period == DEADLINE_PERIOD && !deadline_done_r)) || slot_d_r == LAST_SLOT);
      inv_before_deadline : assert (!started || period >= DEADLINE_PERIOD || !deadline_done_r);
      inv_after_deadline : assert (!started || period <= DEADLINE_PERIOD || deadline_done_r);
      inv_started_id :
      assert (!started || u_window_ctrl.recording_id_r == u_window_ctrl.newest_id_r);
      inv_ids : assert (next_id_r == u_window_ctrl.newest_id_r + 1'b1);
      inv_record_valid :
      assert (!record_valid ||
          (started && period == DEADLINE_PERIOD && deadline_done_r && slot_d_r == '0));

      // Sequencer binding steps
      inv_phase :
      assert (binding_phase ==
          (u_sequencer.accept_d_r || u_sequencer.bind_step_r || u_sequencer.current_r));
      inv_steps :
      assert (!(u_sequencer.accept_d_r && (u_sequencer.bind_step_r || u_sequencer.current_r)) &&
          !(u_sequencer.bind_step_r && u_sequencer.current_r));
      inv_want_demand :
      assert (!u_sequencer.want_valid_r[0] || (u_sequencer.current_r && !u_sequencer.bound_valid_r));
      inv_bound_current : assert (!u_sequencer.bound_valid_r || u_sequencer.current_r);
      inv_bound_slot :
      assert (!u_sequencer.bound_valid_r ||
          (u_sequencer.bound_r[u_sequencer.bound_slot_r] &&
           slot_state[u_sequencer.bound_slot_r] != SLOT_FREE &&
           !u_sequencer.drop_r[u_sequencer.bound_slot_r]));

      // Fetches and checks
      inv_held : assert (!arvalid_held_r || u_sequencer.ar_valid_r);
      inv_address :
      assert (!u_sequencer.ar_valid_r ||
          (slot_state[u_sequencer.ar_slot_r] == SLOT_FETCH && !burst_open_r[u_sequencer.ar_slot_r] &&
           u_sequencer.beat_onehot_r[u_sequencer.ar_slot_r] == MAX_BEATS'(1) &&
           u_sequencer.ar_wide_r == (u_sequencer.mode_r[u_sequencer.ar_slot_r] != '0) &&
           u_sequencer.mode_r[u_sequencer.ar_slot_r] != '1));
      inv_check :
      assert (!(check_running_r || check_done_r) ||
          (slot_state[u_sequencer.check_slot_r] == SLOT_CHECK && !(check_running_r && check_done_r) &&
           u_sequencer.check_wide_r == check_wide_r &&
           check_wide_r == (u_sequencer.mode_r[u_sequencer.check_slot_r] != '0)));

      // Formed windows hold distinct armed slots
      inv_newest_formed : assert (!formed_r[u_window_ctrl.newest_id_r] || deadline_done_r);
      inv_newest_flight :
      assert (!binding_phase ||
          (in_flight_r[u_window_ctrl.newest_id_r] && u_window_ctrl.in_flight_r[u_window_ctrl.newest_id_r]));
      inv_release :
      assert (!release_valid || (u_sequencer.bound_r[release_slot] &&
          slot_state[release_slot] == SLOT_ARMED &&
          !(u_sequencer.bound_valid_r && u_sequencer.bound_slot_r == release_slot)));

      // Watched window
      if (watch_r == WATCH_IDLE) begin
        inv_watch_idle : assert (!watch_bound_r && !watch_armed_r);
      end
      if (watch_r == WATCH_BINDING) begin
        inv_watch_binding :
        assert (watch_id_r == u_window_ctrl.newest_id_r && u_window_ctrl.recording_r &&
            deadline_done_r == record_valid && in_flight_r[watch_id_r] && !formed_r[watch_id_r]);
        inv_watch_armed : assert (!watch_armed_r || watch_bound_r);
      end
      if (watch_r == WATCH_FLIGHT) begin
        inv_watch_flight : assert (formed_r[watch_id_r]);
      end
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_inv
    always_comb begin
      if (rst_n) begin
        inv_burst : assert (!burst_open_r[s] || slot_state[s] == SLOT_FETCH);
        inv_fetch :
        assert (slot_state[s] != SLOT_FETCH ||
            ((u_sequencer.ar_valid_r && u_sequencer.ar_slot_r == slot_t'(s)) != burst_open_r[s]));
        inv_burst_length :
        assert (!burst_open_r[s] || (u_sequencer.mode_r[s] != '1 &&
            burst_last_r[s] == BEAT_WIDTH'(u_sequencer.mode_r[s] == '0 ? RECORD_BEATS - 1 : MAX_BEATS - 1) &&
            beat_r[s] <= burst_last_r[s]));
        inv_beat :
        assert (burst_open_r[s] ? u_sequencer.beat_onehot_r[s] == MAX_BEATS'(1) << beat_r[s] :
            beat_r[s] == '0);

        // A four-beat read leaves the count at beat 4 until the slot is
        // allocated again, and an eight-beat read turns it back to beat 0
        inv_beat_closed :
        assert (burst_open_r[s] || (slot_state[s] == SLOT_FETCH ?
            u_sequencer.beat_onehot_r[s] == MAX_BEATS'(1) :
            (u_sequencer.beat_onehot_r[s] == MAX_BEATS'(1) ||
             (u_sequencer.mode_r[s] == '0 &&
              u_sequencer.beat_onehot_r[s] == MAX_BEATS'(1) << RECORD_BEATS))));
      end
    end
  end

  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_window_inv
    always_comb begin
      if (rst_n) begin
        inv_flight_both : assert (!u_window_ctrl.in_flight_r[w] || in_flight_r[w]);
        inv_flight_formed :
        assert (!in_flight_r[w] || formed_r[w] || (window_id_t'(w) == u_window_ctrl.newest_id_r &&
            u_window_ctrl.recording_r && (!deadline_done_r || record_valid)));
      end
      if (rst_n && formed_r[w]) begin
        inv_formed_flight : assert (in_flight_r[w] && u_window_ctrl.in_flight_r[w]);
        inv_formed_slot :
        assert (u_sequencer.bound_r[window_slot[w]] && slot_state[window_slot[w]] == SLOT_ARMED);
        inv_formed_bound :
        assert (!u_sequencer.bound_valid_r || window_slot[w] != u_sequencer.bound_slot_r);
        inv_formed_release : assert (!release_valid || window_slot[w] != release_slot);
      end
    end

    for (genvar v = w + 1; v < NUM_WINDOWS; v++) begin : g_pair
      always_comb begin
        if (rst_n && formed_r[w] && formed_r[v]) begin
          inv_formed_distinct : assert (window_slot[v] != window_slot[w]);
        end
      end
    end
  end

endmodule
