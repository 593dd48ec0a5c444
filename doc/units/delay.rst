.. ============================================================================
.. delay.rst  Delay generator of a slice
.. ============================================================================

=====================
Delay Generator
=====================

1 Design
========

Each slice has one ``gmb_delay_gen`` on its compute clock. From the slice's
wake sample ``w`` to the last sample of the window it delivers one transfer
per channel and sample, in channel order, holding the integer delay and
phase of each line and the channel's aperture weight. The transmit-axis root
comes from the exact recursion of the Design Specification, section
Transmit-axis delay, started at ``w`` as in section Recursion start at depth.
The line offsets follow section Line offsets and the weight section Aperture
and weights. Each line carries its own delay

``D_l(n) = 32 n + q(n) + ((O_l(n) + 2) >>> 2)``

which equals ``D_tx`` on a line whose sine equals the transmit sine.

The unit contains five parts:

* ``gmb_tx_recursion`` keeps ``q``, the first difference ``dY`` of the
  radicand and the sum ``S = E + dY`` per channel and refines ``q`` by six
  binary steps.
* ``gmb_depth_start`` turns the transmit root of a channel at ``w``, as the
  square-root engine delivers it, into ``q(w)`` and ``E(w)``.
* ``gmb_aperture_weight`` keeps ``A_g = F |X_g|`` and the live bit per
  channel, tests the aperture, divides by a seven-step restoring divider and
  looks the weight up in ``gmb_window_table``.
* ``gmb_offset_gen`` holds the slice's ``gmb_sqrt_engine``. It computes the
  start roots and the knot roots and delivers ``(O_l(n) + 2) >>> 2`` for the
  four lines, one channel sample per transfer. It is described in its own
  unit document (Square-Root Engine and Line Offsets).
* ``gmb_delay_gen`` latches the window at the wake pulse, computes the
  per-channel setup, paces the samples, holds results in a 24-entry output
  queue (``gmb_sync_fifo``) and joins the queue with the offsets into a
  registered output stage with a skid register towards the read scheduler.

2 Wake and setup
================

The compute clock starts with the wake pulse ``i_wake``, which comes in the
tick cycle of period ``w + 242``. In that cycle the unit takes the window
identifier, ``i_wake_sample``, the transmit sine, F-number and shape of
``i_record``, ``i_length``, ``i_pitch`` and ``i_dead``. These hold from the
record deadline on. The unit reads no other window event. A slice of a
skipped window gets no wake and issues nothing.

In the eight cycles after the pulse the per-channel setup runs, one channel
per cycle through a three-stage pipeline. With ``K = 2 g - N + 1`` a constant
of the channel and ``|X| = |K| PITCH``, it writes the values of the table
below. The product ``|X| sine_tx`` is formed as two 19 x 8 products that are
added in the next stage, so no stage holds more than a short multiply or one
add.

.. table:: Per-channel setup

   ============ ========================================== ==================
   Register     Value                                      Width
   ============ ========================================== ==================
   ``dY``       ``2^19 (2 w + 1) - X sine_tx``             37 bits, signed
   ``A``        ``F |X|``                                  27 bits
   ``live``     ``not dead``                               1 bit
   ============ ========================================== ==================

2.1 Start at depth
------------------

The offset generator issues the transmit root of channels 0 to 7 at ``w``
before its first knot and returns, in channel order, the engine's root
``s = isqrt(floor(Y / 8))``, its remainder ``R = floor(Y / 8) - s^2`` and
``Y mod 8``. The depth start forms, in three stages,

``q = ((s >> 2) + 1) >> 1``

``E = 8 R + (Y mod 8) - 8 d^2 + 16 d s`` with ``d = {~s[2], s[1:0]}``

where ``16 d s`` is the sum of up to three shifted copies of ``s``. This is
the Design Specification's ``E = 8 (R + d (2 s - d)) + (Y mod 8)``. The
recursion reads the channel's ``dY`` in the cycle after the result arrives
and writes ``q`` and ``S = E + dY`` in the next. ``E`` lies in
``[0, 1024 q)``, which an assertion checks. The state is the one the
recursion would hold at ``w`` had it run from sample 0, because the
recursion is exact and ``q``, ``E`` and ``dY`` are functions of the sample
alone.

3 Sample pacing
===============

The recursion of a window starts at the first tick after the last start
state arrives and admits sample ``w`` at the next tick. A sample is admitted
only at a tick, and only when the queue has room for all eight of its
results counted with those still in flight. Channel ``c`` is then admitted in
slot ``c`` of that period and enters the pipelines one cycle later from a
register, so that the state multiplexers do not start at the slot counter of
the ingress front. A channel comes back every nine cycles, and its new state
is written eight cycles after entry. The results are pushed into the queue
eight cycles after entry.

The table below gives the start of a window in cycles after the wake pulse.
The start roots are checked at these cycles by the offsets unit test and
the first offers are measured by ``depth_margin``. The other rows follow
from the pipelines above.

.. table:: Start of a window

   ================================================= ==========================
   Step                                              Cycle
   ================================================= ==========================
   start roots leave the engine, channel ``c``       ``34 + c``
   last start state written                          45
   recursion started (tick)                          45
   sample ``w`` admitted (tick)                      54
   first offer of sample ``w``, ``w`` a knot         ``88 + c``
   first offer of sample ``w``, otherwise            ``93 + 5 c``
   deadline of sample ``w``, channel ``c``           ``252 + c``
   ================================================= ==========================

The first offers wait for the offsets, not for the recursion. A wake sample
that is a knot needs the whole first knot, and any other needs channel ``c``
of the second knot, whose roots leave the engine five cycles apart per
channel.

3.1 Join with the offsets
-------------------------

The queue and the offset generator both deliver sample by sample, channels
0 to 7, so their heads always belong to the same channel sample. The two
heads are taken together in a cycle in which both are valid and the skid
register is empty. The joined word holds the tag and channel from a counter
of taken transfers, which starts at ``w``, the weight, and the four line
delays ``D_tx + delta_l``, where ``delta_l`` is the sign-extended offset of
line ``l``. It goes to the output stage when that stage is empty or being
emptied and to the skid register otherwise, and the skid register moves to
the output stage first. The join thus depends on registers and the two heads
only, not on ``i_dly_stop``, which would otherwise run through the join into
every stage of the offset generator. The stop towards the offset generator
is the inverse of the join, and the join pops the queue. An assertion checks
that the offset transfer carries the window, sample, last flag and channel
of the counter.

3.2 Deadlines
-------------

The read scheduler accepts sample ``n`` of channel ``c`` only in slot ``c``
of period ``n + 270``. The table below lists the smallest margins measured
by the unit test. The first offer is counted from the cycle in which a
channel of sample ``w`` is first offered to its deadline slot, with a
consumer that takes every offer at once. The knot margin is the one defined
in the offsets unit document, counted against the offset generator's own
deadline (slot ``c`` of period ``n + 268``) with the latest consumer. The
recursion margin counts from two cycles after a result is pushed, the
earliest cycle in which it can be offered, to its slot in period ``n + 270``.

.. table:: Deadline margins

   ======================================== ========== ==============================================
   Case                                     Margin     Measured by
   ======================================== ========== ==============================================
   first offer of sample ``w``, spacing 256 131 cycles ``make test`` (``depth_margin``)
   knot channel, spacing 8 samples          2 cycles   ``make test`` (``latest_consumer``)
   recursion result                         7 cycles   ``make test`` (``latest_consumer``)
   ======================================== ========== ==============================================

The first-offer margin was measured at +-45 degrees with 256-sample knots
for wake samples 0, 1,000 and 16,383. Wake sample 0 gave 164 cycles for every
channel and the others ``159 - 4 c`` cycles for channel ``c``. The knot
spacing does not enter these figures, because the first two knots are
computed back to back whatever their distance.

The offsets reach the join through the same pipeline whatever the consumer
does, so a consumer that is 17 cycles later than the offset generator's
deadline moves the knot writes by the same amount. Its margin of 19 cycles
against a consumer at period ``n + 268`` therefore drops to 2 cycles here.
Under a longer stop the recursion and the offset generator wait and no
result is lost.

4 Transmit-axis recursion
=========================

The state of a channel at sample ``n`` is ``q(n)``, ``dY = Y(n + 1) -
Y(n)`` and ``S = E(n) + dY`` with ``E(n) = Y(n) - 128 (2 q - 1)^2``. The sum
``S`` is kept instead of ``E`` so that the entry stage reads it without an
add behind the channel multiplexer. A search for ``q(n + 1)`` starts at the
lowest step ``-31``, where

``E(-31) = S + 31744 q - 507904``

and tests one more step of ``2^k`` for ``k`` from 5 down to 0. With ``d``
the steps accepted so far above -31, the trial value is

``E - 2^(9 + k) (2 q - 63) - 2^(9 + k) (2 d + 2^k)``

and it is kept when it is not negative. Because ``d`` has no bit at ``k`` or
below, ``2 d + 2^k`` is a plain bit pattern, and an accepted step only sets
bit ``k`` of ``d``. No add therefore follows the decision, which keeps each
step to one subtraction of at most 40 bits behind a carry-save input and a
multiplexer. The first difference advances by ``2^20`` at entry, and the
new value travels down the pipeline. The ninth cycle of the loop writes
``q(n + 1) = (q - 31) + d`` and ``S(n + 1) = E(n + 1) + dY(n + 1)``.

.. table:: Recursion pipeline of one channel, entered in cycle ``t``

   ========= ==========================================================
   Cycle     Step
   ========= ==========================================================
   t - 1     admitted in slot ``c``, channel and sample registered
   t         state read, ``31744 q``, ``2 q - 63``, ``q - 31``, ``dY + 2^20``, ``D_tx(n) = 32 n + q``
   t + 1     ``E(-31)``
   t + 2     step ``k = 5``
   ...       steps ``k = 4`` to 1
   t + 7     step ``k = 0``
   t + 8     ``q(n + 1)`` and ``S(n + 1)`` written, result pushed into the queue
   ========= ==========================================================

For a tested step ``s`` the trial value is ``E(s) = Y(n + 1) - 128 (2 (q +
s) - 1)^2``, which is not negative exactly when ``1 - q(n + 1) <= q + s <=
q(n + 1)``. The upper edge is the true step, which the Design Specification
bounds to -23 to +32. Because ``q`` and ``q(n + 1)`` are at least 11, the
lower edge lies at -21 or below. A step below -15 is tested only after the
test at -15 has failed, and then ``q >= q(n + 1) + 16`` puts the lower edge
below -36. Every tested step therefore sees a predicate that changes only at
the true step, so the search is exact.

5 Aperture weights
==================

For sample ``n`` a channel is inside the aperture when it is live,
``A < 256 n`` and ``n >= FOUR_LINE_APERTURE_DEPTH`` (32). The depth floor
is a compare of ``n`` against a power of two and is formed beside the edge
compare in the same cycle, which leaves the latency of the weight
unchanged. A slice of a four-line bank wakes at sample 16 or later, and
its transfers carry weight 0 until sample 32. Only inside the aperture are the divider stages loaded, with the
remainder ``A`` and the divisor ``2 n``. Step ``k`` (6 down to 0) subtracts
``2 n 2^k`` when it fits and sets quotient bit ``k``. The quotient ``j`` is
below 128 because ``A < 128 (2 n)``. In cycle ``t + 8`` the window table
gives ``WINDOW[shape][j]``, and the weight is zero outside the aperture.
Every entry of the window table is at least 1, so a channel is issued exactly
when it is inside the aperture.

Data registers load only when their value is used: the window registers at
the wake, the setup and depth-start stages with their valid, the pipeline
stages with their valid, the divider only inside the aperture, and the
counters only when they change.

6 Ports
=======

The ports of ``gmb_delay_gen`` are listed below. ``NUM_CHANNELS`` is the
channel count of the build and ``SLICE_INDEX`` the slice.

.. table:: Ports of ``gmb_delay_gen``

   ==================== ===== ==================== ================================================
   Port                 Dir   Type                 Description
   ==================== ===== ==================== ================================================
   ``i_clk``            in    1                    compute clock of the slice
   ``i_rst_n``          in    1                    synchronous reset, active low
   ``i_tick``           in    1                    period tick, slot 0
   ``i_slot``           in    4                    slot 0 to 8
   ``i_period``         in    16                   window period index, valid in the tick cycle
   ``i_wake``           in    1                    wake pulse, first cycle of the compute clock
   ``i_wake_sample``    in    ``sample_index_t``   wake sample ``w``, read with ``i_wake``
   ``i_window_id``      in    ``window_id_t``      identifier of the window, read with ``i_wake``
   ``i_record``         in    ``record_t``         record of the window, read with ``i_wake``
   ``i_length``         in    ``sample_index_t``   window length ``W``, read with ``i_wake``
   ``i_pitch``          in    12                   element pitch of the bound bank, read with ``i_wake``
   ``i_dead[8]``        in    1 each               dead bits of the slice's channels, read with ``i_wake``
   ``o_dly_valid``      out   1                    a transfer is offered
   ``i_dly_stop``       in    1                    the read scheduler holds the transfer
   ``o_dly_tag``        out   ``tag_t``            window, sample ``n``, last
   ``o_dly_channel``    out   3                    channel 0 to 7, in order per sample
   ``o_dly_int[4]``     out   ``delay_int_t``      ``i_l = D_l >> 6`` of each line
   ``o_dly_phase[4]``   out   ``phase_t``          ``phi_l = D_l mod 64`` of each line
   ``o_dly_weight``     out   ``weight_t``         ``w``, zero outside the aperture
   ==================== ===== ==================== ================================================

7 Assertions
============

The concurrent assertions of the unit are listed below.

.. table:: Assertions

   ================================= ==========================================================
   Assertion                         Property
   ================================= ==========================================================
   ``a_residue_bracket``             every new ``E`` lies in ``[0, 1024 q)``, in the recursion
                                     and in the depth start
   ``a_remainder_bound``             a start root's remainder is at most twice the root
   ``a_root_floor``                  every new ``q`` is positive
   ``a_no_init_during_search``       no setup or start state is written while a search runs
   ``a_start_after_init``            a start state never meets a setup write
   ``a_channel_reentry``             a channel enters only after its state is written
   ``a_quotient_fits``               the divider starts below 128 times the divisor
   ``a_inside_above_floor``          a channel inside the aperture is at sample 32 or later
   ``a_inside_weight_nonzero``       a channel inside the aperture gets a nonzero weight
   ``a_results_aligned``             delay and weight leave their pipelines together
   ``a_queue_reserved``              reservations never exceed the queue depth
   ``a_queue_no_overflow``           no push into a full queue
   ``a_queue_within_reserve``        the queue never holds more than was reserved
   ``a_entry_in_channel_slot``       samples enter only in slots 0 to 7
   ``a_setup_before_start``          the setup is complete when the recursion starts
   ``a_start_roots_in_order``        start results arrive in channel order, after the setup
   ``a_drained_at_start``            queue and output stage are empty when the recursion starts
   ``a_drained_at_wake``             queue, output and skid are empty and idle at every wake
   ``a_skid_behind_output``          the skid register holds a word only behind a full output
   ``a_join_aligned``                a joined offset carries the tag and channel of the counter
   ``a_stable_while_stopped``        a stopped transfer is held unchanged
   ``a_delay_in_time``               the next transfer is offered by slot ``c`` of period ``n + 270``
   ================================= ==========================================================

The antecedent of ``a_stable_while_stopped`` includes the sampled
``i_rst_n``, as do the hold assertions of the output slice. The edge that
ends a one-cycle reset empties the output while ``i_rst_n`` is already
high, so an attempt started at that edge is not disabled.

8 Verification
==============

The unit test ``dv/unit/test_delay_recursion.py`` runs under ``make test``.
Its harness ``dv/unit/tb_delay_gen.sv`` drives delay generators in
lockstep and is built twice. The harness gives the wake pulse at the tick of
period ``w + 242`` of every window that is not skipped and runs the
generators on a compute clock through ``gmb_clock_gate``, enabled from the
wake pulse to the next window start and forced on in reset. It can open a
window at a later period index so that the idle periods before a deep wake
are not simulated. The first build holds 24 generators, one per slice of
both builds, so that every element position of ``N = 64`` and ``N = 128``
is checked. The second build holds slices 0 and 15 of the large build, whose
positions are the largest of either sign. Every transfer is compared on all
four lines and the weight. The expected values are computed from the Design
Specification in Python integers: ``q`` and the knot roots ``r`` by
``math.isqrt`` (each ``r`` also checked against its bracket), the knots by
the zone rule, the interpolation and ``D_l`` by their formulas, and the
weight with the window evaluated in Python. In ``depth_start`` the roots
``q(n)`` come instead from the reference model's recursion run from sample
0 up to the end of the window. Pure-Python tests compare the reference
with the fixed-point model's line delays and weights. The cases are listed
below.

.. table:: Unit test cases

   ========================== ============ ==========================================================
   Case                       Build        Content
   ========================== ============ ==========================================================
   ``all_slices_steering``    24 slices    three windows of 256 samples at transmit sines 0, 23170
                                           and -23170, line sines within 0.02, pitches 64, 4095 and
                                           16, aperture edge on whole samples, random dead masks
   ``aperture_floor``         24 slices    three windows of 256 samples at F 8 and pitches 120 and
                                           16, whose channels next to the centre meet ``A < 256 n``
                                           from sample 4 or 1, random dead masks, one woken at
                                           sample 5, weights zero below sample 32
   ``depth_start``            24 slices    fifteen windows woken at samples 0 to 16,383 at sines 0,
                                           +-16384 and +-23170, pitches 1,000 to 4,095, zone tables
                                           obeying V5 to V8, up to 40 samples from the wake sample
   ``depth_margin``           24 slices    six windows woken at samples 0, 1,000 and 16,383 at
                                           +-23170 with 256-sample knots in every zone, first-offer
                                           margins measured (section 3.2)
   ``steer_45_full_window``   slices 0, 15 ``W = 16384``, sine 23170, lines within 0.02 of it, pitch
                                           4095, F 8, Hann, zone spacings 3, 5, 7, 8
   ``line_sweep``             slices 0, 15 ten windows of 512 to 768 samples, transmit sines 0,
                                           +-23170 and others, line sines within 0.02 (one record
                                           with all lines on the axis), directed and random zone
                                           tables obeying V5 to V8, pitches 16 to 4095, all shapes,
                                           F 8 to 255, random dead masks, two windows with the
                                           aperture edge ``A = 256 n`` on whole samples
   ``random_stop``            slices 0, 15 stop asserted at random, 40 percent of cycles, in a window
                                           from sample 0 and one woken at sample 9,000
   ``latest_consumer``        slices 0, 15 each transfer taken only in slot ``c`` of period ``n + 270``,
                                           with the densest knots, margins measured (section 3.2)
   ``skip_and_reset``         slices 0, 15 skipped window, reset in mid-window with outputs pending,
                                           reset while the start roots of wake sample 5,000 are in
                                           the engine followed by a window woken at 4,999, and a
                                           window opened in the first cycle after reset
   ========================== ============ ==========================================================

Every transfer is checked for value, tag, channel and order, from the wake
sample on. Nothing may appear before the wake or after the last sample, and
no transfer may miss its deadline slot. The offset heads of all instances
must also agree. Both margins of section 3.2 must be positive in every
window taken without random stops, and every channel of the wake sample must
be offered before its deadline. Negating every sine of a record mirrors the
element positions, so the full-length window at +23170 also covers -23170 in
value. Windows at -23170 run at up to 768 samples from sample 0. Seeds are
fixed.

The periods of a window before the wake, and the whole of a skipped window,
are run without a check in every cycle. The harness keeps sticky flags of any
output, any offset, any output before the wake and any disagreement between
instances, which the test reads at the end of such a stretch and in every
checked cycle.

Both builds of the harness are compiled at ``-O0``, set through the
simulator's makefile for these builds only, and only the harness ports are
made visible to the testbench. At the default optimization the 24
generators take several minutes to compile. Run alone with the pytest
command of ``make test``, the file took 174 seconds with both builds
already compiled, ``depth_start`` 45 seconds of it, most of which is the
model's recursion over 320 element positions and sines.

Not run for this unit: records that break V9 or V10 other than the
full-length window, a simulation of the synthesized netlist and any formal
proof.
The delay error against the geometry is left to the top-level delay monitor.
The slices other than 0 and 15 of the large build, and every slice of the
small build, see windows of 256 samples from sample 0 and the deep starts of
``depth_start``, so their other zones, random stops and resets are exercised
on slices 0 and 15 alone. ``aperture_floor`` runs on the 24-slice build
only, because at ``PITCH >= 16`` and F-number 0.5 or more no channel of
slices 0 and 15 enters the aperture before sample 57.

9 Synthesis
===========

``make synth SYNTH_TOP=gmb_delay_gen SYNTH_LIST=rtl/gmb_bf64.f`` takes the
unit alone with its default parameters, which are those of slice 0 of the
large build, at the slow corner with ports at 30 % of the period. The worst
endpoint is the sum of the transmit-axis recursion (``step_difference_r`` to
``sum_r``) at +138 ps. The slope products of the offset generator's
interpolation (``i2_low_r``) were the worst endpoint at +94 ps, a 29-bit
ripple add behind the partial products, before they were formed as gated
sums of the shifted difference (Offset Generator, section Synthesis).
The aperture product ``F |X|`` of the setup was the worst endpoint of the
run before, at +85 ps, and is now formed as two nibble products. Before the skid register the stop input failed
by 46 ps into the knot-read stage of the offset generator, and before the
knot depth products were multiplied per knot, the position accumulator of
the offset generator failed by 60 ps in ``make synth`` of the large build.
These figures were measured on an earlier tree and not again on the present
sources (Timing at 360 MHz, section Builds).

10 Interface readings
=====================

The following readings were taken where the interfaces leave a choice.

* ``i_period`` must already hold the new period index in the tick cycle, as
  the window control publishes it. It feeds only the deadline assertion.
* The record, length, pitch, dead bits and window identifier must be valid
  in the cycle of ``i_wake``, which they are from the deadline on.
* The queue, output stage and skid register must be empty at the next
  wake. This holds when the read scheduler accepts each transfer by its
  deadline, which its schedule guarantees, and an assertion checks it.
* A wake in the middle of a running window is not specified operation.
  The offset generator then abandons its window while the queue keeps its
  results, and ``a_drained_at_wake`` fails.
