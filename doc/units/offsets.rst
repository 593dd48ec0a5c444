.. ============================================================================
.. offsets.rst  Square-root engine and line-offset generator
.. ============================================================================

=========================================
Square-Root Engine and Line Offsets
=========================================

1 Design
========

Each slice's delay generator holds one ``gmb_offset_gen``, which holds the
slice's only ``gmb_sqrt_engine``. When the window's record arrives, the
generator computes the line offsets ``O_l`` of its eight channels exactly at
the depth knots of the record's four zones. Between knots it interpolates
them and delivers ``(O_l(n) + 2) >>> 2`` in 1/64 sample for the four lines,
one channel sample per transfer, in the order of the delay requests (sample
``n``, channels 0 to 7). The arithmetic is that of the Design Specification,
sections Scaled radicand and Line offsets, and is bit-exact to it.

A knot costs 40 roots, one per channel and direction (the transmit axis,
then lines 0 to 3). The roots of one channel leave the engine back to back,
so the transmit root is held and each line root becomes
``O_l = r(n_k, sigma_l) - r(n_k, sine_tx)`` as it arrives. The knot offsets
live in a ring of three knot slots of 8 x 4 offsets of 24 bits. The output
reads the two slots that bound the current interval, and the third slot
fills with the knot after next. A slot is freed when the last channel of
its interval's last sample has been read.

The knot schedule starts at sample 0. The next knot is the current one plus
the spacing of the zone that contains the current one, where zone ``j`` is
the last zone whose start is at or below it. Knots are computed until the
first knot past sample ``W - 1``, which closes the last interval.

1.1 Square-root engine
----------------------

The engine is a radix-2 restoring digit recurrence with one stage per root
bit, ``ceil(RADICAND_WIDTH / 2)`` stages in all. Stage ``k`` shifts two
radicand bits into its remainder and subtracts ``4 q + 1``. The remainder
never exceeds twice the partial root, so each stage is sized to ``k + 2``
remainder bits and only the last stages reach the full root width. The
engine accepts one radicand per cycle and has no stall. A tag of
``TAG_WIDTH`` bits travels with each radicand. Registers load only with a
valid input.

1.2 Readiness
-------------

A transfer of sample ``n``, channel ``c`` is started when its interval's low
knot is complete and one of these holds:

- its high knot is complete
- ``n`` is the first sample of the interval, which does not use the high
  knot
- channel ``c`` of the high knot has all four lines written

The last two rules let the output run while the knot after next is still
landing. At the first sample of an interval the slope is forced to zero,
so a slot that has not been written is never read into the result.

2 Ports
=======

The generator has the ports in the table below. Widths come from
``gmb_pkg``. The window inputs are those that the window control publishes.

.. table:: gmb_offset_gen ports

   ==================== ===== ================ ============================================================
   Port                 Dir   Width            Description
   ==================== ===== ================ ============================================================
   ``i_clk``            in    1                core clock
   ``i_rst_n``          in    1                synchronous reset, active low
   ``i_tick``           in    1                period tick, slot 0
   ``i_slot``           in    4                slot of the period, 0 to 8
   ``i_window_start``   in    1                tick of period 0 of a window
   ``i_window_id``      in    ``window_id_t``  identifier of the newest window, taken with the record
   ``i_period``         in    16               period of the window, already ``p`` in the tick of ``p``
   ``i_record``         in    ``record_t``     record, taken at ``i_record_valid``
   ``i_record_valid``   in    1                one-cycle pulse after the record deadline
   ``i_skip``           in    1                the window is skipped, taken at ``i_record_valid``
   ``i_length``         in    15               window length ``W``, taken at ``i_record_valid``
   ``i_pitch``          in    12               element pitch, taken at ``i_record_valid``
   ``o_off_valid``      out   1                a transfer is offered
   ``i_off_stop``       in    1                the transfer is held
   ``o_off_tag``        out   ``tag_t``        window, sample ``n``, last flag on ``W - 1``
   ``o_off_channel``    out   3                channel of the slice
   ``o_off_delta[l]``   out   4 x 22 signed    ``(O_l(n) + 2) >>> 2`` in 1/64 sample
   ==================== ===== ================ ============================================================

Parameters ``NUM_CHANNELS`` (64 or 128) and ``SLICE_INDEX`` fix the element
positions ``X = (2 g - N + 1) PITCH`` of channels ``g = 8 SLICE_INDEX + c``.
``i_tick`` and ``i_period`` feed only the assertions.

The engine has the ports in the next table.

.. table:: gmb_sqrt_engine ports

   ================ ===== ==================== ==================================================
   Port             Dir   Width                Description
   ================ ===== ==================== ==================================================
   ``i_clk``        in    1                    core clock
   ``i_rst_n``      in    1                    synchronous reset, active low
   ``i_valid``      in    1                    a radicand is presented
   ``i_radicand``   in    ``RADICAND_WIDTH``   unsigned radicand (``floor(Y / 8)`` here)
   ``i_tag``        in    ``TAG_WIDTH``        passed through with the root
   ``o_valid``      out   1                    a root is presented
   ``o_root``       out   ``ROOT_WIDTH``       ``isqrt(i_radicand)``
   ``o_tag``        out   ``TAG_WIDTH``        tag of the radicand
   ================ ===== ==================== ==================================================

``RADICAND_WIDTH`` defaults to 50 and ``ROOT_WIDTH`` to
``ceil(RADICAND_WIDTH / 2)``. The generator uses 47 radicand bits, because
``Y`` stays below ``2^50`` for every sine, pitch and knot up to sample
16,639.

3 Timing
========

3.1 Latency
-----------

The path of one root and of one transfer is given below in cycles.

.. table:: Latencies

   ========================================================= ========
   Step                                                      Cycles
   ========================================================= ========
   record pulse to first root issued                         3
   root issued to radicand at the engine                     5
   radicand to root (generator, 47 bits)                     24
   radicand to root (default, 50 bits)                       25
   root to knot slot                                         1
   issue of one knot (40 roots)                              40
   transfer started to ``o_off_valid``                       5
   ========================================================= ========

Knots are issued back to back while a slot is free, so the first three
knots of a window are computed together. Knot 0 is complete 72 cycles after
the record pulse (3 + 39 + 30), and sample 0 is offered 5 cycles later,
against a deadline 251 cycles after the pulse.
The output offers one transfer per cycle. Its five stages move
independently, so bubbles close up behind a held transfer.

3.2 Deadline
------------

Sample ``n`` of channel ``c`` must be offered by slot ``c`` of period
``n + 268``. The tightest case is spacing 8, where knot ``k + 2`` is
computed in the slot that the interval before knot ``k`` frees, and must
be ready one interval later, by the second sample of that interval. With
the consumer taking every transfer exactly at its deadline, the smallest
time to spare over all knots and channels is given below.

.. table:: Deadline margin

   ================================ ============== ============================
   Case                             Margin         Measured by
   ================================ ============== ============================
   spacing 8 in every zone, W 1024  19 cycles      ``make test`` (offsets_deadline)
   ================================ ============== ============================

The margin counts the six cycles from a knot channel's write to its first
transfer. Without the first-sample rule of section 1.2 it would be nine
cycles shorter. The knot-read stage added one cycle to that path and one
transfer of buffering ahead of a held output, so with the consumer at its
deadline the knots are freed one transfer earlier and the margin is
unchanged.

Inside the delay generator the consumer is the join with the recursion,
which takes each transfer one cycle before the read scheduler's slot in
period ``n + 270``. The knot writes then come 17 cycles later and the
margin against the deadline above is 2 cycles, as measured by the delay
generator's unit test (Delay Generator, section Deadlines).

4 Arithmetic
============

4.1 Radicand
------------

``Y = 2^19 n^2 + 2^9 X^2 - n X sigma`` is formed in five stages. The depth
products ``n^2`` and ``n PITCH`` are taken once per knot, and ``PITCH^2``
and the position ``X_0`` of the slice's channel 0 once per record.

The product ``n X`` is not multiplied. An accumulator holds ``n X_0`` for
the next knot to be allocated and advances by ``h X_0`` at each allocation.
The issue stage loads it with the knot and adds ``2 n PITCH`` whenever the
channel advances, because ``X`` grows by ``2 PITCH`` from one channel to the
next. The squared channel constant ``(2 g - N + 1)^2`` is selected in the
same cycle, so Y1 starts from flops and holds no channel select.

.. table:: Radicand stages

   ====== ================================================================================
   Stage  Operation
   ====== ================================================================================
   Y1     ``n X`` from the issue stage, ``X^2`` as two products on 12-bit halves of ``PITCH^2``
   Y2     ``n X sigma`` as three products of at most 13 x 16 bits on 12-bit pieces of ``n X``, ``X^2`` summed
   Y3     ``2^19 n^2 + 2^9 X^2`` (31-bit add) and the whole product (three-input 40-bit add)
   Y4     low 25 bits of ``Y`` with borrow
   Y5     high 25 bits of ``Y``, radicand ``Y[49:3]``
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
   I1     ``O_k+1 - O_k`` (zero at the first sample), ``O_k + 2``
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

A skipped window (``i_skip`` at the record pulse) offers nothing. A window
start or a new record pulse abandons the current window at once: the
output and interpolation stages are emptied, knot counts restart, and the
roots still inside the engine are retired by an epoch bit in their tag.
A transfer offered in the cycle of the window start or record pulse is
the old window's, and a consumer should not take it. In specified
operation neither event meets a running window, because the previous
window's last offset is taken by period ``W + 267``.

Reset empties every valid flag. The outputs are valid low from the first
edge of reset, and a record pulse in the first cycle after reset starts a
window normally.

Offsets are computed for all eight channels, dead or outside the aperture,
because the generator does not see the weights.

6 Assertions
============

The generator and the engine carry the concurrent assertions below. They
are checked from the first reset on, because the simulator starts from a
random state.

.. table:: Assertions

   ======================== ==================================================================
   Name                     Property
   ======================== ==================================================================
   ``a_remainder_bound``    the engine's final remainder (radicand minus ``m^2``) is at most ``2 m``
   ``a_offset_in_time``     the next transfer is offered by slot ``c`` of period ``n + 268``
   ``a_offset_order``       transfers run sample by sample, channels 0 to 7
   ``a_stop_holds``         a held transfer stays offered and unchanged
   ``a_tick_in_slot_0``     the tick comes in slot 0
   ``a_position_terms``     issued ``n X`` and squared constant belong to the issued channel
   ``a_knot_counts``        completed knots never exceed allocated ones
   ``a_head_not_written``   no root is written into the slot being read as low knot
   ``a_record_zones``       the record obeys zone rules V5 to V7
   ======================== ==================================================================

7 Verification
==============

The unit test (``dv/unit/test_offsets.py``, run by ``make test``) compares
the design with a reference written from the Design Specification in
Python integers (``math.isqrt``, the knot rule and the interpolation
formula). A pure-Python check also compares that reference with the
fixed-point model's line offsets. All cases below pass.

.. table:: Unit test cases

   ============================ =============== ==================================================================
   Case                         Build           Content
   ============================ =============== ==================================================================
   ``sqrt_edges``               50-bit engine   0, 1, squares and their neighbours, powers of two, ``2^50 - 1``
   ``sqrt_random``              50-bit engine   4,000 random radicands of random length with gaps
   ``sqrt_reset``               50-bit engine   reset in mid-stream, input in the first cycle after it
   ``offsets_deadline``         64 ch slice 7,  records taken exactly at their deadlines (margin above), three
                                128 ch slice 0  on the small build and the spacing-8 record on the large one
   ``offsets_directed``         64 ch slice 7   transmit axis 0 and +-45 degrees, empty zones, lines on axis,
                                                sparse far zones, eager with and without stops
   ``offsets_random``           64 ch slice 7   random records obeying V5 to V8, pitches 16 to 4,095
   ``offsets_full_window``      128 ch slice 0  W 16,384, pitch 4,095, line sines at full scale
   ``offsets_skip_abort_reset`` 64 ch slice 7   skipped window, new window start and new record mid-window,
                                                reset mid-window, record in the first cycle after reset
   ============================ =============== ==================================================================

Line sines lie within 0.02 of the transmit sine in the directed and random
records, and the full-window record reaches the full sine range. Seeds are
fixed.

Not run for this unit: a simulation of the synthesized netlist, a
four-state simulation and any formal proof. The test checks bit-exactness
only. The delay error against the geometry is left to the top-level delay
monitor.

8 Interpretations
=================

The points below were not fixed by the specification and are settled here.

- ``i_window_id`` was added to the port set, because the transfer tag
  carries the window identifier.
- ``i_period`` and ``i_slot`` are read as the window control publishes
  them, so period ``p`` is already shown in the tick cycle of ``p``.
- A record pulse restarts the generator even without a window start.
- The generator starts at sample 0. A slice that wakes at a later sample,
  once the power controller exists, would need a start knot, which the
  ports do not carry yet.
