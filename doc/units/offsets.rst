.. ============================================================================
.. offsets.rst  Square-root engine and line-offset generator
.. ============================================================================

=========================================
Square-Root Engine and Line Offsets
=========================================

1 Design
========

Each slice's delay generator holds one ``gmb_offset_gen``, which holds the
slice's only ``gmb_sqrt_engine``. When the slice wakes at sample ``w``, the
generator first computes the transmit root of its eight channels at ``w``
for the delay recursion. It then computes the line offsets ``O_l`` of its
eight channels exactly at the depth knots of the record's four zones, from
the last knot at or below ``w`` on. Between knots it interpolates them and
delivers ``(O_l(n) + 2) >>> 2`` in 1/64 sample for the four lines, one
channel sample per transfer, in the order of the delay requests (sample
``n`` from ``w`` on, channels 0 to 7). The arithmetic is that of the Design
Specification, sections Scaled radicand, Line offsets and Recursion start at
depth, and is bit-exact to it.

The generator is split into the modules of the table below.

.. table:: Modules of the offset generator

   ======================== ==================================================================
   Module                   Content
   ======================== ==================================================================
   ``gmb_offset_gen``       window taken at the wake, root routing, knot offsets, epoch
   ``gmb_knot_schedule``    root jobs, knot depths and their products, knot slots, issue order
   ``gmb_radicand``         the five-stage radicand pipeline
   ``gmb_source_radicand``  the five-stage transmit radicand of a diverging transmit
   ``gmb_sqrt_engine``      the pipelined integer square root
   ``gmb_offset_interp``    knot store, readiness, sample order and interpolation
   ======================== ==================================================================

A knot costs 40 roots, one per channel and direction (the transmit axis,
then lines 0 to 3). The roots of one channel leave the engine back to back,
so the transmit root is held and each line root becomes
``O_l = r(n_k, sigma_l) - r(n_k, sine_tx)`` as it arrives. The knot offsets
live in a ring of three knot slots of 8 x 4 offsets of 24 bits. The output
reads the two slots that bound the current interval, and the third slot
fills with the knot after next. A slot is freed when the last channel of
its interval's last sample has been read.

1.1 Root jobs
-------------

The schedule issues jobs of roots. The first job of a window is the start
job: the transmit axis of channels 0 to 7 at ``w``, eight roots. The engine's
root, remainder and ``Y mod 8`` of each go to the delay generator, which
forms ``q(w)`` and ``E(w)`` from them. The knot jobs follow. The first knot
is ``w`` with its low ``spacing[j]`` bits cleared, ``j`` being the zone that
holds ``w``, because zone starts are multiples of their spacing. The next
knot is the current one plus the spacing of the zone that contains the
current one, where zone ``j`` is the last zone whose start is at or below it.
Knots are computed until the first knot past sample ``W - 1``, which closes
the last interval. The output starts at sample ``w`` with the fraction
``w - n_0`` into the interval of the first knot.

A job's depth products ``n^2``, ``n PITCH`` and ``n X_0`` are computed in
the two cycles after its depth is set, where ``X_0`` is the position of the
slice's channel 0. ``X_0`` is a constant multiple of the pitch, so ``n X_0``
is a constant multiply of ``n PITCH``. A job issues for at least eight
cycles, so the products of the next job are ready at its allocation.

1.2 Square-root engine
----------------------

The engine is a radix-2 restoring digit recurrence with one stage per root
bit, ``ceil(RADICAND_WIDTH / 2)`` stages in all. Stage ``k`` shifts two
radicand bits into its remainder and subtracts ``4 q + 1``. The remainder
never exceeds twice the partial root, so each stage is sized to ``k + 2``
remainder bits and only the last stages reach the full root width. The
final remainder, radicand minus the square of the root, is an output. The
engine accepts one radicand per cycle and has no stall. A tag of
``TAG_WIDTH`` bits travels with each radicand. Registers load only with a
valid input.

1.3 Readiness
-------------

A transfer of sample ``n``, channel ``c`` is started when its interval's low
knot is complete and one of these holds:

- its high knot is complete
- ``n`` is the first sample of the interval, which does not use the high
  knot
- channel ``c`` of the high knot has all its lines written

The last two rules let the output run while the knot after next is still
landing. At the first sample of an interval the slope is forced to zero,
so a slot that has not been written is never read into the result. A wake
sample inside an interval needs the high knot like any later sample.

1.4 Eight and sixteen lines
---------------------------

The parameter ``MAX_LINES`` (4, 8 or 16) sets the lines that the generator
holds, and with them one, two or three root engines, each a
``gmb_radicand`` and a ``gmb_sqrt_engine`` with its own issue walk. The line
mode and transmit type are taken at the wake. In a window of ``L`` lines each
engine in use walks its own channels (0 to 3 and 4 to 7 on two engines, 0 to
2, 3 to 5 and 6 to 7 on three), each channel with the transmit axis and then
lines 0 to ``L - 1``. In a diverging window the last engine then takes the
transmit roots of the next knot from ``gmb_source_radicand``. In the start
job it takes the root at depth 0, the cosine root of every line, whose
radicand ``(2^30 - sigma^2) 2^16`` the same pipeline forms, and 30 cycles
after the first cosine the transmit roots of the first knot. Each transmit
root becomes ``T_l = rv_l - rv_0 - 128 n`` in a store of knot slots and
lines, and each line root adds the ``T_l`` of its knot. The job lasts as
long as its longest engine, 36 to 68 cycles. A four-line window walks exactly
as before on engine 1.

An 8- or 16-line window uses four knot slots and a four-line window three.
Channels of a knot complete in any order once several engines write, so the
readiness rule of section 1.3 reads one written flag per channel. The knot
offsets and interpolation registers of lines ``4 g`` to ``4 g + 3`` run on
the clock of line group ``g`` (``i_group_clk``), and group 0 on the compute
clock. Engines 2 and 3 and the transmit radicand each sit behind a
``gmb_clock_gate`` that is enabled while the window taken at the last wake
uses them, outside the wake cycle, and while a root issued to them has not
come out, so a root of an abandoned window never leaves into a later one.

2 Ports
=======

The generator has the ports in the table below. Widths come from
``gmb_pkg``.

.. table:: gmb_offset_gen ports

   ======================== ===== ================ ============================================================
   Port                     Dir   Width            Description
   ======================== ===== ================ ============================================================
   ``i_clk``                in    1                compute clock of the slice
   ``i_rst_n``              in    1                synchronous reset, active low
   ``i_tick``               in    1                period tick, slot 0
   ``i_slot``               in    4                slot of the period, 0 to 8
   ``i_period``             in    16               period of the window, already ``p`` in the tick of ``p``
   ``i_wake``               in    1                wake pulse, first cycle of the compute clock
   ``i_wake_sample``        in    15               wake sample ``w``, taken at ``i_wake``
   ``i_window_id``          in    ``window_id_t``  identifier of the window, taken at ``i_wake``
   ``i_record``             in    ``record_t``     record, taken at ``i_wake``
   ``i_length``             in    15               window length ``W``, taken at ``i_wake``
   ``i_pitch``              in    12               element pitch, taken at ``i_wake``
   ``o_start_valid``        out   1                a start root is presented, channels 0 to 7 in order
   ``o_start_channel``      out   3                channel of the start root
   ``o_start_root``         out   24               ``s = isqrt(floor(Y(w) / 8))`` on the transmit axis
   ``o_start_remainder``    out   25               ``floor(Y(w) / 8) - s^2``
   ``o_start_fine``         out   3                ``Y(w) mod 8``
   ``o_off_valid``          out   1                a transfer is offered
   ``i_off_stop``           in    1                the transfer is held
   ``o_off_tag``            out   ``tag_t``        window, sample ``n``, last flag on ``W - 1``
   ``o_off_channel``        out   3                channel of the slice
   ``o_off_delta[l]``       out   4 x 22 signed    ``(O_l(n) + 2) >>> 2`` in 1/64 sample
   ======================== ===== ================ ============================================================

Parameters ``NUM_CHANNELS`` (64 or 128) and ``SLICE_INDEX`` fix the element
positions ``X = (2 g - N + 1) PITCH`` of channels ``g = 8 SLICE_INDEX + c``,
and ``MAX_LINES`` (default 4) the lines held, so that ``o_off_delta`` has
``MAX_LINES`` elements. ``i_tick``, ``i_slot`` and ``i_period`` feed only the
assertions. The ports of 8- and 16-line windows are listed below. All are
taken at ``i_wake``, and a build with ``MAX_LINES = 4`` reads none of them.

.. table:: gmb_offset_gen ports of 8- and 16-line windows

   ======================== ===== ================ ============================================================
   Port                     Dir   Width            Description
   ======================== ===== ================ ============================================================
   ``i_group_clk``          in    3                clocks of line groups 1 to 3
   ``i_line_mode``          in    2                ``LINE_MODE`` of the window
   ``i_diverging``          in    1                diverging transmit
   ``i_source_x``           in    32 signed        ``Xv``, bits 19:0 used
   ``i_source_z``           in    32 signed        ``Zv``, bits 19:0 used
   ``i_line_sine[16]``      in    16 x 16          sines of lines 0 to 15
   ======================== ===== ================ ============================================================

The engine has the ports in the next table.

.. table:: gmb_sqrt_engine ports

   ================ ===== ==================== ==================================================
   Port             Dir   Width                Description
   ================ ===== ==================== ==================================================
   ``i_clk``        in    1                    clock
   ``i_rst_n``      in    1                    synchronous reset, active low
   ``i_valid``      in    1                    a radicand is presented
   ``i_radicand``   in    ``RADICAND_WIDTH``   unsigned radicand (``floor(Y / 8)`` here)
   ``i_tag``        in    ``TAG_WIDTH``        passed through with the root
   ``o_valid``      out   1                    a root is presented
   ``o_root``       out   ``ROOT_WIDTH``       ``isqrt(i_radicand)``
   ``o_remainder``  out   ``ROOT_WIDTH + 1``   ``i_radicand - o_root^2``
   ``o_tag``        out   ``TAG_WIDTH``        tag of the radicand
   ================ ===== ==================== ==================================================

``RADICAND_WIDTH`` defaults to 50 and ``ROOT_WIDTH`` to
``ceil(RADICAND_WIDTH / 2)``. The generator uses 47 radicand bits, because
``Y`` stays below ``2^50`` for every sine, pitch and knot up to sample
16,639. The low three bits of ``Y`` ride with the tag.

3 Timing
========

3.1 Latency
-----------

The path of one root and of one transfer is given below in cycles.

.. table:: Latencies

   ========================================================= ========
   Step                                                      Cycles
   ========================================================= ========
   wake pulse to first start root issued                     5
   root issued to radicand at the engine                     5
   radicand to root (generator, 47 bits)                     24
   radicand to root (default, 50 bits)                       25
   wake pulse to start root of channel ``c``                 ``34 + c``
   root to knot slot                                         1
   issue of the start job (8 roots)                          8
   issue of one knot (40 roots)                              40
   transfer started to ``o_off_valid``                       5
   ========================================================= ========

Jobs are issued back to back while a knot slot is free, so the start job and
the first three knots of a window are computed together. The start-root
latency is checked by the unit test. From it the first knot is complete 81
cycles after the wake, channel ``c`` of the second knot 86 + 5 ``c``
cycles after it, against a deadline for sample ``w`` of 234 + ``c`` cycles.
The output offers one transfer per cycle. Its five stages move
independently, so bubbles close up behind a held transfer.

3.2 Deadline
------------

Sample ``n`` of channel ``c`` must be offered by slot ``c`` of period
``n + 268``. In steady state the tightest case is spacing 8, where knot
``k + 2`` is computed in the slot that the interval before knot ``k`` frees,
and must be ready one interval later, by the second sample of that interval.
At the wake the first two knots must be ready by sample ``w``. With the
consumer taking every transfer exactly at its deadline, the smallest time to
spare over all knots and channels is given below.

.. table:: Deadline margin

   ======================================== ============== ============================
   Case                                     Margin         Measured by
   ======================================== ============== ============================
   spacing 8 in every zone, W 1024          19 cycles      ``make test`` (offsets_deadline)
   nine wake samples, spacings 3 to 8       91 cycles      ``make test`` (offsets_depth)
   ======================================== ============== ============================

The margin counts the six cycles from a knot channel's write to its first
transfer. Without the first-sample rule of section 1.3 it would be nine
cycles shorter. The knot-read stage added one cycle to that path and one
transfer of buffering ahead of a held output, so with the consumer at its
deadline the knots are freed one transfer earlier and the margin is
unchanged.

Inside the delay generator the consumer is the join with the recursion,
which takes each transfer one cycle before the read scheduler's slot in
period ``n + 270``. The knot writes then come 17 cycles later and the
margin against the deadline above is 2 cycles, as measured by the delay
generator's unit test (Delay Generator, section Deadlines).

3.3 Synthesis
-------------

``make synth SYNTH_TOP=gmb_offset_gen SYNTH_LIST=rtl/gmb_bf64.f`` met the
clock at the slow corner with a worst slack of +368 ps, on a sine product of
the radicand stage Y2, in a run on an earlier tree that was not repeated on
the present sources (Timing at 360 MHz, section Units). The fraction that selects the partial products of
the slopes ``i2_low_r`` and ``i2_high_r`` drove a hundred gates, and its
slew took a fifth of the cycle. It is copied per line and the copies are
kept apart in synthesis, which took these endpoints of the unit alone from
+53 ps to +285 ps. In the small build the slopes then still came out at
-16.6 ps in one run, because synthesis recoded the fraction of each multiply
and the recoder took a third of the cycle ahead of the adder. Each slope
half is now the sum of the difference shifted by each fraction bit and gated
by it. The sine of the radicand's piece products is likewise held in one
copy per product. Neither path was among the five worst of either build in
the runs after these cuts (Timing at 360 MHz, section Failing paths). The position accumulator ``n X`` that missed
the clock by 60 ps in the large build is gone: each job multiplies its own
depth.

4 Arithmetic
============

4.1 Radicand
------------

``Y = 2^19 n^2 + 2^9 X^2 - n X sigma`` is formed in five stages. The depth
products ``n^2``, ``n PITCH`` and ``n X_0`` are taken once per job, and
``PITCH^2`` once per window. The issue stage loads ``n X_0`` with the job
and adds ``2 n PITCH`` whenever the channel advances, because ``X`` grows by
``2 PITCH`` from one channel to the next. The squared channel constant
``(2 g - N + 1)^2`` is selected in the same cycle, so Y1 starts from flops
and holds no channel select.

.. table:: Radicand stages

   ====== ================================================================================
   Stage  Operation
   ====== ================================================================================
   Y1     ``n X`` from the issue stage, ``X^2`` as two products on 12-bit halves of ``PITCH^2``
   Y2     ``n X sigma`` as three products of at most 13 x 16 bits on 12-bit pieces of ``n X``, ``X^2`` summed
   Y3     ``2^19 n^2 + 2^9 X^2`` (31-bit add) and the whole product (three-input 40-bit add)
   Y4     low 25 bits of ``Y`` with borrow
   Y5     high 25 bits of ``Y``, radicand ``Y[49:3]`` and ``Y[2:0]``
   ====== ================================================================================

The root ``m = isqrt(floor(Y / 8))`` gives ``r = (m + 1) >> 1``, taken as
``(m >> 1)`` plus the carry ``m[0]``. The negated transmit root is kept per
channel, so each line offset costs one add.

4.2 Interpolation
-----------------

The four lines run in parallel through five stages.

.. table:: Interpolation stages

   ====== ==========================================================================
   Stage  Operation
   ====== ==========================================================================
   K1     knot reads of ``O_k`` and ``O_k+1`` from the head and next slots
   I1     ``O_k+1 - O_k`` (zero at the first sample), ``O_k + 2``, fraction per line
   I2     ``(O_k+1 - O_k) f_low`` and ``(O_k+1 - O_k) f_high``, 25 x 5 bits each,
          with ``n - n_k = 16 f_high + f_low``, and the constant ``h / 2``
   I3     ``(16 P_high + P_low + h / 2) >>> log2 h``
   out    ``(O_k + 2 + step) >>> 2``, 22 bits
   ====== ==========================================================================

The slot after the head slot is kept in its own register, so the knot
read starts from flops.

Knot offsets are 24 bits and the delivered offset 22 bits with sign. Both
hold every value that a record with sines in -1 to 1 and 12-bit pitch can
give, so no saturation is needed.

5 Special cases
===============

A slice of a skipped window gets no wake and offers nothing. A wake
abandons any window in progress at once: the output and interpolation
stages are emptied, knot counts restart, and the roots still inside the
engine are retired by an epoch bit in their tag. A transfer offered in the
cycle of the wake is the old window's, and a consumer should not take it.
In specified operation no wake meets a running window, because the previous
window's last offset is taken by period ``W + 267``.

Reset empties every valid flag. The outputs are valid low from the first
edge of reset, and a wake in the first cycle after reset starts a window
normally.

Offsets are computed for all eight channels, dead or outside the aperture,
because the generator does not see the weights.

6 Assertions
============

The generator and the engine carry the concurrent assertions below. They
are checked from the first reset on, because the simulator starts from a
random state.

.. table:: Assertions

   ============================== ==================================================================
   Name                           Property
   ============================== ==================================================================
   ``a_remainder_bound``          the engine's final remainder (radicand minus ``m^2``) is at most ``2 m``
   ``a_offset_in_time``           the next transfer is offered by slot ``c`` of period ``n + 268``
   ``a_offset_order``             transfers run sample by sample from ``w``, channels 0 to 7
   ``a_stop_holds``               a held transfer stays offered and unchanged
   ``a_tick_in_slot_0``           the tick comes in slot 0
   ``a_start_roots_first``        every start root leaves the engine before the first knot root
   ``a_position_terms``           issued ``n X`` and squared constant belong to the issued channel
   ``a_first_knot_set``           the first knot is known when the first job is allocated
   ``a_knot_counts``              completed knots never exceed allocated ones
   ``a_filled_bound``             at most seven channels of a knot are counted as written
   ``a_head_not_written``         no root is written into the slot being read as low knot
   ``a_first_fraction``           the fraction stays inside the interval of the head knot
   ``a_record_zones``             the record obeys zone rules V5 to V7
   ``a_channel_done_once``        a channel of the knot being written completes once
   ``a_write_in_lines``           a knot write names a line of the window and a slot of its ring
   ``a_source_line``              a transmit root names a line of a diverging window
   ``a_radicand_range``           the transmit radicand lies in 0 to ``2^50 - 1``
   ``a_unused_engine_quiet``      an engine that the window does not use issues and returns nothing
   ``a_knot_done_with_channel``   a knot completes only with a channel that an engine finishes
   ============================== ==================================================================

7 Verification
==============

The unit test (``dv/unit/test_offsets.py``, run by ``make test``) compares
the design with a reference written from the Design Specification in
Python integers (``math.isqrt``, the knot rule and the interpolation
formula). The bench gives the wake at the tick of period ``w + 242`` and
starts two periods earlier. Every start root is checked for value, channel
order and its cycle. A pure-Python check also compares the reference with
the fixed-point model's line offsets. All cases below pass.

.. table:: Unit test cases

   ============================ =============== ==================================================================
   Case                         Build           Content
   ============================ =============== ==================================================================
   ``sqrt_edges``               50-bit engine   0, 1, squares and their neighbours, powers of two, ``2^50 - 1``,
                                                root and remainder
   ``sqrt_random``              50-bit engine   4,000 random radicands of random length with gaps
   ``sqrt_reset``               50-bit engine   reset in mid-stream, input in the first cycle after it
   ``offsets_deadline``         64 ch slice 7,  records taken exactly at their deadlines (margin above), three
                                128 ch slice 0  on the small build and the spacing-8 record on the large one
   ``offsets_directed``         64 ch slice 7   transmit axis 0 and +-45 degrees, empty zones, lines on axis,
                                                sparse far zones, eager with and without stops
   ``offsets_random``           64 ch slice 7   random records obeying V5 to V8, pitches 16 to 4,095, wake
                                                samples at 0, random and on the last sample
   ``offsets_depth``            64 ch slice 7   nine wake samples from 1 to 16,383, at knots and inside
                                                intervals of spacings 3 to 8, taken at their deadlines
   ``offsets_full_window``      128 ch slice 0  W 16,384, pitch 4,095, line sines at full scale
   ``offsets_skip_abort_reset`` 64 ch slice 7   skipped window, a new wake while offsets are taken and while
                                                the first roots are in the engine, reset mid-window, wake in
                                                the first cycle after reset
   ``offsets_wide_modes``       16 lines,       16- and 8-line windows, focused and diverging, eager with and
                                64 ch slice 7   without stops, woken at 0 and at depth, then a four-line window
   ``offsets_wide_deadline``    16 lines, 64 ch spacing 8 in every zone, 16 lines focused and diverging and 8
                                slice 7, 128 ch lines diverging, taken at their deadlines, woken at 0 and at depth
                                slice 0
   ``offsets_wide_abort_reset`` 16 lines,       a new wake while the first roots of a 16-line diverging window
                                64 ch slice 7   are in the engines and while its offsets are taken, a reset in
                                                mid-window, and the windows after each
   ============================ =============== ==================================================================

The cases of 16 lines run on ``dv/unit/tb_offset_gen.sv``, which gates the
clocks of groups 1 to 3 as the power controller does, so a four-line window
there runs with groups 1 to 3 stopped. Their records have lines within 45
degrees and 0.02 of the transmit axis and, when diverging, a source 2,048 to
16,000 sample depths behind the array within 45 degrees of the axis (rules D1
to D3 of the Design Specification). The reference computes each line's
cosine from its sine as the design does. Their deadline cases count a miss when a
transfer is not offered in its slot. The knot-write margin probe of the
four-line cases is not run on them. The pure-Python tests
``test_reference_transmit_term`` and ``test_delay_budget`` check the
reference's transmit term against double precision and the interpolation
bounds of rules D4 and D5 over a sweep of the exact geometry.

The delay generator instantiates the offset generator with four lines and
ties its inputs of 8- and 16-line windows to a four-line window, because
its own transfer to the read scheduler still carries four lines.

Line sines lie within 0.02 of the transmit sine in the directed and random
records, and the full-window record reaches the full sine range. The record
with 256-sample knots in every zone breaks V8 only, which the generator does
not rely on. Seeds are fixed.

Not run for this unit: a simulation of the synthesized netlist, a
four-state simulation and any formal proof. The test checks bit-exactness
only. The delay error against the geometry is left to the top-level delay
monitor.

8 Interpretations
=================

The points below were not fixed by the specification and are settled here.

- ``i_window_id`` is a port, because the transfer tag carries the window
  identifier.
- ``i_period`` and ``i_slot`` are read as the window control publishes
  them, so period ``p`` is already shown in the tick cycle of ``p``.
- A wake restarts the generator whatever it was doing.
- The start roots leave the generator as the engine delivers them, and the
  delay generator turns them into ``q`` and ``E``.
