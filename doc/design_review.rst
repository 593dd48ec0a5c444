.. ============================================================================
.. design_review.rst  Faults found in the plan and their fixes
.. ============================================================================

=========================
Ganges-MLA Design Review
=========================

1 Scope
=======

The plan of the block was reviewed before design work against the
requirements alone. Each finding below was shown by a concrete case worked
through the plan. The plan, and with it the specification, was then fixed.
The last column names the test or run that covers the case.

2 Findings
==========

The findings, their severity and their fixes are listed in the table below.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A channel with a relative delay of +248 samples needs a top word that is
       written in period ``n + 270``, but a read lag of 264 reads it in period
       ``n + 263``. Any delay from +241 to +248 reads stale data.
     - high
     - Read lag of 272 periods, at least the largest delay plus 24. Trigger
       spacing ``W + 272``.
     - Buffer unit test at +248 and -248 (``test_sample_buffer``); top-level
       ``test_delay_bounds`` reaches +248 (the -248 side is listed as K8).
       Formal proof ``buffer_reads``.
   * - R2
     - Record 0 of the next frame is prefetched from bank A, the host commits
       bank B with a new table base and pitch, and the swap binds the stale
       record to bank B.
     - high
     - Slots carry transmit index and bank generation. Binding needs both to
       match, otherwise a demand fetch. A cross-frame prefetch uses the bank
       that will be active.
     - Sequencer unit test ``test_sequencer`` (``commit_after_prefetch``)
       and top-level ``test_commit_after_prefetch``.
   * - R3
     - Slots freed only when every unit has latched them leak when outer
       slices never wake or a slice is all dead, and after four transmits every
       transmit is skipped.
     - high
     - A slot is released per window when its last tag passes the corrector,
       or at the deadline of a skipped window. Non-matching armed slots are
       discarded.
     - Sequencer unit test ``test_sequencer`` (``index_jump``) and
       top-level ``test_review_cases`` (``slot_release_twelve_transmits``).
   * - R4
     - The compute clock stops at the issue of the last sample while its
       partials are still in the engine pipeline, so the last lines never get
       headers.
     - high
     - The compute clock runs until the accumulator has handed the last
       partials to its cascade node.
     - Every top-level test ends with all headers written, with gating on.
       Top-level ``test_power_drain`` runs back-to-back windows whose slices
       wake at different depths, and the power monitor checks that each
       compute clock stops in the cycle of its last handover.
   * - R5
     - One data burst returns ``SLVERR``. A producer index that waits for
       all-OKAY responses stalls the ring until reset.
     - high
     - Publish once every write has a response of any status, header last,
       with the bus-error flag. A failed header write loads ``RING_ERR_SLOT``.
     - Top-level ``test_bus_errors``.
   * - R6
     - Spread and delay-range checks over the whole array at depth 0 reject a
       64-element probe at 0 degrees and a record whose real spread is exactly
       13 samples at 45 degrees.
     - high
     - Both checks over the dynamic aperture by cross-multiplied squares with a
       stated margin. The record's spread is defined as that bound.
     - Record-check unit test ``test_record_check`` (both sides of the
       spread and delay-range edges); top-level ``test_spread_limit``.
   * - R7
     - A demand-fetched record armed just before a late deadline arrives after
       the centre slice had to wake, so that slice runs without delay state.
     - medium
     - The record deadline (period 240) lies before the earliest wake, and a
       late record skips the transmit before any slice starts.
     - Top-level ``test_record_errors`` (a record past the deadline) and
       ``test_review_cases`` (``record_inside_deadline``).
   * - R8
     - Six refinement steps cover 64 candidates, not the 67 of a claimed
       range of -33 to +33.
     - low
     - Six binary steps over -31 to +32. The true range is -23 to +32 with the
       transmit axis within 45 degrees, which validation enforces.
     - Recursion unit test against an exact integer root
       (``test_delay_recursion``).
   * - R9
     - A gain table of 64 points cannot interpolate samples 16,128 to 16,383.
     - low
     - 65 points per table.
     - Top-level ``test_back_to_back`` (``back_to_back_16384``).
   * - R10
     - An early frame-start trigger is ignored as an overrun, so the banks do
       not swap and later transmits carry the old frame number.
     - medium
     - The frame-start flag of an ignored trigger is held and applied at the
       next accepted trigger.
     - Top-level ``test_trigger_cases``.
   * - S1
     - A period tick whose phase comes from reset can fall between the beats
       of two skewed streams, so one stream is summed a whole sample late with
       no error. A single late beat leaves its stream late for good.
     - high
     - The tick is aligned to the first beat after reset or enable, with four
       cycles of skew margin each side. Each tick uses the newest beat of its
       capture window and counts older ones as extra.
     - Top-level ``test_stream_skew``.
   * - S2
     - A line dropped early in a window completes its record first, and a
       producer index that counts completed records publishes an earlier slot
       still being written.
     - high
     - A completion bit per allocated slot. The producer index advances over
       consecutive complete slots from the oldest.
     - Top-level ``test_producer_order``.
   * - S3
     - Banked ring geometry swaps under unbanked ring indexes, so the next
       line is written far past the end of a smaller new ring.
     - high
     - Ring base, slot count and slot size are not banked. They can be written
       only while the block is disabled and the DMA idle, and a write clears
       both indexes.
     - Register unit test ``test_regs`` (``ring_geometry``).
   * - S4
     - In overlap mode the stored lines of a transmit are overwritten when the
       next transmit is skipped, in no-overlap mode or not the partner, and
       two directions are lost without a flag.
     - medium
     - Stored lines without a partner are written during the next window as
       records of their own with ``NO_PARTNER``, or dropped with ``DROPPED``
       when the window lengths differ.
     - Corrector unit test ``test_corrector_overlap`` and top-level
       ``test_top_overlap``.
   * - S5
     - A combined overlap line carries only the status of its own window, so a
       missing beat in the partner's window is hidden.
     - medium
     - The line store keeps the status of its lines, and it is ORed into the
       header of each line combined with them.
     - Corrector unit test ``test_corrector_overlap`` and top-level
       ``test_top_overlap``.

3 Review of the power controller
================================

The power controller, the recursion start at depth, the paced cascade head,
the final window status and the ring-geometry rules changed the plan, so
the changed sections of the design and interface specifications were
reviewed again against the requirements alone, without the RTL. The
findings are listed in the table below.

.. list-table:: Findings of the second review
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - The beat registers of the ingress front loaded only while a window
       records. With the tick five cycles after the first beat of sample 0
       and a trigger accepted two cycles before the tick, the earliest
       stream's beat is lost and sample 0 becomes a missing beat.
     - high
     - The beat registers and arrival counters load while the block is
       enabled or a window records, and the specification says so.
     - Buffer unit test ``test_sample_buffer`` (``trigger_phase``, trigger
       accepted 1 to 9 cycles before the tick, and ``idle_hold``) and
       top-level ``test_trigger_phase``.
   * - P2
     - Slices that never wake in a window still record the whole window,
       because every recording clock follows ``recording`` alone, and every
       slice of a skipped window records as well.
     - medium
     - One recording enable per slice. A slice whose wake sample is
       ``NEVER_WAKE`` stops its recording clock from the tick of period 242
       until recording falls. Bank write enables are asserted only while the
       recording clock runs, read enables only while the compute clock runs.
     - Power controller unit test ``test_power_ctrl`` (``never_wake``) and
       the top-level power tests.
   * - P3
     - A window's final status is kept only until its identifier is reused,
       so a header issued after a long write-response hold could take a
       newer window's flags.
     - medium
     - None needed. The DMA copies the status into each open record of the
       window once, in the cycle after the final flag rises, and the header
       uses only that copy. The documents now say so.
     - ``test_window_ctrl`` (``status_held_until_reuse``),
       ``test_output_dma`` (``held_over_four_triggers``).
   * - P4
     - Stored overlap lines flushed after a frame-start bank swap had no
       specified header frame, angle or sample format, the old bank's format
       could be rewritten while its records drain, and the slot order of
       length-dropped flush records was open.
     - medium
     - The corrector sends format and length with every line sample, the
       stored lines keep frame, transmit, sines, format, length and status,
       and the DMA fixes every header field at a record's first sample.
       Length-dropped stored lines become two ``DROPPED`` records at the
       flushing window's deadline, ahead of its own lines.
     - ``test_corrector_overlap`` (``bank_swap_flush``), ``test_output_dma``
       (``format_fixed_at_first_sample``).
   * - P5
     - A record slot released at the deadline while its read is outstanding
       lets the next prefetch reuse its read identifier, so the late record
       lands in the new record's slot.
     - medium
     - None needed in the design, which frees a released or discarded slot
       only after the last beat of its read, so its identifier is not reused
       while the read is pending. The rule is now stated in the
       specification.
     - Sequencer unit test ``test_sequencer`` (``late_read_keeps_id``).
   * - P6
     - The partner rule did not check that the previous transmit stored its
       lines. Transmit 4 after the last transmit 3 of a four-transmit frame
       combined with stale store data.
     - low
     - None needed in the design, which pairs only with a window that stored
       its lines and compares transmit indexes without wrap. The rule in the
       specification now says so.
     - ``test_corrector_overlap`` (``last_transmit_breaks_pair``).
   * - P7
     - The start-up bound of the delay generator was written as period
       ``w_k + DELAY_LAG``, 214 periods before the wake.
     - low
     - The bound is period ``w_k + L - 2``, 28 periods after the wake.
     - Delay unit test ``test_delay_recursion`` (``depth_margin``).
   * - P8
     - The recording clock stayed on until the first beat after ``recording``
       fell, so with the streams stopped after the last window no slice was
       gated between windows.
     - low
     - After recording falls the recording clock runs until the first beat,
       for at most 18 cycles.
     - Power controller unit test ``test_power_ctrl``
       (``trigger_after_reset``, beats dropped after a window).
   * - P9
     - The ring-geometry rules accepted a ring that ends above 2^40.
     - low
     - A ring-register write that would end the ring above 2^40, judged with
       the current values of the other ring registers, gets SLVERR and has
       no effect.
     - Register unit test ``test_regs`` (``ring_end``).

4 Findings of the tests
=======================

The stress cases and a four-state run of the RTL from X found the first
two faults below after the second review, and reasoning about stops beyond
specified operation found the third. The first is fixed in the
specification and the other two in the RTL.

.. list-table:: Findings of the tests
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The cascade pacing gave the first token of sample ``n`` at node ``k``
       in cycle ``18 + k``. The head's pace limit steps at the tick, so the
       token leaves the head a cycle later, and the handover of slices 11 to
       15 of the large build was held ``k - 9`` cycles against the derived
       ``k - 10``. No stop reached the chain or the line engines.
     - low
     - The specification gives ``19 + k``, the handover hold of
       ``max(0, k - 9)`` cycles and the margin of ``19 - k`` cycles before a
       hold at the corrector stops the line engines.
     - Top-level ``test_stress_large`` (``no_overlap_long_stall``), which
       measures the stop of every node against these bounds.
   * - T2
     - The output DMA's input stage reads the emit of its packers with a
       record index that has no reset, so from an unknown start the line
       FIFO's write controls are unknown after reset in a four-state
       simulation. In hardware the read has no effect, because every
       packer's emit is low outside a valid line.
     - low
     - The emit is qualified by the stage valid. The offset interpolator
       path that this change had taken below zero in the small build was
       cut, and both builds kept more than 50 ps of slack with the fix in
       (the large build now keeps 46.2 ps, K104).
     - ``make four-state-top_gmb_bf64-from-x``, the top-level case
       ``stream_late_4`` of the small build from X in four states, outside
       CI. The line FIFO RAM's assertion ``a_controls_known`` fails there
       without the fix and holds with it. The runs of
       ``make test-four-state`` start from a random state and cannot show
       the unknown index.
   * - T3
     - A held stop from the cascade fills the issue backlog, and the read
       scheduler dropped the next channel sample. The slice accumulator then
       missed a channel. When it was channel 7 of the window's last sample,
       the last handover never came, the compute clock stayed on and the
       power controller's window count stayed one too high.
     - medium
     - A lost channel sample keeps its tag and channel in a run of lost
       samples and leaves after the backlog with weight zero, so every
       sample is still handed over. The specification bounds the last
       handover after the last stop (section Wake schedule).
     - Top-level ``test_power_lost_transfer`` and the buffer unit test
       (``backlog_overflow``).
   * - L1
     - A stop inside one window spills into the next ones. Lost transfers
       leave at one per cycle while every later due one is lost, so a run
       drains at a net one per period. With windows of 1,024, 256 and 256
       samples and a stop of 8,122 cycles inside the first, its run still
       waits at the second window's first slot, and the third window's first
       loss meets the runs of both earlier windows. With a 2,048-sample
       window, a stop of 14,000 cycles and four 256-sample windows after it,
       the power controller's two-bit count wraps and the compute clock
       stops while transfers wait.
     - high
     - A slice that still holds a window open in the cycle before the next
       window's ``wake_valid`` abandons it. The read scheduler, the line
       engines and the accumulator clear what they hold, the node drops its
       queued partials and owns no later token of that window, the power
       controller closes it, and one window fault is counted against it. A
       slice holds at most one window, and the read scheduler keeps one run
       (section Wake schedule).
     - Top-level ``test_power_abandon`` and ``test_power_stop_over_windows``,
       the power controller unit test (``drain_overlaps_wake``,
       ``drain_before_publish``) and the buffer unit test
       (``backlog_abandon``).
   * - L2
     - The compute-clock bound did not cover a stop that ends before the
       window's last slot. With ``W = 512`` and a stop of 18 cycles from
       slot 0 of period 772, the last handover comes 7 cycles after slot 5
       of period ``W + 272``.
     - medium
     - ``r`` is the later of the cycle after the last hold and the cycle
       after the slot of the window's last channel sample (section Wake
       schedule).
     - Top-level ``test_power_short_stop``, with the 18-cycle stop from
       slot 0 of period 772, from slot 0 of period 780 and over the last
       handover. The bound of ``test_power_lost_transfer`` starts after the
       last slot.
   * - L3
     - The issued-operation count after a loss was not specified. A lost
       transfer has a nonzero weight but leaves with weight zero.
     - medium
     - A lost channel sample is not issued. For a window with a fault the
       issued operations are at most the model's count and otherwise not
       specified (sections Aperture and weights, Engine arithmetic).
     - ``test_power_lost_transfer`` and ``test_power_abandon`` check the
       faulted window's count against the model's as an upper bound and
       the later windows' counts exactly.
   * - L4
     - The cascade node kept one wake sample, for the newest window. With
       ``W = 1,024`` and ``W = 4,096`` and slice ``k`` waking at sample
       1,084 of the second window, the first window's waiting tokens would
       pass unowned, and the second window's tokens would discard the first
       window's partials with ``TAG_ERROR``.
     - medium
     - The node keeps one wake sample per window identifier and judges
       each token by its own window's (section Summation cascade). The RTL
       already did, and the specification now says so.
     - Cascade unit test (``wake_of_own_window``).
   * - L5
     - The condition of K37 for a clean next window was wrong when the
       stop outlasts the last slot.
     - low
     - K37 restated with the abandonment and the chain's lag.
     - By reasoning. ``test_power_stop_over_windows`` checks the windows
       after a long stop.
   * - L6
     - Sections Window faults and Internal interfaces disagreed on late
       transfers with weight zero.
     - low
     - Section Internal interfaces counts a late transfer only with a
       nonzero weight.
     - ``backlog_overflow`` of the buffer unit test.
   * - L7
     - The clock-stop sentence of the stop bound was unconditional, and
       "for the last time" did not say before which handover.
     - low
     - The sentence keeps the clock on for another window, and the hold is
       the last one before the window's last handover.
     - Text only.
   * - L8
     - The specification put the backlog fault in the cycle in which the
       sample is due, and the read scheduler pulses one cycle after its
       decision.
     - low
     - The pulse falls in slot ``c`` of the period in which channel ``c``
       is due, the cycle after the decision, and counts against the window
       that records then. Channel 7 of the last sample pulses in slot 7 of
       period ``W + 271``. An abandonment carries its window.
     - ``backlog_overflow`` counts one event per lost or late transfer, and
       ``test_power_lost_transfer`` loses channel 7 of the last sample and
       checks ``WINDOW_FAULT`` of that window.
   * - L9
     - The storage of lost transfers was not bounded in the text.
     - low
     - A run is contiguous in the order of sample then channel, kept as
       its oldest and newest tag, holds at most ``8 W`` channel samples and
       belongs to one window (section Window faults).
     - ``a_lost_one_window`` and ``a_lost_in_order`` in simulation.

5 Review of the recording schedule
==================================

The recording schedule, the resume points and the gated memory clocks
changed the plan, so the changed sections of the design specification and
the verification plan were reviewed again against the requirements alone,
without the RTL. The findings are listed in the table below.

.. list-table:: Findings of the recording-schedule review
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - The stop decision could use the previous window's wake samples. On
       the small build with ``W = 2,048``, window A has ``w_0 = 769`` and
       ``R_0 = 505``. Window B is triggered at the tick of A's period
       ``W + 272`` and wakes slice 0 at ``w_0 = 9`` (``R_0 = 0``), but B's
       ``wake_valid`` comes at the tick of B's period 242. In slot 8 of B's
       period 241 the controller still holds ``R_0 = 505``, stops slice 0 at
       242 and resumes it at 505. B's slice 0 writes no words 30 to 63, the
       read scheduler takes ``R = 0`` with the check off, and reads of
       samples 490 to 760 return A's samples with no ``WINDOW_FAULT``. After
       reset the samples hold ``NEVER_WAKE``, so every slice of the first
       window would stop from 242.
     - medium
     - The wake samples and resume points are published by slot 7 of period
       241. The stop decision in slot 8 of period 241 uses only samples
       published in the current window, marked by a flag that
       ``wake_valid`` sets and ``window_start`` and reset clear. Without the
       flag the slice records. The power controller asserts the bound.
     - Power controller unit test ``test_power_ctrl`` (``resume_schedule``,
       back-to-back windows whose second window wakes early, and the first
       window after reset). Top-level ``test_resume_back_to_back``.
   * - G2
     - The reset paragraph of the recording schedule and
       ``test_resume_reset`` expected a trigger to be accepted in the first
       cycle after reset, but ``CTRL.ENABLE`` resets to 0 and a trigger is
       accepted only while it is set.
     - low
     - The first trigger accepted after reset, with ``ENABLE`` set again,
       starts a window from its trigger. The test checks that the trigger in
       the first cycle after reset is ignored and not counted, then sets
       ``ENABLE`` and triggers.
     - Top-level ``test_resume_reset``.
   * - G3
     - The line FIFO enable is unknown after reset in a four-state run from X
       (T2). It now drives a clock gate, so the gated clock goes from 0 to X,
       which counts as an edge, and ``a_clock_only_with_access`` fails.
     - low
     - The input stage's emit is qualified by its stage valid (T2). The
       wrapper assertion is X-checked and fails on an unknown enable, and
       the specification says so.
     - ``make four-state-top_gmb_bf64-from-x`` (outside CI),
       ``make test-four-state`` and the wrapper case ``ram_clock_gate`` of
       ``test_common``.
   * - G4
     - (a) The reason given for taking the lead from ``w_k`` named a read at
       the wake with a delay of ``n - 248``. No such read exists, because
       reads come only for nonzero weights, at ``n >= f_k = w_k + 16`` when
       ``w_k >= 507``. (b) Cover point C22 cannot be reached at the top level
       in specified operation. The older window's last handover would have
       to be held for at least 243 periods, and no stop reaches the read
       scheduler.
     - low
     - (a) ``RECORD_LEAD`` stays 264 from ``w_k``, which keeps a spare of 23
       samples against a fault in the wake computation at a cost of 16
       recording periods per paused slice. The specification and K35 give
       this reason. (b) Since the abandonment of finding L1 the case cannot
       occur at all, because a slice drops an older window at the newer
       publish, before period 242. Cover point C22 was withdrawn.
     - For (a) the buffer unit test ``test_sample_buffer``
       (``resume_point``), for (b) the power controller unit test
       ``test_power_ctrl`` (``drain_across_pause``).

6 Review of the registered register port
========================================

The register port was changed to take the write address, data and strobes
and the read address into registers and to decode them a cycle later, and
the DMA write channels got output registers and a registered write
response. The changed sections of the interface specification (register
port and access timing) and the register-port paragraph of the control unit
document were reviewed against the requirements. The findings are listed in
the table below.

.. list-table:: Findings of the register-port review
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - The interface did not say in which cycle a port event changes its
       register. An overrun trigger in cycle ``t`` met by a clear of
       ``CNT_TRIG_OVERRUN`` or a W1C of ``TRIG_OVERRUN`` accepted in
       ``t + 1`` had no specified outcome, nor had ``CNT_TRANSMITS`` and
       ``LAST_TX`` after an accepted trigger, ``CNT_MISSING`` and
       ``CNT_EXTRA`` after their tick, or ``CNT_BUS_ERR``, ``BUS_ERROR``,
       ``CNT_RECORDS`` and ``RECORD_DONE`` after a registered write
       response on ``i_axi_b*``.
     - medium
     - The interface (Event timing) gives ``t + 1`` for an overrun and an
       accepted trigger and ``t + 2`` after the tick for the stream
       counters, and says that the order of internal sources against a
       host write is not specified. It also gives ``t`` for ``LAST_TX``,
       ``t + 3`` for ``RING_ERR_SLOT`` and ``RING_PRODUCER``, ``t + 4`` for
       ``CNT_BUS_ERR`` and ``BUS_ERROR`` and ``t + 5`` for ``CNT_RECORDS``
       and ``RECORD_DONE`` after a write response.
     - The rule at the register inputs by ``test_regs``
       (``counters_clear``, ``interrupts_and_sticky``). Top-level
       ``test_event_timing`` (one read in the change cycle and one in the
       next, per source) and ``test_register_races``
       (``clear_in_event_cycle`` asserts the outcome at every offset).
   * - A2
     - ``commit_swap_lock`` presented the ``COMMIT`` in the swap cycle.
       It is performed a cycle later, so the case no longer placed a
       ``COMMIT`` in the cycle in which the swap clears the flag.
     - medium
     - The ``COMMIT`` is accepted in the cycle before the swap and so
       performed with it. ``BANK_GEN`` increments and ``COMMIT_PENDING``
       stays set.
     - ``test_regs`` (``commit_swap_lock``).
   * - A3
     - The interface left out the table load after reset, so a ``GAIN``
       read accepted in the first cycle after reset is answered after the
       load and not in cycle 3.
     - medium
     - The reset and access-rule sections give the load in cycles 1 to
       325 and the order of the held accesses from cycle 326, a read
       taken with a write first.
     - ``test_regs`` (``table_after_reset``), a write and a read of one
       gain or depth weight taken together in cycle 1 and taken in cycles
       1 and 2, response cycles and values against the model.
   * - A4
     - The timing table was not exact. Reads wait behind a pending
       ``CHANNEL`` word or a held partial table write whatever their
       address, a partial write was not defined by its strobes, and no
       test placed a read one or two cycles behind such a write. The new
       test also showed that a table write waits a cycle for a table read
       accepted with it, so a partial write is then answered in ``a + 5``.
     - low
     - A table of waits in cycles, including the table write behind a
       table read, and the definition of a partial write by the entry's
       bytes.
     - ``test_regs`` (``read_after_write``), reads zero to three cycles
       behind channel, partial, full, untouched and refused table writes,
       with the response cycle of each, and ``table_port`` for the wait
       behind corrector reads.
   * - A5
     - "So the counter then reads 1" is wrong for ``CNT_WIN_FAULT`` (0 to
       16 per cycle) and ``CNT_EXTRA`` (0 to 15).
     - low
     - The counter holds the increment of the clearing cycle.
     - ``test_regs`` (``counters_clear``, ``CNT_EXTRA`` cleared in a cycle
       that counts 3).
   * - A6
     - The rule for a W1C in the cycle a bit sets was given for
       ``IRQ_STATUS`` only, not for ``STICKY_ERR``. ``ISSUED_HI`` after a
       clearing write was not specified, while the unit test's model
       returned the stale latched half.
     - low
     - Both rules are stated: the bit stays set, and ``ISSUED_HI``
       returns the latched half until ``ISSUED_LO`` is read again.
     - ``test_regs`` (``interrupts_and_sticky``,
       ``issued_latch_after_clear`` with a latched half of 1 after a carry).
   * - A7
     - A reset between the address and the data of a write was not
       covered, and the interface said when the readies are low but not
       that they are high otherwise.
     - low
     - The host must be reset with the block (K63), and the access rules
       say when ``awready``, ``wready`` and ``arready`` are high.
     - ``test_regs`` (``reset_mid_traffic``, an address held at reset,
       all three readies high in the first cycle after it and a write
       accepted there).

7 Review of IQ demodulation
===========================

The IQ demodulation addendum to the plan was reviewed against the
requirements and the plan (I1 to I5). Its specification was then reviewed
against the requirements and the changed specification alone while the RTL
was being written (I6 to I13). The fixes were made in the specification and
the RTL before the RTL was merged.
The findings are listed in the table below.

.. list-table:: IQ demodulation findings
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - The unit's clock is enabled only while a record is open, and a record
       opens at its first sample, so after an idle gap the first token of a
       window meets a stopped clock and every IQ token of the window is lost.
     - high
     - The input register, the record-open flags and the gate enable run on
       the free clock, and an IQ token in the input register enables the
       gate.
     - Unit ``test_iq_demod`` (``rf_records_and_idle_gate``,
       ``reset_in_mid_record``); top-level ``test_iq_first_token`` and
       ``test_iq_clock_gate``.
   * - I2
     - A no-overlap window after an overlap transmit has six live records,
       and at ``D = 1`` the six can end together with 24 tail outputs beside
       the live ones.
     - high
     - Six DMA packers and 42-beat regions, as built. The output queue is
       derived for six last tokens at ``D = 1`` (32 entries, at most 26
       held) and asserted.
     - Unit ``test_iq_demod`` (``six_records_end_together``); top-level
       ``test_iq_flush_six`` (six live records at ``D = 1``).
   * - I3
     - IQ24 at ``D = 1`` doubles the line FIFO traffic and can push the SRAM
       figure toward the 0.3 target.
     - medium
     - The figure is measured in IQ24 at ``D = 1`` with four lines on the
       shortest test window and on a long one, beside the RF figure.
     - Top-level ``test_iq_sram_accesses`` (0.2556 at W = 1,024 beside RF
       0.2371).
   * - I4
     - A stored RF line waits through a swap, the old bank is rewritten with
       IQ on, and the flushed line reads the rewritten bank. An RF line
       flushed beside an IQ window can also meet an IQ output at the DMA.
     - medium
     - Stored lines keep their IQ settings and bank generation, and every
       token leaves through one output stage, one per cycle.
     - Corrector unit ``iq_generation_flush``; top-level
       ``test_iq_kept_settings`` (``iq_kept_settings_after_rewrite``, a
       swap and a rewrite of the old bank before the flush, and
       ``iq_rejected_last_transmit``).
   * - I5
     - Output depth of an even symmetric filter is ``m D + 1/2``, the phase
       product was not counted among the multipliers, and the lock rule
       never fired for a bank in RF mode.
     - low
     - Depth stated as ``m D + 1/2``, the phase product counted, and the
       lock held until the last token of the old bank has left the unit
       whatever its mode.
     - Model self-test of the output depth; top-level
       ``test_iq_bank_lock`` (an RF old bank with an IQ new bank, and the
       reverse).
   * - I6
     - The accumulators were cleared only by an emission, so a reset in
       mid-record left the sums of the cut record in the slots that the next
       record's first outputs use.
     - high
     - The first term of an output replaces its accumulator (``j = 7`` with
       ``r = D - 1``, and every term of sample 0), so no accumulator needs a
       reset.
     - Unit ``test_iq_demod`` (``reset_in_mid_record``); top-level
       ``test_iq_first_token`` and ``test_iq_reset``.
   * - I7
     - The bank of a flushed or dropped stored line was not given, and its
       kept bank would lock the shadow bank again during the flush.
     - medium
     - A flushed or dropped stored line carries the flushing window's bank.
     - Corrector unit ``iq_generation_flush`` (bank of flushed lines).
   * - I8
     - IQ24 at ``D = 1`` needs ``32 + 6 W`` bytes, so no window over 10,912
       samples fits a 64 KiB slot.
     - medium
     - ``RING_SLOT_SHIFT`` may be 17, and the DMA's beat counts have 13
       bits.
     - Top-level ``test_iq_back_to_back`` (``iq_back_to_back_16384`` with
       128 KiB slots); register unit test of the shift range.
   * - I9
     - In IQ24 at ``D = 1`` a long no-overlap window that also flushes two
       stored lines needs about 0.32 SRAM accesses per channel and input
       sample.
     - medium
     - None in the arithmetic, because the bytes are needed. The figure is
       measured on a long window and a miss is listed, the target
       unchanged.
     - Top-level ``test_iq_sram_accesses`` (W = 10,912 and 16,384). The
       no-overlap window with two flushed stored lines is not measured
       (K75).
   * - I10
     - The interface placed the slot allocation of a record at its first
       sample, while an IQ record allocates at its open token.
     - low
     - The interface gives the open token and its delay.
     - Top-level ring order checks of ``test_iq_flush_six`` and
       ``test_iq_kept_settings``.
   * - I11
     - A dropped stored IQ line is one token with the last flag, and the
       tail rule would have emitted up to ``M`` outputs for it.
     - low
     - A token with ``DROPPED`` makes no terms, no outputs and no
       operations.
     - Unit ``test_iq_demod`` (``dropped_tokens``).
   * - I12
     - The interface named only the length drop of stored lines.
     - low
     - The generation drop is named in the header flags and the lines of a
       transmit, and it counts as a dropped line.
     - Top-level ``test_iq_stored_generation``.
   * - I13
     - The 16-bit clip of an IQ16 value was not said to be counted or not.
     - low
     - Only ``sat_24`` counts and flags. The 16-bit rounding is the DMA's,
       as for RF records.
     - DMA unit ``iq_records_exact``.

8 Review of the coefficient read decode
=======================================

The register port decoded the read address of an ``IQ_COEFF`` entry into a
one-hot select ahead of its first register. The select is now decoded from
the held read address, so an ``IQ_COEFF`` read is performed one cycle later
than other reads. The changed access timing of the interface specification
(sections 3.1 and 3.2 and the ``IQ_COEFF`` paragraph) was reviewed against
the requirements by working the cases of a write, a clear, a table access,
a reset and a commit that meet an ``IQ_COEFF`` read. The RTL was not read.
The findings are listed in the table below.

.. list-table:: Findings of the coefficient read review
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - Every write accepted with an ``IQ_COEFF`` read waited one cycle, so a
       counter clear or a W1C of ``IRQ_STATUS`` accepted one cycle before its
       event was performed in the event's cycle and removed it, against the
       event timing rule stated by the cycle of acceptance.
     - medium
     - Only an ``IQ_COEFF`` or ``CHANNEL`` write waits for an ``IQ_COEFF``
       read accepted with it. Every other write keeps its timing.
     - Unit ``test_regs`` (``read_after_write``, counter and
       ``IRQ_STATUS`` writes with an ``IQ_COEFF`` read), and the cycle model
       of every ``test_regs`` case.
   * - Q2
     - The cycle in which a waiting write is checked for ``SLVERR`` was not
       given, so a write whose bank lock changes in its wait had two
       outcomes.
     - low
     - A write that waits is checked again in the cycle in which it is
       performed.
     - The cycle model of ``test_regs`` decides the lock in the performed
       cycle. No case was built with the lock changing in the wait.
   * - Q3
     - The waits table and the text gave a partial table write accepted with
       an ``IQ_COEFF`` read two different response cycles.
     - low
     - No table write waits for an ``IQ_COEFF`` read (Q1), and the sentence
       was removed.
     - Unit ``test_regs`` (``read_after_write``, partial writes with an
       ``IQ_COEFF`` read).
   * - Q4
     - A table write held by the load after reset and accepted with an
       ``IQ_COEFF`` read could add the new wait to the load's hold.
     - low
     - No table write waits for an ``IQ_COEFF`` read (Q1).
     - Follows from Q1. No case accepts a table write with an ``IQ_COEFF``
       read during the load after reset.
   * - Q5
     - The cycle of the bank swap was not in the event timing table, so an
       ``IQ_COEFF`` read performed in the trigger's cycle could return
       either bank. The gap predates the change.
     - low
     - The swap, ``BANK_GEN``, ``COMMIT_PENDING`` and ``ACTIVE_BANK`` change
       in the cycle ``t`` of the accepted frame-start trigger.
     - ``test_swap_timing`` reads ``IQ_COEFF``, ``BANK_GEN`` and ``STATUS``
       at the ports in the cycle of the trigger and in the next. The unit
       ``test_regs`` model swaps in the cycle of ``i_swap`` and reads
       ``ACTIVE_BANK`` as 0 after reset.

9 Review of multi-line acquisition
==================================

The addendum to the plan for eight- and sixteen-line acquisition,
diverging-wave transmits and coherent compounding was reviewed against the
requirements, the whole plan and the released specification (M1 to M6).
Its specification, section 16 of the design specification and the changed
interface specification, was then reviewed against the requirements and
the released specification alone, before its RTL was written (N rows).
The fixes were made in the plan and the specification. The findings are
listed in the table below.

.. list-table:: Multi-line acquisition findings
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - A diverging record on the small build (``PITCH`` 128, F-number 1,
       ``W = 8,192``, ``V = (0, -1000)``, axis 43 degrees, lines 0.7 degrees
       apart) has a group spread of 14.9 samples at ``n = 8,000``, because
       the transmit paths of the outer lines of group 3 differ by 22.8 and
       the receive paths by 6.9 with the same sign. The four-line rule, which
       takes the receive term alone, gives 4.6 and accepts the record.
     - high
     - The group spread of a diverging record includes the largest
       difference of the group's transmit terms over the aperture's depths,
       checked by cross-multiplication.
     - Model self-tests of rule V20 at 13 samples and one unit beyond
       (``test_multiline``); top-level ``test_multiline_spread_limit``
       (focused and diverging, at +45 and -45 degrees). The top-level
       case is an expected failure (K83).
   * - M2
     - A 16-line diverging knot needs 152 roots, and two engines give 144 in
       the 72 cycles of an 8-sample spacing. Forbidding that spacing at 16
       lines rejects every 16-line record, because the knot rule needs it
       near depth 0.
     - high
     - Three root engines per slice, the second in 8- and 16-line banks and
       the third in 16-line diverging banks. Spacing 8 stays allowed in
       every mode.
     - Top-level ``test_multiline_zone_at_depth_0`` (16-line diverging record
       with an 8-sample zone at depth 0), an expected failure (K83).
   * - M3
     - A 16-line frame with ``W = 8,192`` and ``N_c = 3`` ends after two
       members, and the next frame (``W = 1,024``) would have to flush
       131,072 stale samples beside its own 16 lines, which no window
       carries. A four-line overlap bank after such a frame would flush 16
       lines beside its own.
     - high
     - Stale partials are flushed only by a window whose lines go into the
       store and whose ``L`` and ``W`` equal the stale group's. In every
       other case they are discarded and counted (``CNT_LOST_COMP``,
       ``STICKY_ERR[2]``, ``COMPOUND_LOSS``), as are stored overlap lines
       found by an 8- or 16-line window.
     - Model self-tests of the flush and the discard; top-level
       ``test_compound_frame_change`` (equal and other length, overlap
       after an unfinished group, wide frame after a rejected overlap
       end), expected failures (K83).
   * - M4
     - The store was never marked consumed, so after a complete group the
       next group's first member found it stale and flushed the old group
       again, and a window with ``N_c = 1`` counted false losses.
     - high
     - The store has a group state, empty after reset, after the last
       member has read it, after a flush and after a discard. Only a
       non-empty store is continued, flushed or discarded.
     - Model self-test of three groups of ``N_c = 3`` then ``N_c = 1``; top-
       level ``test_compound_sequence`` (``groups_back_to_back``), an
       expected failure (K83).
   * - M5
     - Lane ``line mod 2`` put lines 1 and 3 of a four-line bank on lane 1,
       which takes no clock edge in four-line banks, so two records of four
       were lost.
     - high
     - In four-line banks every record uses lane 0. The modulo-2 lanes
       apply to 8- and 16-line banks only.
     - Top-level ``test_multiline_four_line_clocks`` counts the edges of the
       group, engine and lane 1 clocks in a four-line transmit, an
       expected failure (K83) until those clocks exist. The released
       four-line tests pass unchanged.
   * - M6
     - With 16 record contexts in every bank, a four-line line that starts
       while the released number of records is open would no longer be
       dropped.
     - low
     - Four-line banks keep the released record limit and regions. 8- and
       16-line banks hold at least 16 open records.
     - The released drop test ``dma_stall_overflow`` passes unchanged; top-
       level ``test_multiline_dma_stall`` drops 16 lines whole, an
       expected failure (K83).
   * - N1
     - In a four-line bank the chain carries one group token per sample, so on
       the large build the handover of slice ``k`` is held ``max(0, k -
       12)`` cycles instead of ``max(0, k - 9)`` and the compute clocks
       of slices 10 to 15 stop 1 to 3 cycles earlier, against the
       promise of unchanged clock activity.
     - low
     - The exception is stated in the line modes section and the four-line
       chain timing in the section on pacing, queues and stop bounds.
       Records and port timing are unchanged.
     - No test counts the compute-clock edges of slices 10 to 15 of the large build yet (K91).
   * - N2
     - A released four-line record (``PITCH`` 120, F-number 0.5, ``sine_tx``
       23170, a line at 23825) issues the channel next to the array
       centre from sample 4 with a delay error of 2.09/64 sample, above
       the 1/32-sample target.
     - high
     - A four-line bank has a depth floor of 32 samples and rule V21 bounds
       the line sines against the F-number (section 10 of this document).
     - Top-level ``test_steep_delay_bound`` (``steep_fnumber_half``, 1.48/64
       sample), unit ``test_four_line_delay_budget``.
   * - N3
     - The transmit term used the record's cosine, so a line with a cosine
       inside the V4 tolerance and ``|V| = 16000`` missed its receive
       focal point by 4.7 samples at depth 16,000, and the double-
       precision reference had been redefined to match.
     - medium
     - The focal point is taken from the sine alone, the delay generator
       computes the cosine to 22 fraction bits, and the budget has a
       cosine line.
     - Model self-test of the transmit term against the exact path; top-level
       ``test_multiline_rf`` (diverging delays within 1/32 sample), an
       expected failure (K83).
   * - N4
     - The rounding of the interpolated knot value (up to 0.125/64 sample) was
       in no line of the budget, whose columns summed to exactly 2/64.
     - low
     - A budget line of 0.125 is taken from the interpolation lines.
     - The sweep ``test_delay_budget`` of the offset unit tests.
   * - N5
     - Rule D4 admitted diverging lines only within about 0.23 degrees of the
       axis at F-number 1, so no sector-wide diverging record passed.
     - medium
     - No channel is issued below sample 8 in 8- and 16-line banks, and D4 is
       derived again with the square of the F-number. It admits about 9
       degrees either side at F-number 4 (K90).
     - The sweep ``test_delay_budget``; model self-tests of rule V17.
   * - N6
     - Rules V17 and D4 had different constants, so a record at the edge was
       accepted by one text and rejected by the other.
     - medium
     - One rule, V17 carries D3 and D4 of the delay section.
     - Model self-tests of V17 at the limit and one beyond; top-level
       ``test_multiline_record_errors``, an expected failure (K83).
   * - N7
     - V18 accepted ``Q = 2^38``, which reads as 0 in the 38-bit register of
       the delay generator.
     - high
     - ``Q < 2^38``.
     - Model self-test of V18 at ``2^38 - 1`` and ``2^38``.
   * - N8
     - V18 checked every zone, so an unused zone 3 of spacing 256 at 16,384
       rejected a record that D5 accepts.
     - medium
     - Only used zones are checked.
     - Model self-test of V18 with an empty zone and a zone starting at ``W``.
   * - N9
     - The fixed check time of wide records had no schedule behind it, and V4
       over 16 lines alone on the released bit-serial multiplier needs
       about 512 cycles, so a demand fetch could be late.
     - high
     - A wide checker of its own with a line unit and a digit-serial
       multiplier, with its step schedule, ends every wide check in
       ``472 + N/2`` cycles.
     - Record-check unit test ``test_record_check_wide``, whose assertion ``a_finish_in_time`` checks the steps against the timer in every case.
   * - N10
     - A host table read during a 16-line gain load waits once per corrector
       read, which is 8 or 14 cycles when both corrector ports read in
       one cycle.
     - low
     - One cycle of wait per cycle with any corrector read.
     - Not tested (K95).
   * - N11
     - Overlap lines stored by a four-line transmit were discarded with no
       record when the next window was skipped, whatever its bank.
     - medium
     - A skipped window writes them as release 1.1 does in every bank. A window
       that forms 8 or 16 lines discards and counts them, as review row
       M3 asks.
     - Top-level ``test_compound_frame_change``
       (``rejected_wide_after_overlap``), an expected failure (K83).
   * - N12
     - The corrector and DMA texts gave different lane fields (``line_mode``
       and contributions against ``lines`` and ``contrib``), so header
       byte 28 could carry 2 instead of 16.
     - low
     - One definition, ``lane_fields_t`` of the back-end lanes section.
     - Top-level header checks of every multi-line case, expected failures
       (K83).
   * - N13
     - The header direction ``L (t - k) + line`` was negative for ``t = 0``,
       ``k = 1``, and ``k`` was not defined for a record without
       compounding.
     - low
     - ``(L (t - k) + line) mod 2^16``, with ``k = 0`` without compounding.
     - Top-level ``test_compound_direction``, an expected failure (K83).

10 Review of the four-line delay bound
======================================

The depth floor of four-line banks and rule V21, which bound the knot
interpolation of four-line records (Design Specification, sections 7, 11.2
and 14), were reviewed against the requirements and the changed
specification before their RTL was written. The review worked records
through the fixed-point model with the floor and the rule applied and swept
the exact interpolation error of the line offset over ``fnumber`` 8 to 255,
transmit sines from -23170 to 23170 and lines at the limit of V21 on either
side. It found no accepted record whose delay misses the exact geometry by
more than 2/64 sample. The worst interpolation error it found, 0.469/64 at
an element position that V9 rejects, is below the line of 0.625/64. The
findings are listed in the table below.

.. list-table:: Four-line delay bound findings
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - The floor of 32 was stated for every line mode, so an 8-line bank
       with ``PITCH`` 16 and F-number 0.5 would have its centre channel
       inside from sample 32, against the floor of 8 of 8- and 16-line
       banks.
     - medium
     - The floor of 32 holds in four-line banks only.
     - Model test ``test_four_line_aperture_depth_floor`` (both floors).
   * - B2
     - With 64 channels, ``PITCH`` 256 and F-number 1, slice 3 has
       ``f_k = 17`` by its aperture products and woke at sample 1, so its
       compute clock ran 31 samples with every channel outside the
       aperture, 15 beyond the wake lead.
     - low
     - ``f_k`` of a four-line bank is at least 32, so the slice wakes at
       sample 16.
     - Power controller unit test ``test_power_ctrl`` (wake cases at the
       floor), model test ``test_wake_samples``.
   * - B3
     - The check times of the check schedule are unchanged, but the text
       did not say how V21 is evaluated in a record check without an
       aperture, whose steps never square the F-number.
     - low
     - V21 is formed beside the steps of the check and adds no cycle.
     - Record-check unit test ``test_record_check`` (V21 cases with their
       check times).

11 Review of the two-stage line unit
====================================

The line unit of the wide record check forms its 17 x 33 product in two
stages, so its first pass takes ``4 L + 3`` cycles and its second
``3 L + 3``, and the check time ``C = 472 + N/2`` is unchanged. The changed
sections (Design Specification, section 16.5.4, and Control: Registers,
Window Control and Sequencer, section 4.4) were reviewed against the
requirements, sections 11.3 and 16.5 of the design specification and the
check schedule and latest-record rules of the interface specification. The
cases worked were the longest check of both builds, a focused 8-line record,
a record without aperture, a reset and a discarded slot in mid-check, a check
that starts in the cycle after the previous one is done and a four-line
check beside it.

The RTL of the check before the change was read, and a copy with the product
registered in two stages was simulated outside the repository with
``test_record_check_wide`` and two added cases on both builds. One logs the
step cycles of the longest check, and the other resets it in each cycle from
``s + 1`` to ``s + 160`` and starts a check in the first cycle after the
reset. Every case passed. The steps of the longest check end in cycle
``s + 343`` on the small build and ``s + 366`` on the large one, 160 and 169
cycles before ``s + C - 1``. The second pass ends four cycles before the
deficit step reads its result. The resets case of
``test_record_check_wide`` resets the check in cycles ``s + 1``, ``s + 2``,
``s + 1 + C/2``, ``s + C - 3`` and ``s + C - 2``, so it never resets the line
unit with a product in its pipeline. Every figure of the changed section
holds but the one in the table below.

.. list-table:: Findings of the line unit review
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - In the longest check of the large build the table gives the wait for
       the first pass as at most ``max(0, 43 - N/2)``, which is 0, so the
       V19 receive steps would start in ``s + 92``, with the decode in
       ``s + 1``. The wait step reads the registered done of the line unit,
       so it takes one cycle even when the first pass ended long before, and
       they start in ``s + 93``. The wait is ``max(1, 42 - N/2)`` cycles, 10
       on the small build and 1 on the large one. The floor of 0 predates
       the change. The bound stated below the table still holds.
     - low
     - Wait row ``max(1, 42 - N/2)``.
     - No test of the suite measures the step cycles. The assertion
       ``a_finish_in_time`` of ``test_record_check_wide`` checks that the
       steps end before the timer.

12 Review of the corrector hierarchy
====================================

``gmb_artifact_corrector`` holds ``gmb_corrector`` and ``gmb_line_store``
side by side, joined by ports, and gates the store's wide registers with a
second clock gate on the corrector's wide-clock enable (``o_wide_enable``).
The change was reviewed against the requirements, the Design
Specification (sections 1, 12.4 and 16.9.10) and Output Path: Cascade,
Corrector and DMA (section 1). Its RTL, the file lists, the testbenches,
the activity trace and power scopes, the constraints and the layout
settings were read.

The ports of ``gmb_artifact_corrector`` are those of the former
``gmb_corrector``, port for port, and every port of the store is joined
to the same expression of the corrector as before. Both gates take
``i_clk``, ``i_rst_n`` and the same enable, so the two gated clocks take the
same edges in every case worked: the first edge after the enable rises, the
last before it falls, reset (where both enables are forced high), a skipped
window, a four-line window (no edge on either) and an 8-line window followed
by a 16-line one. A store write or read in the cycle the enable changes and
a reset in mid-window reach the RAM on the core clock, as before. ``make lint`` passed, and ``make test
TEST_ARGS="-k 'corrector or compound or top_cases'"`` passed 46 cases, with
the 24 top-level compounding cases failing as listed under K83, so the
compounded lines were not seen at the top level. ``make synth`` was run for
``gmb_corrector``, ``gmb_line_store`` and ``gmb_artifact_corrector`` on the
small build's list. No functional fault was found. The timing faults are
listed in the table below.

.. list-table:: Findings of the corrector hierarchy review
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The store laid out alone takes its wide clock on the port
       ``i_wide_clk``, which has no clock in the constraints. Synthesis of
       ``gmb_line_store`` reports 350 registers that no clock reaches
       (``gather_r``, ``write_word_r``, ``write_addr_r``), finds no timed
       path from ``i_gather_value`` and times ``i_wide_clk`` as a data
       input. Setup and hold into and out of these registers are checked
       in no unit, and the layout has no clock to build their tree from.
       Before the change they were timed in the corrector behind its gate.
     - medium
     - The store's gate sits in ``gmb_line_store``, which takes the enable
       as a port (``i_wide_enable``), so that the gate, its tree and its
       enable are timed from ``i_clk`` in the layout of the corrector with
       its store, as the gates of ``gmb_ram_1rw`` are.
     - ``make synth SYNTH_TOP=gmb_line_store SYNTH_LIST=rtl/gmb_bf64.f``
       names no register without a clock, and the layout of
       ``gmb_artifact_corrector`` by ``make pnr`` counts no register clock
       pin without a clock (Layout of the Units, section Units).
   * - C2
     - The constraints give each side of a port 30 % of the period,
       because every port is taken to be registered at both ends. The new
       border has paths through ports on both sides (store:
       ``i_partner_sample`` to ``o_partner``, ``i_partial_slot`` to
       ``o_partial``, ``i_flush_hurry`` to ``o_flush_valid``. Corrector:
       ``i_flush_covered`` to ``o_flush_hurry``, ``i_flush_valid`` to
       ``o_flush_take``, ``i_write_pending`` to ``o_wide_enable``). The flush
       path from the store's ``words_r`` to its ``state_r`` crosses the
       border four times in one cycle. Synthesized whole, the pair has its
       worst path from the store's ``read_part_r`` through ``o_partner`` to
       lane 0's ``s3_x_high_r``, met by the placed estimate with 2 ps. Laid
       out alone, each unit may spend about 1,890 ps on its part of that
       path, so both can meet their constraints while the joined path
       misses by about 1 ns. The store's gate and its enable lie in no unit
       that is laid out. The claim of unchanged timing (Output Path: Cascade,
       Corrector and DMA, section 1) does not hold for the layout.
     - medium
     - The corrector is laid out with its line store as one unit
       (``gmb_artifact_corrector``), so every path across the border is
       timed in its layout. The other borders between units laid out apart
       that have logic on both sides carry budgets that add up to one
       period (Layout of the Units, section Constraints).
     - ``make pnr`` lays out ``gmb_artifact_corrector`` (Layout of the
       Units, section Units), and ``make borders`` checks every other
       border against its budget. Joined after layout as two units, the
       pair had missed setup at the slow corner by 238.7 ps (25 endpoints).
   * - C3
     - The store's gate lies outside both power scopes
       (``u_corrector/u_corrector`` and ``u_corrector/u_line_store``) and
       both trace scopes, so no unit counts its power. The corrector's rows
       in the power tables, the netlist runs and the layout results were
       measured with the store inside the corrector and the old scope.
     - low
     - The fix of C1 brings the gate into the store's scope. The corrector
       and the store must be measured again with ``make power`` and
       ``make equiv-units``.
     - ``make pnr`` laid out ``gmb_artifact_corrector`` (Layout of the
       Units, section Units), and ``make equiv`` proved both builds part by
       part, the store a part of its own (Netlist Sign-off Runs, section
       Equivalence). ``make power`` was not run again, so the corrector's
       power figures are still those of release 1.1, store included (K93).

13 Review of the reset of internal handshakes
=============================================

The reset no longer forces the valid and stop of any interface inside the
block (Design Specification, section 13). The line engines, the slice
accumulator, the delay generator and the read scheduler form them from
their registers alone, and the slice holds its handover valid low in the
cycle of ``abandon``. The change was reviewed against the requirements,
the Interface Specification (section Reset) and the Design Specification
(sections 12 and 13), and the RTL of the changed units and their
neighbours was read. The review ran the line-engine and delay-generator
harnesses, ``test_top_power`` case ``stop_over_windows``, copies of
``test_top_resume`` case ``resume_reset`` with the reset low for one edge,
and ``test_top`` case ``stream_late_4`` from X with one reset edge on the
four-state simulator, and the line-engine and sample-buffer unit tests on
Verilator. Synthesis, the netlist runs and the proofs were not run by the
review. Every window after a reset or an abandonment was bit-exact in these
runs. The faults found are listed in the table below.

.. list-table:: Findings of the reset review
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - In ``stop_over_windows`` the cascade stop fills every accumulator
       queue and the engines hold their output. In the cycle of
       ``abandon`` the engine's ``o_valid`` and ``i_stop`` are both high,
       and the valids are emptied at the edge that ends that cycle. The
       attempt of ``a_output_held`` that starts at that edge is not
       disabled, because ``pipe_rst_n`` is high again, and it fails at the
       next compute edge in every engine and accumulator (40 failures on
       the four-state simulator). A reset of one edge with a request held
       fails ``a_stable_while_stopped`` of the delay generator and
       ``a_request_held`` of the read scheduler in the same way. The design
       drops the transfer as section 12.2 requires, so the properties are
       wrong.
     - medium
     - The four properties take the sampled reset into their antecedent,
       and so do the sample buffer's ``a_engine_hold`` and the skid
       slice's ``a_output_held`` and ``a_skid_held``, which hold the same
       interfaces.
     - The four-state runs of ``stop_over_windows`` and of the line-engine
       harness, whose case ``abandon_with_stop_held`` abandons for one
       cycle with the stop held (``make test-four-state``). Both failed
       before the fix.
   * - H2
     - A reset of exactly one edge, released after it, trips assertions on
       the four-state simulator: ``stream_late_4`` from X gives 187
       failures at that edge before the change and 195 after it (the eight
       new ones are ``a_engines_in_lockstep`` of the slice, whose valid
       and stop are unknown in the reset cycle), and one-edge copies of
       ``resume_reset`` trip ``a_delay_in_time``, ``a_engine_hold``, the
       skid slice's ``a_output_held`` and ``a_fixed_latency`` of the IQ
       demodulator. No failure follows that edge, and the data are
       exact.
     - medium
     - None in this change. The properties must be disabled in the cycle
       after a reset edge, or take the sampled reset into their antecedent
       (K102).
     - No test of the suite holds the reset for one edge on the
       four-state simulator.
   * - H3
     - ``make test-netlist-reset`` holds the reset for 16 cycles, so the
       sign-off never checks the one-edge reset that the Interface
       Specification allows.
     - low
     - The harness takes the reset length as a parameter, and the target
       runs it for one cycle and for 16.
     - ``make test-netlist-reset`` (Netlist Sign-off Runs).
   * - H4
     - Read alone, section 13 lets the accumulator offer its head in the
       cycle of ``abandon``, which the node's ``a_abandon_alone`` and the
       power controller's ``a_abandon_before_wake`` forbid and the RTL
       never does.
     - low
     - Section 13 states that a slice offers no handover in the cycle of
       ``abandon``.
     - ``stop_over_windows``, which fails ``a_abandon_alone`` without the
       gate.

