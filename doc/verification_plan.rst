.. ============================================================================
.. verification_plan.rst  Tests, cover points and sign-off checks
.. ============================================================================

============================
Ganges-MLA Verification Plan
============================

1 Approach
==========

The block has one transaction-level reference model (``dv/model``), written
in Python from the interface and design specifications. It produces the
fixed-point output bit for bit, a double-precision output with exact delays
and band-limited interpolation, the exact delay of every channel-line sample
and the count of issued operations. The top-level testbench (``dv/tb``) runs
cocotb on Verilator with assertions on and a random initial state. It drives
the AFE streams through a transport model, the register port and a memory
model with cocotbext-axi, and compares every line record of the ring with
the model. The harder units also have unit tests of their own (section
Tests), among them the delay recursion, the sample buffer with its read
scheduler, the square-root and offset generator, the registers, the power
controller and the output DMA. Expected values come from the model or from
an independent Python implementation, never from the design.

2 Targets
=========

Each target of the requirements is measured by a test, as listed below.

.. table:: Targets and the tests that measure them

   ======================================================= ======================================================================
   Target                                                  Measured by
   ======================================================= ======================================================================
   No dropped or repeated sample, windows 256 to 16,384     ``test_back_to_back``, ``test_multiline_back_to_back``,
                                                            ``test_compound_back_to_back``
   Output bit-exact to the fixed-point model                every top-level test
   Error-to-signal at most -45 dB against the double model  ``test_steering``, ``test_one_transmit``, ``test_large_build``,
                                                            ``test_multiline_rf``, ``test_multiline_iq``,
                                                            ``test_compound_error_to_signal``, ``test_multiline_large``
   Every applied delay within 1/32 sample                   ``test_steering``, ``test_one_transmit``, ``test_large_build``,
                                                            ``test_multiline_rf``, ``test_multiline_zone_at_depth_0``,
                                                            ``test_multiline_large``
   At most 0.3 SRAM accesses per channel and input sample   ``test_sram_accesses``, ``test_power_figures``, ``test_power_large``
   Issued operations equal the model's count                every top-level test
   IQ output bit-exact, issued IQ operations equal          every IQ test, ``test_iq_demod``
   IQ error-to-signal at most -45 dB, D = 1, 2, 4, 8        ``test_iq_one_transmit``, ``test_iq_large_build``
   No dropped or repeated IQ sample, windows 256 to 16,384  ``test_iq_back_to_back``
   At most 0.3 SRAM accesses in IQ24 at D = 1               ``test_iq_sram_accesses``, ``test_iq_sram_six_records`` (missed, K75)
   ======================================================= ======================================================================

3 Tests
=======

The top-level tests run on the small build with windows of 512 to 2,048
samples unless stated. The large build runs one full-width transmit in every
CI run.

Records follow the acquisition of the requirements unless a test states
otherwise. The sector is 16 cm deep and holds 128 lines over +-45 degrees,
with the line directions equally spaced in angle. A frame has 32 transmits in
no-overlap mode and 63 in overlap mode. The four lines of a transmit take
consecutive sector directions (from ``4 t``, or ``2 t`` in overlap mode), so
they are spaced at the line pitch and centred on the transmit axis, and in
overlap mode lines 2 and 3 of one transmit have the sines of lines 0 and 1 of
the next. A test frame of a few transmits takes sector transmits and numbers
them from 0. The default bank remaps the lanes of every stream by a
permutation and gives every channel a nonzero offset.

.. table:: Top-level tests

   =============================== ===================================================================================
   Test                            Checks
   =============================== ===================================================================================
   ``test_one_transmit``           one transmit bit-exact, error-to-signal, delays, issued count
   ``test_back_to_back``           each trigger exactly 64 cycles after the last output of the window before, windows
                                   256 and 16,384, deepest samples, and at W = 256 a trigger in each of the nine
                                   cycles of the sample period
   ``test_trigger_cases``          trigger with the tail in the cascade, overrun, held frame start
   ``test_reset``                  reset in mid-traffic, then an access on every port in the first cycle
   ``test_sram_accesses``          SRAM accesses per channel and input sample
   ``test_delay_bounds``           channels at the relative-delay bounds, no window fault
   ``test_bus_errors``             ``SLVERR`` on a data burst and on a header, ring still advancing
   ``test_last_window``            the last window of a frame ends with every header written
   ``test_mask_commit``            dead mask changed in the shadow bank mid-frame, applied at frame start
   ``test_missing_beat``           missing and extra AFE beats mid-window, counters and line status
   ``test_fifo_overflow``          DMA stall past the line FIFO, whole lines dropped and flagged
   ``test_stream_skew``            one stream one and four cycles late and four early, bit-exact with no error
   ``test_producer_order``         producer index never passes a record still being written
   ``test_ring_full``              lines that find no free slot are dropped whole and counted
   ``test_record_errors``          late, rejected and failed records skip their transmits
   ``test_spread_limit``           four-line spread at 13 samples accepted, beyond it rejected, at +45 and -45 degrees
   ``test_steep_delay_bound``      records at the limits of V10 and V21 at 0, +45 and -45 degrees, ``PITCH`` 24 to 400,
                                   F-number 0.5 to 1: worst applied delay within 2/64 sample, nothing issued below
                                   sample 32 (``_large`` on ``gmb_bf128``)
   ``test_aperture_floor``         sector transmit at F-number 0.5 whose centre channel meets ``A_g < 256 n`` from
                                   sample 4: no channel-line issued below sample 32, lines bit-exact
   ``test_v21_rejection``          records one unit beyond V21 rejected and counted, one at its limit accepted
                                   (``_large`` on ``gmb_bf128``)
   ``test_steering``               sector transmits at 0, +-30 and +-45 degrees: error-to-signal, delays, C4, C5
   ``test_commit_after_prefetch``  commit with a new table base and pitch after the next frame's record was prefetched
   ``test_register_races``         interrupt moderation by count and hold-off, C9, C10
   ``test_event_timing``           port events of the interface's Event timing, read in the change cycle and the next
   ``test_swap_timing``            ``IQ_COEFF``, ``BANK_GEN`` and ``STATUS`` read in the cycle of a swap and the next
   ``test_overlap_frame``          six overlap transmits, 2T + 2 records in ring order, partner flags
   ``test_overlap_skips``          rejected record, late record and a no-overlap record inside an overlap frame
   ``test_overlap_errors``         missing beat carried by the stored lines, DMA stall dropping combined lines
   ``test_overlap_frame_swap``     frame start and bank swap between overlap transmits, no pairing across frames
   ``test_review_cases``           R3 (12 transmits, dead slice, index skips), R7 (record armed just inside deadline),
                                   latest record read, demand-fetched and prefetched, at the bound and one cycle beyond
   ``test_trigger_phase``          trigger accepted 0 to 4 cycles after the first beat of sample 0, before its tick
   ``test_missing_outer_streams``  beats missing on streams 0 and 3, at sample 0 and the last recorded sample
   ``test_disable_window_end``     ``ENABLE`` cleared mid-window, recording tail, ignored trigger holds no flag
   ``test_disabled_trigger``       triggers with ``ENABLE`` clear while a window records and at its end, not counted
   ``test_random_frame``           seeded random frames, one case per seed of the seed list
   ``test_large_build``            one full-width transmit on ``gmb_bf128``: error-to-signal, delays
   ``test_large_record_bound``     latest record read on ``gmb_bf128``, demand-fetched and prefetched with interleaved
                                   beats, at the bound and one cycle beyond
   ``test_iq_one_transmit``        one IQ transmit of W = 1,024 at D = 1, 2, 4 and 8 in IQ24 and at D = 4 in IQ16:
                                   bit-exact, error-to-signal against the double IQ chain, ``IQ_OPS``
   ``test_iq_back_to_back``        IQ24 triggers exactly 64 cycles after the last output of the window before,
                                   W = 256 at D = 8 and at D = 1, W = 16,384 at D = 1 and then at D = 8 from a bank
                                   swapped in by a frame start, in 128 KiB slots, deepest outputs
   ``test_iq_sram_accesses``       SRAM accesses per channel and input sample in IQ24 at D = 1, beside RF at W = 1,024
                                   and 16,384, and alone at W = 10,912, the longest IQ24 window at D = 1 in 64 KiB
   ``test_iq_first_token``         IQ window after 20,000 idle cycles and after a reset in mid-record, bit-exact from
                                   output 0, ``iq_clk`` quiet while idle and running in reset
   ``test_iq_clock_gate``          no ``iq_clk`` edge over an RF window and after an IQ window
   ``test_iq_saturation``          I alone saturated (P = 0), then I and Q: ``CNT_IQ_SAT``, ``SATURATED`` per line
   ``test_iq_saturation_q``        Q alone saturated (P = 16,384, D = 2, odd taps): ``CNT_IQ_SAT``, ``SATURATED`` per
                                   line
   ``test_iq_sram_six_records``    SRAM accesses in IQ24 at D = 1 with two flushed stored lines, W = 10,912
   ``test_iq_large_build``         one full-width IQ24 transmit at D = 2 on ``gmb_bf128``: error-to-signal, ``IQ_OPS``
   =============================== ===================================================================================

The back-to-back cases of ``test_back_to_back`` and ``test_iq_back_to_back``
place every trigger after the first from the last output of the window
before, as the Interface Specification (section Ring) defines it. A monitor
of the write channels counts the W handshakes of each window against the
beats that the model's records make, two header beats and the record's
data in whole 16-byte beats, and the trigger is scheduled 64 cycles after
the handshake that completes the count. No register is read between the
windows and the trigger is not kept clear of the tick. At the end each beat
is given its burst address in AW order and must fall once on every beat of
the window's slots, with each header after its record's data and the last
output on the second header beat. The gap is measured from that handshake
to the cycle in which ``i_trig_valid`` is seen high and must be 64 in every
case. The outputs follow the tick, and the tick is placed from the first
beat of the streams, so a later or earlier stream start moves the tick with
it and leaves the trigger in the same cycle of the period. With the memory
answering in fixed cycles, the triggers of the other cases fall in only one
or two cycles of the period. ``back_to_back_phases`` therefore holds
``wready`` on the last header of a window for one to nine cycles, chosen
from the cycle in which the header is presented, so that the ten triggers
after the first take each of the nine cycles of the sample period, the
cycle of the tick included, and one more as it comes. Each case is
bit-exact with the model and checks the counters (``CNT_TRIG_OVERRUN`` zero
among them), ``RING_PRODUCER`` and ``STATUS.IDLE`` at the end.
The monitor's beat counts are compared with the model's data lengths in
every format, and its beat checks must find a repeated beat and an early
header, in ``dv/tb/test_last_output.py``, which runs without the simulator.

The IQ tests demodulate at P = 4,096 (2.5 MHz). Their low-pass has 8 D taps
from the window method, cut off at 1.37 MHz, where the pulse spectrum is
20 dB below its peak, and scaled to a DC gain of 2 with 16 fraction bits.
Every IQ test compares each record bit for bit with the model, ``IQ_OPS``
and ``CNT_IQ_SAT`` with the model's counts, and each record's count with
``8 W - 16 D``. The error-to-signal target applies to the IQ outputs
against a double-precision chain of exact phase and the same taps, fed with
the double-precision line. ``iq_clk`` is the gated clock of
``u_iq_demod``, whose edges the tests count out of reset and in reset.

``test_random_frame`` draws one frame per seed of
``dv/tests/cases/top_random_frame_seeds.txt`` on the small build. The frame
has three or four transmits in overlap mode, in no-overlap mode, or in overlap
mode with one no-overlap transmit in the middle. Every record passes the
validation rules, with random sines, F-numbers, window shapes, zone bounds
and spacings. The bank has a random dead mask, lane remap, offsets, gain and
depth-weight tables, sample format and a window of 256 to 2,048 samples. The
memory answers reads after a random latency and stalls every channel of both
directions at random. A seed that fails stays in the list.

The cases of the latest record read place a record's last beat at a bound
of the interface specification (Latest record read) or one cycle after it.
Every record has an aperture, F-number 1.0 and line sines within plus or
minus 16,384, so every check takes ``Cmax`` cycles (504 on the small build,
536 on the large one). The memory holds chosen reads behind gates. The first
window calibrates the cycles from a gate release to the last beat, and every
later release is aimed with that figure. The interleaved pair replaces the
read side of the memory with a responder that holds chosen bursts and sends
each of their beats in a cycle that the test plans, so the beats of two
bursts with different IDs alternate. It answers every other burst whole,
eight cycles after its address. The tests measure each last beat on the
read channels and take the deadline tick from the tick rule of the
interface, and they check the setup (the spacing of the last beats and the
distance to the tick) before the outcome is judged. The model's check
schedule is given the bursts as seen and the accepted triggers, from which
it binds and discards slots as the design specification (Slots and binding)
states. Its outcome must hold at the interface: a window armed in time is
bit-exact with no late count, and a late one writes no line, increments
``CNT_REC_LATE`` and raises ``RECORD_ERROR``. The forms are listed in the
next table, with the bound of the small build.

.. table:: Cases of the latest record read

   ================================= =================================================================== =============
   Cases                             Stimulus                                                            Bound
   ================================= =================================================================== =============
   ``demand_fetch_*``                the first window's two prefetches held, the second window with the  ``d - 1008``
                                     same index reads its record on demand behind them, its last beat
                                     ``Cmax + 1`` cycles after the first prefetch's
   ``prefetch_idle_*``               the first window's prefetch held, the second window binds it, the   ``d - 505``
                                     checker idle
   ``prefetch_one_ahead_*``          ``TX_PER_FRAME`` 3, the second window binds record 2 and keeps      ``d - 1009``
                                     record 1, which is held and checked first (last beat of record 1)
   ``prefetch_after_discard_*``      the first window's two prefetches held, a late second window        ``d - 505``
                                     discards them, the third binds the prefetch of the second, the
                                     discarded records arrive before it and are not checked
   ``prefetch_interleaved_*``        the first window's two prefetches held, the second window binds     ``d - 1008``
                                     the first and keeps the other as its ``t + 1``, their beats
                                     alternate and the ``t + 1`` record ends one cycle earlier
   ================================= =================================================================== =============

Each form has an ``_at_bound`` and a ``_beyond_bound`` case in
``test_review_cases``. The demand-fetched and interleaved pairs also run on
the large build in ``test_large_record_bound`` (bound ``d - 1072``). The
other prefetched pairs run on the small build only.

The unit tests are ``test_sample_buffer``, ``test_delay_recursion``,
``test_offsets``, ``test_line_engine``, ``test_cascade_corrector``,
``test_corrector_overlap``, ``test_iq_demod``, ``test_output_dma``,
``test_regs``, ``test_record_check``, ``test_sequencer``,
``test_window_ctrl``, ``test_power_ctrl`` and ``test_common``, all under
``dv/unit``. ``test_iq_demod`` drives the IQ demodulator alone against the
IQ model of ``dv/model`` with random interleavings of up to six records at
one token per cycle, one record in every cycle, every ``D``, random
coefficients and phase increments, six records ending together, saturation
of I and of Q, RF records beside IQ records with the gated clock watched,
dropped records, a reset in mid-record and a 16,384-sample window. It checks
every output token in order, the latency bound, the operation and
saturation counts and the bank hold.

The power tests in the next table attach a monitor to both clock gates of
every slice, sample their enables in every cycle and compare them with the
model's wake schedule. The monitor compares every run of the recording
clock, its first and last cycle, with the runs of the Design Specification
(section Recording schedule). A slice with ``R_k`` zero records from the
cycle after the accepted trigger to slot 1 of period ``W + 272``, in which
the first beat after recording is presented. A slice with a nonzero resume
point stops from the tick of period 242 to the tick of period ``R_k``, and
a slice whose wake sample is ``NEVER_WAKE`` from the tick of period 242 to
the tick of period ``W + 272``, where recording falls. The compute clock of
a slice must start at the tick of period ``w_k + 242`` and stop in the cycle
of the handover of sample ``W - 1`` to its cascade node, which must not come
before slot 7 of period ``W + 271``, or in the cycle in which the slice
abandons the window. A slice that never wakes must not enable it. Each slice's bank
reads (slots 0 to 7) and writes (slot 8) must equal the model's, no bank may
be enabled in a slot whose clock is off, and the slice's handover outputs
must hold while its compute clock is off. From the second cycle of a reset
the power controller's enables must be low and every gated clock must
pulse. Every power test is also bit-exact with the model and checks the
issued-operation count.

.. table:: Power tests

   ================================= ===================================================================
   Test                              Checks
   ================================= ===================================================================
   ``test_power_wake``               outer slices woken hundreds of samples into the window
   ``test_power_dead_slice``         a slice with every channel dead and a rejected window: no compute clock, recording stopped from period 242
   ``test_power_drain``              trigger in the first accepted cycle after a gated window, two F-numbers
   ``test_power_reset``              reset with slices gated, register access and trigger in the first cycle
   ``test_power_figures``            shares of slice-cycles with each clock on, SRAM accesses with gating
   ``test_power_large``              one gated transmit on ``gmb_bf128``, with its figures
   ``test_power_lost_transfer``      a handover stop held at slice 3's cascade node over the last 12 samples: faults counted, compute clocks stopped within the bound after the last stop, the next window bit-exact
   ``test_power_abandon``            three windows of 512, the stop held from sample 196 to the first window's last slot: slice 3 abandons it at the next publish, its clock stops there, no tag error, the later two windows bit-exact with their issued counts
   ``test_power_short_stop``         four windows of 512, 18-cycle stops from period 772, from period 780 and over the last slot: compute clocks stopped within the bound from the later of the last hold and the last slot, faults counted in the stopped windows, the clean windows bit-exact
   ``test_power_stop_over_windows``  five windows of 256, the stop held over the first two: no slice holds two windows, every compute run ends with a last handover or an abandonment, later windows bit-exact or flagged, the last one bit-exact
   ================================= ===================================================================

The stops of ``test_power_lost_transfer``, ``test_power_abandon``,
``test_power_short_stop`` and ``test_power_stop_over_windows`` are test
stimuli. The testbench
forces the node's ``o_acc_stop`` high, so the node, the slice and the power
controller all see it, and the chain stops behind that node. The first
window is checked for its fault count, its ``WINDOW_FAULT`` status and its
compute clocks, not for its data, which is not specified.

The tests in the next table check the recording schedule of the Design
Specification (section Recording schedule) and are in
``dv/top/test_top_resume.py``. Each is bit-exact with the model, checks the
issued-operation count, compares the recording enable of every slice in
every cycle, the period of every bank write, the compute clocks and the bank
reads with the model's schedule, compares ``CNT_WIN_FAULT``,
``STICKY_ERR[0]`` and the ``WINDOW_FAULT`` and ``MISSING_SAMPLE`` status of
every line with the model, and runs with every bound checker.

.. table:: Recording schedule tests

   ============================== ====================================================================
   Test                           Checks
   ============================== ====================================================================
   ``test_resume_schedule``       two transmits of W = 2,048 at ``PITCH`` 256 on ``gmb_bf64``, the
                                  worked example of the specification (F-number 1, ``R_k`` 505 and
                                  249) and F-number 41/16 (``R_k`` 1,730, 1,074 and 418)
   ``test_resume_schedule_large`` the large build's CI transmit on ``gmb_bf128`` (W = 1,024, F-number
                                  1, ``PITCH`` 128, wake sample 505 on slices 3 and 12), then a frame
                                  at ``PITCH`` 32 committed during it, at F-numbers 43/16 and 37/16,
                                  with wake samples 506 and 507, whose ``R_k`` are 0 and 243
   ``test_resume_delay_bound``    W = 4,096, ``PITCH`` 434, F-number 3, steered to +45 and -45 degrees
                                  with equal line sines: the deficit side's outer slice first issues
                                  at sample 3,988 with a relative delay near -220 samples and resumes
                                  at 3,708. The probed delays give the reached figure, which must
                                  equal the model's, with no window fault
   ``test_resume_phases``         eight transmits of W = 640 at ``PITCH`` 16 whose slices 0 and 7 take
                                  ``R_k mod 8`` of 0 to 7, once with stream 3 four cycles late and
                                  once with stream 0 four cycles early
   ``test_resume_missing_beat``   three transmits with ``R_k`` 505 and 249: a missing and an extra
                                  beat on stream 0 where slices 0 and 1 are both paused, missing
                                  beats in periods ``R_k`` to ``R_k + 6`` of slices 0 and 7 and after
                                  them, then a clean window. Counters, ``STREAM_ERROR`` and
                                  ``MISSING_SAMPLE`` on all four lines of the first two windows only
   ``test_resume_back_to_back``   two windows with ``R_k`` 505 and 249, then 309 and 0, on slices 0
                                  and 1 and their mirrors, the second trigger in the tick cycle of
                                  period ``W + 272``, runs joined across the trigger
   ``test_resume_reset``          reset at period 300 while slices 0 and 7 are paused, a register
                                  write, a register read and a trigger in the first cycle after reset
                                  (the trigger is ignored, because ``ENABLE`` resets to 0), then a
                                  window recorded from its own trigger with its own resume points
   ``test_resume_reset_loss``     a handover stop held at slice 3's cascade node from sample W - 13,
                                  reset in the cycle in which its read scheduler decides the first
                                  lost channel sample (the ninth due after the engine input is first
                                  held), then the first-cycle access, ``CNT_WIN_FAULT`` and
                                  ``STICKY_ERR`` at 0 and a window bit-exact and gated as the model
   ``test_resume_reset_abandon``  the stop of ``test_power_abandon`` over the first of two windows,
                                  reset in the cycle in which the slices abandon it at the second
                                  window's publish, then as in ``test_resume_reset_loss``
   ============================== ====================================================================

The power tests whose windows have a nonzero resume point
(``test_power_wake``, ``test_power_reset``, ``test_power_figures`` and
``test_power_large``) compare the same schedule.

A top-level test cannot reach a relative delay of -248 samples at the first
issued sample of a slice, because that sample lies at the aperture edge,
where rule V9 bounds the delay deficit more tightly, and the margin left by
V9 shrinks only as the window grows (known issue K8). The model finds about
-194 samples for W = 2,048, -220 for W = 4,096 and about -240 for W = 16,384 with
the transmit axis and the lines at 45 degrees. ``test_resume_delay_bound``
runs W = 4,096 to bound its run time and logs the figure that it reaches
(known issue K47). The bound itself is tested by ``resume_point`` of the
sample buffer unit test and by the proof ``buffer_reads``.

The unit cases in the next table are added to existing unit tests, and
all of them are written. The harness of ``resume_point`` drives
``resume`` and ``resume_sample`` and stops the recording clock as the power
controller does. The test computes every expected write from the packing
and storage rules and never reads the write pointer.

.. list-table:: Unit cases for the recording schedule
   :header-rows: 1
   :widths: 31 69

   * - Test and case
     - Checks
   * - ``test_sample_buffer`` ``resume_point``
     - resume at ``R`` in every phase ``R mod 8``: no write in periods
       ``R`` to ``R + 6``, first word of every channel in its period,
       write pointer bank and row of every word written, reads at delay
       ``n - 248`` for ``n = w`` with ``R = w - 264``, bit-exact with no
       fault, a read of a word with ``8 k - c < R`` faulted although the
       word was written before the pause (``R = w - 24``)
   * - ``test_power_ctrl`` ``resume_schedule``
     - ``R_k`` against the model for wake samples 0, 506, 507 and random
       ones on both builds, ``record_en`` in every cycle, ``resume`` in
       the tick cycle of period ``R_k``, never-waking slices unchanged,
       back-to-back windows whose second window wakes early after a
       nonzero ``R_k`` in the first, and the first window after reset,
       each with ``wake_valid`` by slot 7 of period 241
   * - ``test_power_ctrl`` ``drain_across_pause``
     - the older window's last handover held by the testbench until 20
       periods after the newer window's stop at period 242: every slice
       abandons the older window at the newer publish, no compute clock
       runs while its slice is paused, both enables in every cycle, the
       resume of the newer window on time
   * - ``test_power_ctrl`` ``reset_while_paused``
     - reset in a slice's pause, enables low from the second reset
       cycle, resume points 0 after reset, trigger in the first cycle
       after it
   * - ``test_sample_buffer`` ``record_clock_after_reset``
     - reset after a resume, then a window whose recording clock first
       runs after reset in the cycle of ``window_start`` (trigger one
       cycle before the tick): bank and row of every word written,
       bit-exact windows, read counts, no fault

The memory clocks are checked by the case ``ram_clock_gate`` of
``test_common``. It runs ``gmb_ram_1rw`` as a flop array (12 x 8), on one
256 x 128 macro (176 x 112), on one 2048 x 39 macro (325 x 17) and on two
rows of 2048 x 39 macros (4,096 x 192). In every cycle it counts the edges
of each memory clock against the accesses that it drives: every clock rises
in a reset cycle, and otherwise only the clock of the accessed row. The read
data are compared with a model that holds them between reads, through
writes to the other row, idle cycles and a reset with the enable low, and a
read follows in the first cycle after that reset. A directed start is
followed by random accesses on a fixed seed. The case also requires its own
count to fail against a stimulus that it alters in one cycle.
``test_ram_clock_assertion`` applies two deliberate test bugs, each to a
copy of the wrapper under ``build/``: every gate held open, and both rows
of a tile gated by ``i_en`` alone. Each must stop ``ram_clock_gate`` on
the wrapper's assertion ``a_clock_only_with_access``.

In every top-level test a probe is bound to every ``gmb_ram_1rw``
(``dv/tb/gmb_tb_ram_probe.sv``). It requires an edge of every memory clock
in every reset cycle and, with reset released, an edge exactly at the end of
a cycle with an access to the clock's row, with the row taken from the
address as the Design Specification (section Memories and data registers)
gives it. An unknown access counts as a fault, and any fault fails the test.

The tests in the next table check the control of IQ demodulation at the top
level and are in ``dv/top/test_top_iq_control.py``. Each runs on the small
build with windows of 512 samples, compares every header and sample byte of
the ring with the model, padding included, and compares ``IQ_OPS`` and
``CNT_IQ_SAT`` with the model's counts. The coefficients are a window-method
low-pass of ``8 D`` taps cut off at 2 MHz, and the demodulation frequency is
2.5 MHz (``P = 4096``).

.. table:: IQ control tests

   ============================== ====================================================================
   Test                           Checks
   ============================== ====================================================================
   ``test_iq_flush_six``          IQ24 at D = 1, an overlap transmit storing lines 2 and 3, then a
                                  no-overlap transmit: six records open together, slot order of the
                                  interface specification (Ring)
   ``test_iq_kept_settings``      stored RF24 lines carried through a swap to an IQ16 bank, the old
                                  bank rewritten with IQ on before the flush: flushed as RF24. Stored
                                  RF24 lines flushed by a rejected last transmit with an IQ commit
                                  pending
   ``test_iq_stored_generation``  stored IQ lines flushed as IQ within one bank generation, dropped
                                  across a swap (``DROPPED``, samples 0, stored length, counted)
   ``test_iq_bank_lock``          lock after a swap from RF to IQ and from IQ to RF, polled at the
                                  register port around its release, trigger in the tick of ``W + 272``
   ``test_iq_fifo_overflow``      DMA stall in IQ24 at D = 1, whole lines dropped, next window intact
   ``test_iq_reset``              reset halfway through an IQ window, register write, read and
                                  trigger in the first cycle after it, next window bit-exact
   ``test_iq_line_status``        ``MISSING_SAMPLE`` in IQ records and through stored IQ lines,
                                  ``WINDOW_FAULT`` from a held handover stop
   ``test_iq_mode_switch``        RF to IQ, D from 1 to 4, IQ to RF, each at a frame start with the
                                  previous window's tail in flight
   ============================== ====================================================================

In ``test_iq_bank_lock`` the host polls ``STATUS`` and writes old-bank
coefficients back to back from 60 cycles before the swap, and the
register-port handshakes are sampled in every cycle. The specification fixes
no single cycle for the release, so the test takes a range from its rules.
No access performed up to cycle 41 after the tick of period ``W + 271`` may
find the bank unlocked, because line 3 of sample ``W - 1`` passes the last
cascade node of the small build no earlier than cycle 29 (Cascade pacing),
leaves the corrector a cycle later at the earliest, is captured by the IQ
demodulator a cycle after that, reaches its output queue nine cycles after
the capture and leaves through the output stage a cycle later. With the old
bank at D = 1 the bound is cycle 45, because the last token's four tail
outputs leave one per cycle. Every access performed from two cycles after
the write of the old window's last data beat must find it unlocked, because
that beat leaves the IQ demodulator before it is written and the bank hold
reaches the registers through one event stage. The outcome must step once from locked to
unlocked, and the old window must stay bit-exact although its coefficients
are written as soon as the lock allows it. The measured figures are listed
in the next table, in cycles after the tick of period ``W + 271``, from
``make test TEST_ARGS='-k "test_iq_bank_lock or test_iq_flush_six"'``.

.. table:: Bank lock release

   =========== ============= ================ ================= =======================
   Old to new  Lower bound   Last locked      First unlocked    Last data beat written
   =========== ============= ================ ================= =======================
   RF to IQ    41            47               51                118
   IQ to RF    45            63               67                127
   =========== ============= ================ ================= =======================

In ``test_iq_flush_six`` the six records of the second window were open
together (from the first data write to the header write of each), and their
last data writes came within 312 cycles, in the same run.

No top-level test provokes a tag mismatch, because a mismatch is an
assertion failure of the cascade and stops the simulation. The path of
``TAG_ERROR`` into an IQ record is therefore not tested at the top level.
The stored lines that wait for a rejected last transmit of a frame are
flushed by its own skipped window, before any swap. ``test_iq_kept_settings``
therefore carries stored lines through a swap by starting the next frame
after a transmit that stores its lines, and checks the rejected last
transmit as a case of its own.

The tests of 8- and 16-line banks and of compounding are in
``dv/top/test_top_multiline.py``, ``dv/top/test_top_compound.py`` and, for the
large build, ``dv/top/test_top_multiline_large.py``. Their banks give every
line a gain table of its own. A transmit's lines take consecutive sector
directions (16-line diverging records at half the sector's pitch), so a
16-line transmit has four distinct line groups. Each record takes the
smallest F-number that rule V17 admits. A diverging record has its virtual
source 2,100 u behind the array, and the members of a compounding group have
sources of their own, 2 degrees apart around the transmit axis. The element RF of a diverging transmit is drawn
with the record's source. Frame tables of 128-byte records are read with
eight beats at 128-byte alignment, which the memory checks on every read.
Every test compares each record with the model (header, samples and
padding), the counters with ``CNT_LOST_COMP`` and ``ISSUED`` among them, and
the interrupt causes and ``STICKY_ERR`` with those that the model's counts
raise. Only the cases that name 8,192 or 16,384 samples run long windows.

The applied delays of the 16 lines are probed on the delay interface of
every slice (``dly_int`` and ``dly_phase`` of lines 0 to 15), as for four
lines. The SRAM accesses of 8- and 16-line transmits are logged and must at
least hold the model's buffer accesses and two line FIFO accesses per data
beat. The 0.3 target applies to four-line banks only. In compounding the
store accesses that the Design Specification gives (``L W / 8`` writes by a
storing member and as many reads by a continuing one) are logged beside
them. The gated clocks of a four-line transmit are counted on the nets
that the Design Specification names: ``o_gclk`` of ``u_group_gate[1..3]``
and ``u_engine_gate[2..3]`` in every slice, ``lane_clk`` and ``iq_clk`` of
``u_iq_demod_lane1``, ``lane1_clk`` of the output DMA and ``wide_clk`` of
the corrector. A net that is not found fails the test.

.. table:: Tests of multi-line acquisition and compounding

   ===================================== ======================================================================= ======
   Test                                  Drives and checks                                                       Review
   ===================================== ======================================================================= ======
   ``test_multiline_rf``                 8 and 16 lines, a focused and a diverging transmit of W = 2,048:        none
                                         bit-exact, error-to-signal, applied delays, SRAM accesses logged
   ``test_multiline_iq``                 8 lines in IQ16 at D = 8 and 16 lines in IQ24 at D = 2, diverging:      none
                                         bit-exact, IQ error-to-signal, ``IQ_OPS`` of both lanes
   ``test_multiline_zone_at_depth_0``    16-line diverging transmit with 8-sample knots from depth 0:            M2
                                         bit-exact, every applied delay within 1/32 sample
   ``test_multiline_spread_limit``       16 lines, group 3 at +45 and -45 degrees, focused and diverging:        M1
                                         group spread at 13 samples accepted with no window fault, at 14
                                         samples and one sine unit beyond 13 rejected
   ``test_multiline_delay_bounds``       8 and 16 lines, PITCH 325: +247 and +245 reached within half a          none
                                         sample, a diverging record at the transmit-term floor of V19
   ``test_multiline_record_errors``      V11 (line mode 3, base bit 6, no read), V12, V13, V14, V16, V17,        none
                                         V18, V19 each broken once: ``CNT_REC_REJECT``, ``RECORD_ERROR``
   ``test_multiline_back_to_back``       16 lines, W = 256 and 16,384, every channel active, each trigger        none
                                         64 cycles after the last output
   ``test_multiline_dma_stall``          16 lines, write channels held past the FIFO regions: all 16 lines       M6
                                         dropped whole, the next transmit bit-exact
   ``test_multiline_reset``              reset in a 16-line window, access in the first cycle, reset values,     none
                                         a 16-line transmit after it
   ``test_multiline_frame_change``       four-line bank to 16 lines and back, dead mask changed in the shadow    none
                                         bank both ways
   ``test_multiline_four_line_clocks``   four-line transmit: no edge on the group, engine and lane 1 clocks,     M5
                                         then edges on all of them in a 16-line diverging transmit
   ``test_compound_groups``              complete groups of N_c = 1, 2, 3 and 8 at 8 and 16 lines, diverging     none
                                         members with sources of their own, SRAM accesses logged
   ``test_compound_error_to_signal``     N_c = 3 at 8 and 16 lines, W = 2,048: error-to-signal of the            none
                                         compounded lines against the double-precision sum
   ``test_compound_iq``                  N_c = 2, 8 lines, IQ24 at D = 2                                         none
   ``test_compound_sequence``            three groups of N_c = 3 then N_c = 1, a rejected middle member, a       M4
                                         rejected last member, a frame start mid-group, a bank swap between
                                         groups
   ``test_compound_frame_change``        frame change between groups of equal and of different W, a four-line    M3
                                         overlap frame after an unfinished 16-line group, an 8-line group after
                                         an overlap frame whose last transmit was rejected,
                                         a rejected 8-line transmit that finds stored overlap lines
   ``test_compound_direction``           header direction ``(L (t - k) + line) mod 2^16`` at t = 0 and k = 1,    N13
                                         and with byte 7 set in a record without compounding
   ``test_compound_back_to_back``        16 lines, W = 8,192 (the store's capacity), N_c = 3, the transmit       none
                                         after the group's last member 64 cycles after its last output
   ``test_compound_capacity``            ``L W`` one word past the store: rejected by V15                        none
   ``test_compound_reset``               reset while a member records, access in the first cycle, the next       none
                                         member finds the store empty
   ``test_multiline_large``              one 16-line diverging transmit on ``gmb_bf128``: bit-exact,             none
                                         error-to-signal, applied delays
   ===================================== ======================================================================= ======

The last-output rule of the Interface Specification (section Ring) does not
say where the next trigger goes after a window that writes no record, which
every compounding member but the last is. ``test_compound_back_to_back``
triggers the transmit after such a window in the cycle in which the window
stops recording, the earliest that is accepted. The negative bound of -248
samples is not reached at 2,048 samples in any line mode, as K8 states for
four lines, and the reached values are logged. Rule V20 is broken in the
spread-limit cases and V15 in ``test_compound_capacity``, because the record
error bank of W = 512 cannot break either alone.

.. table:: Unit tests of multi-line acquisition and compounding

   =========================== ========================================================================== ============
   Test                        Drives and checks                                                          Review
   =========================== ========================================================================== ============
   ``test_record_check_wide``  wide records of both builds, each rule V11 to V20 at its limit and one     M1, N6 to N9
                               beyond, against an independent Python check; every check ends within ``472
                               + N/2`` cycles (assertion ``a_finish_in_time``)
   ``test_record_line_unit``   line unit of the wide check, 8 and 16 lines, focused and diverging: the    none
                               ``o_done`` cycle of both passes against ``4 L + 3`` and ``3 L + 3``, every
                               result against the formulas of V4, V16, V17, V19 and V20 at field limits
                               and rule edges and on random records, resets in mid-pass
   ``test_sequencer_wide``     eight-beat reads at the 128-byte stride, binding of wide records, line     none
                               mode 3, base bit 6 and too many lines rejected without a read
   ``test_regs``               ``LINE_MODE``, the gains of lines 4 to 15 and their partial writes,        none
                               ``CNT_LOST_COMP``, ``STICKY_ERR[2]`` and ``COMPOUND_LOSS``
   ``test_offsets``            offsets of 8 and 16 lines and the transmit term on both builds, against    M2, N3 to N5
                               the exact integer roots; ``test_delay_budget`` sweeps the interpolation
                               error against rules D4 and D5; ``test_reference_transmit_term``
   ``test_power_ctrl``         group enables of every line mode (``group_clocks``), four-line cases with  M5
                               no group edge
   ``test_group_windows``      16-line buffer: fill before the first weight, next word and every turn     none
                               phase, +247 and +245 reached and one beyond faulted, -248, refill after a
                               late request, four-line mode on the 16-line build, bank reads against the
                               reference of ``group_window_rules.py``
   ``test_group_rules``        the Python reference of the group windows against section 16.7             none
   ``test_line_groups``        slice accumulator with group tokens at ``G`` of 1, 2 and 4                 none
   ``test_cascade_corrector``  group tokens at ``G`` of 2 and 4 over three nodes, a slice asleep and a    N1
                               late one, two tag mismatches, an abandonment, the four-line pace
   ``test_corrector_compound`` gains of 8 and 16 lines, groups of ``N_c`` 1 to 8, skipped members, stale  M3, M4, N11
                               flush, discard and drop, the store accesses, the wide clock
   ``test_iq_lanes``           two IQ lanes of eight records, lane 1 without an edge in a four-line bank  M5
   ``test_output_dma_lanes``   two lanes in one cycle, 32 contexts, the record limit of each mode, a      M5, M6
                               16-line stall that drops whole lines, ``lane1_clk`` in a four-line bank
   =========================== ========================================================================== ============

4 Stress tests
==============

The stress tests drive the summation cascade to the worst case that the
design specification derives in Cascade pacing and Internal interfaces, on
both builds (``test_stress`` on ``gmb_bf64`` and ``test_stress_large`` on
``gmb_bf128``). Every window has the shortest length, 256 samples, and every
trigger comes in the tick cycle of period ``W + 272`` of the window before,
the first cycle that accepts it. One slice has every channel dead (slice 3
of the small build, slice 10 of the large one), and the F-numbers wake the
outer slices as late as sample 223. The memory holds back every write
response for several windows, while the address and data channels stay
ready.

The cases are listed in the next table.

.. table:: Stress cases

   ========================== ======================================================================
   Case                       Stimulus
   ========================== ======================================================================
   ``no_overlap_long_stall``  seven no-overlap windows at ``PITCH`` 128 (64 on the large build), so
                              that the outermost live slices wake last, write responses held from
                              the first trigger to 300 cycles after the seventh (6.1 windows),
                              one missing beat in windows 0, 3 and 5
   ``overlap_flush_stall``    six windows at ``PITCH`` 256 in overlap mode except the fourth, so that
                              the second and fourth flush stored lines while their first tokens load
                              the corrector tables, the third at F-number 255 owned by no slice,
                              one missing beat in the first, responses held over about two windows
   ========================== ======================================================================

At the head pace no node waits for a partial and the corrector's input FIFO
never fills, so the chain is never stopped and no stop reaches the line
engines, which feed the read scheduler. The handover from a slice
accumulator to its node is not free of stop. The partials of sample
``n + 2`` are offered in cycle 32 after the tick of period ``n + 272``, and
node ``k`` keeps sample ``n`` in its queue of two samples until the token of
line 3 passes in cycle ``22 + k``, so the handover of slice ``k`` can wait up
to ``k - 9`` cycles. The bounds in the next table follow from these figures
of the design specification.

.. table:: Stop bounds per node

   ========================= ======================================= ====================
   Interface                 Signals                                 Longest held run
   ========================= ======================================= ====================
   chain, every position     ``chain_stop``, ``chain_valid``         0 cycles
   handover of slice ``k``   ``handover_stop``, ``handover_valid``   ``max(0, k - 9)`` 
   line engine inputs        ``eng_stop``, ``eng_valid``             0 cycles
   delay interface           ``dly_stop``, ``dly_valid``             not bounded
   ========================= ======================================= ====================

A stop monitor samples these signals in ``gmb_top`` and in every slice,
counts a cycle when stop and valid are both high, and logs the longest run
per node with the cycles of its first runs. The delay interface is held by
the read scheduler's own slot schedule, because the delay generator may
present a sample ahead of its read slot, so it is measured only. The
no-overlap case also logs the chain and handover handshakes over three
periods near the end of its first window.

Every line of the model must reach the ring in one of three forms: bit-exact
with the status of its own window (or, for stored lines, the status kept
with them), with ``DROPPED`` and no samples, or dropped whole and written
nowhere. The ring slots are taken in the model's order. The tests read the
interface specification's rule that a line starting while eight records are
open is dropped whole with "open" meaning allocated and not yet complete, so
that no record closes while responses are held. A line therefore takes a
slot exactly when fewer than eight records are open at its start. Which of
the placed lines overflow their FIFO region depends on the DMA's write depth,
which the interface specification does not fix, so either form is accepted
for them. ``CNT_LINE_DROP`` must count both kinds of drop, ``CNT_RECORDS``
and ``RING_PRODUCER`` the placed lines, ``ISSUED`` and the stream counters
must match the model, ``CNT_WIN_FAULT`` and ``STICKY_ERR`` must stay zero,
and ``IRQ_STATUS`` must hold ``RECORD_DONE``, ``STREAM_ERROR`` and, with a
drop, ``LINE_DROP``, and nothing else.

The results in the next table were measured with
``make test TEST_ARGS='-k test_top_stress'``. The stop columns give the
longest held run over every node of the interface. Lines are counted as
placed (of which ``DROPPED``) and dropped whole.

.. table:: Stress results

   ========== ========================== ======= ============================ ======== ================ ===========================
   Build      Case                       Chain   Handover                     Engines  Lines            Result
   ========== ========================== ======= ============================ ======== ================ ===========================
   gmb_bf64   ``no_overlap_long_stall``  0       0                            0        12 (4), 16       pass
   gmb_bf64   ``overlap_flush_stall``    0       0                            0        18 (6), 0        pass
   gmb_bf128  ``no_overlap_long_stall``  0       2 to 6 at slices 11 to 15    0        12 (4), 16       pass
   gmb_bf128  ``overlap_flush_stall``    0       0                            0        18 (6), 0        pass
   ========== ========================== ======= ============================ ======== ================ ===========================

In the large no-overlap case the handover of every slice ``k`` from 11 to 15
is held ``k - 9`` cycles in every period of the samples it owns, which is
the bound. A first run of the case was checked against ``k - 10``, from a
token arrival of ``18 + k`` in the design specification, and failed by one
cycle. The head's pace limit steps at the tick, so the token leaves the head
one cycle after it, and the specification now gives ``19 + k``. No stop
reaches the chain or the line engines, and every record and counter is as
specified. The overlap case wakes no slice above 9 on the large build, so
its handover figures do not test the slices at the end of the chain. The delay
interfaces were held up to 164 cycles with valid high.

5 Cover points
==============

The cover points below are the events that the tests must reach. The
testbench counts each one and logs the counts at the end of every test. C4
and C5 are counted from the probed delay interface of the slices: the first
issued sample of a channel fills its window, a window base one word above the
channel's previous one advances it, and the phases of issued channel-lines
and the shapes of windows with issued samples are tallied. ``test_steering``
asserts every C4 event, all four window shapes and all 64 phases.
``test_register_races`` drives the C9 and C10 writes at the register port pins
so that they are accepted on a chosen edge, and asserts both points. For C10
it sweeps the clear over the cycles around an overrun and requires the
outcome of the interface: a clear accepted in the trigger's cycle or earlier
keeps the overrun, and one accepted later removes it. ``test_event_timing``
reads the overrun's counter and cause in the cycle of their change and in
the next, so the two cases together fix the rule at the ports.
``test_regs`` checks it at the register block cycle by cycle. C20, C21
and C23 count an event only when the power monitor saw the slice's
recording clock stop at the tick of period 242 and start again at the tick
of period ``R_k`` as the model gives them.

C25 to C30 are events of the IQ demodulator. The unit test
``test_iq_demod`` counts them from the unit's record table (open flags and
settings), from the entries that the last stage pushes and the count of the
output queue, from the saturation of each emitted I and Q value in the
filter, and from the tokens in the output register with the queue entries
behind them, whose order the model gives. At the top level C25 is counted
from the headers of the IQ records in the ring and C26 from the record table
of ``gmb_iq_demod``. C28 is counted when six last tokens at D = 1 push their
tails in six consecutive cycles and the queue then holds 25 entries, the
model's count for such a burst. The specification bounds the queue at 26
entries after that burst, but the queue pops in every cycle of the burst
after the first, so 25 is the most it can hold. ``six_records_end_together``
also requires the peak of the queue in each of its rounds to equal the
model's.

.. table:: Cover points

   ===== ================================================================
   Point Event
   ===== ================================================================
   C1    missing beat on each stream while recording
   C2    extra beat discarded while recording
   C3    stream skew of -4 and +4 cycles
   C4    window advance, window fill and a zero-weight channel sample
   C5    every window shape and every filter phase issued
   C6    line FIFO region overflow, and no free ring slot
   C7    data-write error and header-write error
   C8    write to a locked shadow bank
   C9    ``COMMIT`` performed in the cycle of an accepted frame-start trigger
   C10   W1C in the cycle its cause sets, counter clear in the cycle it counts
   C11   trigger overrun, held frame start, trigger in the cycle recording ends
   C12   record rejected by each rule V1 to V10, record late, record read error
   C13   reset in mid-window
   C14   16-bit and 24-bit formats
   C15   slice woken mid-window (wake sample above 0)
   C16   slice never woken by the dead mask, by ``f_k`` at or past ``W`` and in a skipped window
   C17   compute clock of a draining window on across the next accepted trigger
   C18   gated clocks running in reset
   C19   table load during a flush, header held across the reuse of its window identifier, slice woken in
         the last quarter of a window, stop measured on every cascade node
   C20   slice paused and resumed with each ``R_k mod 8`` of 0 to 7
   C21   missing beat in a slice's pause, and missing beat after its resume
   C23   reset while a slice is paused
   C24   read faulted because its word lies before the resume point, unit test only
   C25   IQ record at D = 1, 2, 4 and 8, asserted by each case of ``test_iq_one_transmit``
         at its own D and by ``one_record_back_to_back`` of ``test_iq_demod``
   C26   six IQ records open at once in the demodulator, asserted by ``test_iq_flush_six``
         and by ``six_records_end_together`` of ``test_iq_demod``
   C27   accumulator slot of one record written in two cycles in a row, asserted by
         ``one_record_back_to_back``, unit test only
   C28   tails of six records at D = 1 in consecutive cycles with the queue at 25 entries,
         asserted by ``six_records_end_together``, unit test only
   C29   I saturated and Q saturated, asserted by ``saturation_of_i_and_of_q``, unit test only
   C30   RF sample handed on while IQ outputs of another record wait in the queue, asserted
         by ``random_interleaved``, unit test only
   ===== ================================================================

There is no cover point C22. A slice abandons an older window at the newer
window's publish in period 241, before any pause begins at period 242, so
the compute clock of an older window never runs while the newer window has
the slice paused. The unit case ``drain_across_pause`` of
``test_power_ctrl`` holds the older window's last handover past the pause
and checks the abandonment, and ``test_resume_back_to_back`` checks every
slice of the second window for it.

The demodulator has no forwarding path. Each half of an accumulator is
read, added and written back in one cycle, so a token of the same record in
the next cycle reads the half written the cycle before (IQ Demodulator,
section Accumulators). C27 is that case, the one a forwarding path would
serve, and ``one_record_back_to_back`` compares every output of it with the
model.

6 Sign-off checks
=================

CI runs ``make lint``, ``make test``, ``make coverage``, ``make elab``,
``make test-four-state``, ``make mutants`` and ``make formal``. The mutant
table holds 43 rows. Row M026 left it when the sequencer's read beats were
counted one-hot, because its line is gone. Rows M041 to M050 were drawn
from the lines that the recording schedule, the memory clocks, the recovery
from lost transfers and the timing cuts added or changed (``make
mutants-draw N=10 SINCE=<revision>``).
M041 is killed by the case ``abandon_marks_own_window`` of
``test_window_ctrl``. A row passes when its test fails on the mutated copy,
when its equivalence job under ``dv/mutants/equivalence`` proves the copy
equal to the design, or when it is one of at most two rows waived in
``dv/mutants/waivers.tsv`` with a reason.

Rows M051 to M060 are new and cover the IQ feature. They were drawn from
the IQ demodulator and from the lines of the registers, the corrector and
the DMA added or changed since revision ``4511c8e``, the last before the
IQ sources, with the command below. The
term multipliers of the IQ filter (stages ``s4`` to ``s6`` and their
product functions), the IQ mixer, the register read path and the event
counters were passed over, because their sources are being reworked.

.. code-block:: none

   python3 dv/mutants/draw.py --count 10 --units iq regs corrector dma \
       --changed-since 4511c8e \
       --exclude rtl/iq/gmb_iq_mixer.sv rtl/regs/gmb_regs_read.sv \
       rtl/regs/gmb_regs_events.sv rtl/iq/gmb_iq_filter.sv:95-123 \
       rtl/iq/gmb_iq_filter.sv:230-319

An excluded line is passed over after the shuffle, as a line already in
the table is, so the order of the other lines is still that of the seed
file. No corrector line was drawn.

M043 sets the reset value of ``digits_valid_r`` of the write pointer to 1.
It is killed by the case ``record_clock_after_reset`` of
``test_sample_buffer``, in which the recording clock stays stopped after
reset, as the power controller drives it, until a trigger accepted one
cycle before the tick starts it in the cycle of ``window_start``. The
mutated pointer then moves to the resume point of the window before the
reset. The buffer read checker stops the case, and in a run without the
checker the bank and row check of the first word written fails.

M046 sets the reset value of ``resume_on_r`` of the read scheduler's resume
check to 1. No request can reach that check before a wake loads the
register, because the scheduler accepts nothing before its first wake after
reset. ``gmb_read_address`` alone is not equal to its mutant, because its
request valid is a free input there, so the job ``M046.eqy`` proves the
whole ``gmb_read_scheduler``. It leaves the register, the running flag and
the valid flags of stages A to E unmatched, starts every register at zero
in both copies and lets reset rise and fall at any cycle. Every one of its
199 partitions is proved by ABC's PDR engine, which gives an inductive
invariant and so holds for every depth. The job took 249 s on 2 cores in
``make mutants MUTANT_ARGS="--ids M043 M044 M045 M046 M047 --jobs 3"``,
which killed M043, M044, M045 and M047 and proved M046. Run once on a
gate copy that instead sets ``resume_on_r`` at every wake, the same job
fails at the partition of ``f_fault_r``.

Rows M051, M052, M054, M055 and M057 are killed by ``test_iq_demod`` and
M058 by ``test_output_dma``. M060 narrows the write address register
slice of the DMA writer from 48 to 32 bits, which loses address bits 39
to 24. It is killed by
the case ``high_ring_base`` of ``test_output_dma``, which places the ring
at ``0xC5_9A3D_7000`` and checks that every write falls in its slot. The
memory model of the other cases wraps at 4 MiB and their rings lie below
16 MiB, so they cannot see it. M059 widens the part select of the packer's
beat, and the assignment to the narrower port cuts it back, so the job
``M059.eqy`` proves the packer equal to its mutant. M056 changes the
table index that the address decode gives a coefficient access. When it was
drawn, coefficient writes took address bits 7 to 2 directly, so nothing read
that index and the row survived. Two equivalence jobs of the whole register
block did not finish, one by running out of memory. The coefficient write
now takes its index from the decode, as the channel write does, and
``test_regs`` kills the row (``python3 dv/mutants/run.py --ids M054 M056
M057 --jobs 2``, also run for the moved rows M054 and M057, both killed).

M053 narrows the line FIFO's write-pending flag to a data beat and a carry beat
waiting together. Only ``DMA_IDLE`` reads the flag, and a pending write
always belongs to a valid record context, which holds ``DMA_IDLE`` low by
itself. No equivalence job has shown this in a bounded time, so M053 is
the second waived row, with its reason in ``dv/mutants/waivers.tsv``.

In the CI run of section 6.1 the 41 rows then in the table stood at 35
killed, 5 proved equivalent, 1 waived and no survivor. Rows M051 to M060
add 8 killed, 1 proved equivalent and 1 waived, in ``python3
dv/mutants/run.py --ids M051 M052 M053 M054 M055 M056 M057 M058 M059 M060
--jobs 2``, which took 362 s with its baseline runs, the rows themselves
438 s of job time, with M056 killed in the later run above. The table
therefore stood at 43 killed, 6 proved equivalent and 2 waived.

The units of multi-line acquisition removed the lines of rows M004, M006,
M008, M011, M024, M025, M053 and M054, so those rows left the table, and
with M053 its waiver. ``make mutants-relocate`` moved 22 rows to the new
places of their lines. No row has been drawn over the new logic yet (K97).

``make test-four-state`` runs the wrapper and line engine harnesses from X.
From a random start state it runs ``stream_late_4`` and
``stop_over_windows`` of the small build and ``full_width_transmit`` of the
large build. In ``stop_over_windows`` the abandonments and the wakes after
them find the engines and the accumulators full with their outputs held.
While the hold assertions lacked the sampled reset in their antecedents,
Verilator reported no failure in that case and the four-state simulator
reported 40. One run of ``make test-four-state`` took 93 s, and one of
``make four-state-top_gmb_bf64_stop_over_windows`` took 33 s.

Coverage is taken from the instrumented run of ``make test``. It must reach
90 % of the lines and of the branches of ``rtl/`` as a whole and of every
module file under it on its own, and every cover point must be hit.
Packages count in the total only. A module file without points fails unless
it holds no procedural code outside the exclusions of
``dv/coverage/exclusions.vlt``, each of which gives its reason. The
exclusions are the macro models and the function that builds the mirrored
quarter-wave table of ``gmb_iq_table``, which runs only at elaboration. The
run of section 6.1 was judged before the rule for each module file was
added. A check that fails
on the current design is listed with its known issue in
``dv/expected_failures.txt``, still runs and is reported, and does not fail
CI. Synthesis, layout and equivalence (``make synth``, ``make pnr``) run
outside CI.

6.1 CI step times
-----------------

A run of ``.ci/run`` on a clean clone of this tree, before its last
document commits, took the times below, in seconds, on all 8 cores of one
machine. The layout of the slice and its equivalence check went on beside
it for the whole run, so the times are long. The release 1.0 tree took 882
s on the same machine, and an earlier tree 3,873 s held to 2 cores. This
tree has not been run on 2 cores, and with 91 more tests than release 1.0
it may come near the limit of 7,200 s there. Lint, elaboration and the
proofs run beside the tests, so their times overlap, and the proofs' step
is timed to the end of the run.

.. table:: CI step times, 8 cores

   ========================= ======= ==================================================================
   Step                      Seconds Result
   ========================= ======= ==================================================================
   ``make test``             1,641   385 tests passed, 1 listed failure (K75)
   ``make coverage``         12      passed, 99.5 % of lines and 99.4 % of branches of ``rtl/``, 90 %
                                     or more of each module file, every cover point hit
   ``make lint``             1,653   passed (beside the tests)
   ``make elab``             1,653   passed (beside the tests)
   ``make test-four-state``  91      wrapper tests and both top-level runs pass
   ``make mutants``          691     43 killed, 6 proved equivalent, 2 waived, no survivor
   ``make formal``           2,435   6 proofs passed, 43 to 163 s of processor time each
   Whole run                 2,438
   ========================= ======= ==================================================================

The table gives the run of release 1.1. On a clean clone of this tree,
before its last document commits, ``.ci/run`` on 8 cores, which another
run of two threads shared for about half of its time, took 3,060 s, with
1,984 s for ``make test`` (633 passed, 41 listed failures of K83 and the
one of K75), 17 s for ``make coverage`` (99.2 % of lines and 99.0 % of
branches), 138 s for ``make test-four-state``, 919 s for ``make mutants``
(36 killed, 6 proved equivalent, 1 waived) and 6 proofs passed in 30 to
140 s of processor time each (K99).

7 Formal proofs
===============

``make formal`` proves the three properties of the requirements with
SymbiYosys in five jobs, at reduced sizes, and each property is also bound
into simulation as concurrent assertions. A sixth job, ``iq_sum``, proves
that every IQ output sums exactly the terms of its own samples. Every proof
is unbounded (k-induction with helper assertions proved alongside) except
``cascade_abandon``, a bounded run of 16 steps from reset (known issue K68).
The helpers of ``iq_sum`` are also concurrent assertions of its simulation
checker, which every simulation of the IQ demodulator runs. In ``make
formal FORMAL_JOBS=iq_sum FORMAL_AT_ONCE=1`` the job passed with Bitwuzla
in 33 s of processor time. Its limits (one watched sample, the mixer, the
multipliers and the queue outside the proof) are known issue K74.
The depth of an unbounded job is its induction depth and not a limit on the
behaviour covered. ``cascade_sum`` ties the abandonment low, and
``cascade_abandon`` proves the same property with the abandonment free. The
harnesses, reduced sizes and helper assertions are described in Formal
Proofs and Simulation Assertions.

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 50 15 35

   * - Property
     - Job
     - Induction depth
   * - No line reads a buffer word before it is written or after it is
       overwritten
     - ``buffer_reads``
     - 10, the stages from a request to its bank read
   * - A request that obeys V9 and V10 is not faulted, so the property
       above cannot pass by faulting every read
     - ``buffer_faults``
     - 10, as ``buffer_reads``
   * - Each output sample holds exactly one contribution from every issued
       channel-line
     - ``cascade_sum``
     - 4, with the abandonment tied low
   * - The same, for windows that a slice abandons
     - ``cascade_abandon``
     - bound of 16 steps, not an induction
   * - Every line of a transmit uses a single parameter record
     - ``record_binding``
     - 2
   * - Every IQ output holds exactly one contribution from every sample of
       its span and none from another record
     - ``iq_sum``
     - 2

Each job must end with a pass within its wall-clock limit of 600 s. A
failed, undecided or timed-out job fails ``make formal``.

The proof ``buffer_reads`` covers the recording schedule. Its harness takes
a free wake sample and a free resume point ``R`` per window (0, or from 243
to the window's end) and writes the words of periods 0 to 241 and from
``R + 7`` on as the ingress lane does. The property holds for every read
whose request is not faulted, and a second assertion, proved by the job
``buffer_faults`` on the same harness, requires that no request that obeys
V9 and V10 is faulted when ``R`` is 0 or ``w - 264``. The
harness stops the recording clock through the pause and gives the
``resume`` pulse at the tick of period ``R``, so the placement of the write
pointer at the resume is proved as well. The unit case ``resume_point``
checks it in simulation. The simulation checker
``gmb_fv_bind_buffer.sv`` takes ``R`` and ``w`` at the wake and runs in every
top-level test and in the sample buffer unit test.
