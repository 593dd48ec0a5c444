.. ============================================================================
.. buffer.rst  Sample buffer and read scheduler
.. ============================================================================

=====================================
Sample Buffer and Read Scheduler
=====================================

1 Design
========

Each slice has one ``gmb_sample_buffer``. It holds the three banks (one
``gmb_ram_1rw`` of 176 x 112 bits each), the write pointer, the eight
window registers, the engine issue stage and one ``gmb_read_scheduler``.
The scheduler takes one delay request per channel and sample, finds the
window base, decides between hold, advance and fill, checks the window,
issues the bank reads in the channel's slot and feeds the engine issue
stage through its issue backlog. The write pointer runs on the slice's
recording clock, and the scheduler, the window registers and the issue
stage run on its compute clock, which starts at the slice's wake. Storage, windows, reads and
faults follow the Design Specification, section Sample buffer.
The scheduler is split into ``gmb_read_base`` (window base and tap
positions, cycles ``T`` to ``T + 3`` below), ``gmb_read_address`` (window
action, read checks, bank addresses and window load) and ``gmb_read_issue``
(request fields, issue metadata and the issue backlog).

Every request follows the same schedule, counted from the accept cycle
``T`` (slot ``c`` of period ``n + 270``):

.. table:: Read schedule of channel ``c``, sample ``n``

   ======== ========================================================================
   Cycle    Step
   ======== ========================================================================
   T        request accepted, tag, phases and weight kept per channel
   T + 1    first tap positions ``i_l - 1 + c``
   T + 2    pairwise minimum
   T + 3    base ``b = floor((i_min - 1 + c) / 8)``
   T + 4    tap offsets, range check, hold, advance or fill, base register updated,
            ``R + c``
   T + 5    written, resume and overwritten checks, ``x = b + 66 = 64 h + l``,
            ``h + l``
   T + 6    ``(h + l) / 3`` by a constant product, bank, ``(h + l) / 3 - h + 132``
   T + 7    row, modulo 22 by four conditional subtractions
   T + 8    bank enables and addresses registered, issue metadata stored per channel
   T + 9    bank reads (slot ``c`` of period ``n + 271``)
   T + 10   read data into the channel's window register
   T + 17   issue stage loaded
   T + 18   ``o_eng_valid`` (slot ``c`` of period ``n + 272``)
   ======== ========================================================================

Because one request enters per slot, each stage serves every channel in
turn and holds one request. The per-channel state is the window base and
its valid flag, the request fields and the issue metadata.

2 Storage and reads
===================

2.1 Writes
----------

Channel ``7 - p mod 8`` completes word ``p / 8`` in period ``p``, so one
bank counter and one row counter serve the whole slice. They restart at
``i_window_start`` and step after every eighth period. The lane's word is
written in slot 8 at row ``22 c + row``. Nothing is written for a dead
channel. At ``i_resume`` the pointer splits word ``R >> 3`` in three
registered steps, the same three as a read address (section 2.2), and
holds phase ``R mod 8`` and that bank and row from slot 3, before the
write slot.

2.2 Read addresses
------------------

The bank and row of base word ``b`` are split from ``b`` for every read, as
in the Design Specification, section Storage. With ``x = b + 66 = 64 h + l``
the bank is ``(h + l) mod 3`` and the row ``((h + l) / 3 - h) mod 22``.
Every base that a 16-bit delay gives has ``x < 2^14``, so ``h <= 129``,
``h + l <= 192`` and the three stages work on 8-bit values. The quotient
``(h + l) / 3`` is ``((h + l) * 171) >> 9``, exact below 256. The split
registers load only for a read. The three steps are the functions
``word_digits``, ``word_place`` and ``wrap_row`` of ``gmb_pkg``, which the
write pointer also uses at a resume. A fill reads the three banks at the rows of words ``b``, ``b + 1``
and ``b + 2``, except the bank of word ``-1``, which is never fetched and
enters the window as zero. An advance reads only the bank of the new top
word ``b + 2``. Holds and zero-weight requests read nothing.

The action of a weighted request follows this rule:

.. table:: Window action

   ============================================ ===========
   Condition                                    Action
   ============================================ ===========
   window valid and ``b`` equal to the base     hold
   window valid and ``b`` one above the base    advance
   otherwise (first weight, jump, refill)       fill
   ============================================ ===========

The window valid flags clear at ``i_wake``, so every channel starts the
window empty and fills at its first nonzero weight. A base that moves back
or jumps by more than one word (outside the validated range) is handled by
a fill, which reads correct data but costs three accesses.

2.3 Faults
----------

A weighted request is faulted when a tap offset lies outside 0 to 20, when
the newest word read ends after sample ``n + 270``, when the oldest word
read is more than 65 words older than the channel's newest written word, or
when the oldest word read lies before the slice's resume point.
A fault is reported on ``o_eng_fault`` of that transfer and by one
``o_fault_event`` pulse. The transfer still takes place. ``o_eng_fault`` is
reset and is low whenever ``o_eng_valid`` is low.

A request that arrives after its accept slot is accepted at once, reads
nothing, clears the channel's window valid flag and is a fault when its
weight is nonzero. A transfer that could not be presented in its slot
because the engines held the stage (``i_eng_stop``) waits in the issue
backlog, leaves later and is a fault when its weight is nonzero. A
transfer that finds the backlog full is lost and raises one
``o_fault_event`` pulse of its own. It still leaves later, with weight zero
and ``o_eng_fault`` set (section 3). The data of all three is not
specified.

The written and overwritten checks are computed from the request's sample
and the base, with the fixed schedule of the write pointer, which runs on
the recording clock from ``i_window_start`` whether or not the compute
clock runs. They are therefore exact for a scheduler that wakes in mid-window.

A slice that pauses its recording writes no word of channel ``c`` with
``8 k - c < R`` after the pause, so such a word in the bank is either from
before the pause or from an earlier window. The scheduler takes ``R`` from
``i_resume_sample`` in the cycle of ``i_wake`` and keeps it until the next
wake, so a request uses the resume point of its own window. Word ``k`` of
channel ``c`` starts at sample ``8 k - c``, and the oldest word read (the
base at a fill, word 0 for a base of word ``-1``, the new top word at an
advance) is faulted when ``8 k < R + c``. The sum ``R + c`` is registered at
``T + 4``, so the compare at ``T + 5`` is no longer than the overwritten
check beside it, and no divider is needed. ``R = 0`` turns the check off.

With ``R = w - 264``, as the power controller forms it, a word before ``R``
that a request at or after sample ``w`` reads is also more than 65 words old,
because both limits fall at ``8 k - c = w - 265`` for sample ``w`` and the
overwritten limit rises with ``n``. The resume check therefore changes the
outcome only when the resume point lies above ``w - 264``, which happens
only if the resume point and the wake sample of one window disagree.

2.4 Group windows
-----------------

An 8- or 16-line bank keeps one window per channel and line group
(``gmb_group_windows``) and follows the Design Specification, section Group
windows of the sample buffer. The scheduler sets ``G`` from ``i_line_mode``
at the wake. With ``G > 1`` the four-line window action of
``gmb_read_address`` is idle, and the group windows take the bases of one
``gmb_read_base`` per group, on the group's clock. A request then follows
the schedule of section 1, with the stages below in place of ``T + 4`` to
``T + 10``.

.. table:: Group-window schedule of channel ``c``, sample ``n``

   ======== ========================================================================
   Cycle    Step
   ======== ========================================================================
   T + 4    steps 1 to 3 for every group, tap offsets and range check, turn group
            ``(n + 271) mod G``, first word ``s`` taken from the lowest missing word
   T + 5    written, overwritten and resume checks of words ``s`` to ``s + 2``,
            distances of the other windows' lowest missing words from ``s``
   T + 6    read count ``m``, step 5, held counts and faults, bank of ``s``
   T + 7    row of ``s``, bank of every position written
   T + 8    bank enables and addresses, issue metadata stored per channel
   T + 9    bank reads of the turn group (slot ``c`` of period ``n + 271``)
   T + 10   advance or refill and read words into the group windows
   ======== ========================================================================

Every window keeps its lowest missing word ``b + h`` beside the base and the
held count, so the first word of step 4 is chosen without an adder in the
cycle of the base compare. The words of one read lie in three banks and
the read uses the row split of section 2.2 for ``s``. A word that several
windows take is read once. Positions 0 to 2 of every group window go to the
engines with the transfer. The base stages, windows and engine operands of
group ``g > 0`` run on ``i_group_clk[g]``, and the shared stages and the
windows of group 0 on the clock of group 1, so in a four-line bank none of
these registers takes an edge (K87).

3 Issue stage
=============

The issue stage presents one channel per slot, weight zero included, so the
accumulator sees every channel of every sample the slice owns. For a
zero-weight transfer only the tag, channel, weight and fault are loaded,
and the window, tap offsets and phases keep their previous values so that
the engine operands do not toggle.

The scheduler offers the due channel in the cycle before its slot. When the
stage holds a transfer under ``i_eng_stop`` (``i_issue_stop`` of the
scheduler), or the backlog is not empty, the due metadata enters the issue
backlog of eight entries and leaves, in order, as soon as the stage is free.
The backlog drains by one entry per period (the cycle before slot 8 has no
issue), so it absorbs a stop of nine cycles. In specified operation no stop
reaches the buffer (Design Specification, section Internal interfaces).

A due transfer that finds the backlog full is lost. Its data is dropped,
and its tag and channel open a run of lost transfers, kept as the oldest
not yet handed on and the newest. Every later due transfer joins the run
until the run has left, so the run stays behind the backlog in the issue
order. Once the backlog is empty, the run leaves at one transfer per cycle
with weight zero and the fault flag set. A lost transfer carries the last
flag when its sample is the newest lost one and that one carried it. The
slice accumulator therefore receives channels 0 to 7 of every sample, and
the last handover of the window comes however long the stop was. The
scheduler keeps one run, because a slice holds at most one window open.
The ``i_abandon`` pulse, which the power controller raises in the cycle
before the next window's ``wake_valid`` while the slice still holds a
window, clears the backlog, the run and the pending fault event, and the
buffer clears its issue stage. At that point nothing of any other window is
in the scheduler, because the next window's first request is accepted
after its wake.

Each due transfer raises at most one ``o_fault_event`` pulse, in the cycle
after it is due: when it is lost, when it enters the backlog with a nonzero
weight, or when it carries a window fault. A transfer that enters the
backlog always leaves after its slot, so counting it on entry gives the
count of late weighted transfers, and the pulse falls while the window
records. The registers count the pulses in ``CNT_WIN_FAULT``, and the window
control turns them into ``STICKY_ERR[0]``, ``FAULT`` and ``WINDOW_FAULT`` of
the recording window, as for any window fault. The number of transfers that
leave with ``o_eng_fault`` set equals the number of pulses.

4 Ports
=======

The buffer has the ports listed below. ``tag_t``, ``window_t`` and the other
types are those of ``gmb_pkg``. The parameter ``MAX_LINES`` gives the lines
built (``L``, 4, 8 or 16), and the widths are given for ``L = 4``. A
four-line buffer takes the group clocks, the line mode and the fill flag
but does not use them.

.. table:: ``gmb_sample_buffer`` ports

   ========================= ===== ========= ======================================================
   Port                      Dir   Width     Description
   ========================= ===== ========= ======================================================
   ``i_clk``                 in    1         core clock, the memory clocks are gated from it
   ``i_record_clk``          in    1         recording clock of the slice, write pointer
   ``i_compute_clk``         in    1         compute clock of the slice, scheduler and windows
   ``i_group_clk[g]``        in    3         clocks of groups 1 to 3
   ``i_rst_n``               in    1         synchronous reset, active low
   ``i_line_mode``           in    2         ``LINE_MODE`` of the window's bank, read at the wake
   ``i_tick``                in    1         period tick
   ``i_slot``                in    4         slot, 0 to 8
   ``i_window_start``        in    1         pulse with the tick of period 0, write pointer restart
   ``i_wake``                in    1         wake pulse of the compute clock
   ``i_wake_sample``         in    15        ``w_k``, read in the cycle of ``i_wake``
   ``i_resume``              in    1         tick of period ``R_k``, write pointer placed at ``R_k``
   ``i_resume_sample``       in    15        ``R_k``, 0 when the slice does not pause, held from the
                                             wake publish and read in the cycle of ``i_wake``
   ``i_abandon``             in    1         the slice abandons its open window, clears the
                                             backlog, the lost run and the issue stage
   ``i_word_valid``          in    1         lane word, slot 8
   ``i_word_channel``        in    3         channel of the word
   ``i_word_index``          in    12        word index ``k`` (checked by assertion)
   ``i_word``                in    112       packed samples
   ``i_dly_valid``           in    1         delay request valid
   ``o_dly_stop``            out   1         high except in the request's accept slot
   ``i_dly_tag``             in    tag_t     window, sample ``n``, last
   ``i_dly_channel``         in    3         channel ``c``
   ``i_dly_int[l]``          in    L x 16    integer delays ``i_l``
   ``i_dly_phase[l]``        in    L x 6     phases
   ``i_dly_weight``          in    15        weight, zero for no issue
   ``i_dly_fill``            in    1         fill flag of the request
   ``o_eng_valid``           out   1         one transfer per channel slot
   ``i_eng_stop``            in    1         holds the issue stage
   ``o_eng_tag``             out   tag_t     as requested
   ``o_eng_channel``         out   3         channel
   ``o_eng_window[g]``       out   L/4 x 336 words ``b``, ``b + 1``, ``b + 2`` from bit 0 of each group
   ``o_eng_tap_offset[l]``   out   L x 5     ``o_l``
   ``o_eng_phase[l]``        out   L x 6     phases
   ``o_eng_weight``          out   15        weight
   ``o_eng_fault``           out   1         window fault on this channel sample
   ``o_fault_event``         out   1         one pulse per faulted channel sample
   ========================= ===== ========= ======================================================

The scheduler's own ports beyond those of the buffer are the bank read
enables and addresses, the window load fields (valid, channel, fill, base
bank, base word ``-1``) and the issue port in the table below.

.. table:: ``gmb_read_scheduler`` issue port

   ========================= ===== ========= ======================================================
   Port                      Dir   Width     Description
   ========================= ===== ========= ======================================================
   ``o_issue_valid``         out   1         a transfer enters the engine issue stage in this cycle
   ``i_issue_stop``          in    1         the issue stage holds its transfer
   ``o_issue_channel``       out   3         channel
   ``o_issue_tag``           out   tag_t     tag
   ``o_issue_tap_offset[l]`` out   4 x 5     ``o_l``
   ``o_issue_phase[l]``      out   4 x 6     phases
   ``o_issue_weight``        out   15        weight
   ``o_issue_fault``         out   1         window fault, lateness included
   ``o_fault_event``         out   1         one pulse per faulted or lost transfer
   ========================= ===== ========= ======================================================

``o_dly_stop`` depends combinationally on ``i_dly_tag`` and
``i_dly_channel`` (an equality with the scheduled sample and channel), and
the request must not depend combinationally on ``o_dly_stop``. It has no
reset term and is high from the first edge of a reset, because the
schedule is then not running.

5 Timing
========

The scheduler starts its schedule at ``i_wake``, which comes with the tick
of period ``w + 242``. It then sets the accept sample to ``w - 28``, so its
periods count from the window's start although its clock did not run
before, and takes the resume point. A request for sample ``n`` of channel
``c`` is accepted in slot ``c`` of period ``n + 270`` when it is presented
then or earlier, and held with ``o_dly_stop`` until that slot. The bank reads are made in slot ``c`` of
period ``n + 271`` and ``o_eng_valid`` rises for the transfer in slot ``c``
of period ``n + 272``. Writes are made only in slot 8 and reads only in
slots 0 to 7, so no bank sees two accesses in a cycle.

The compute clock stops only after the slice accumulator has handed over
the partials of the window's last sample, at least six cycles after the
last issue of the window. Every transfer of that sample has then left the
backlog and the runs of lost transfers, every issue flag is clear, the read
enables and the load valid returned low one cycle after the last read and
the last fault event has been sent. Every valid, event and RAM enable that leaves the scheduler is
therefore low while its clock is stopped.

The SRAM accesses per channel are one write per period for a live channel,
one read per advance, three reads per fill (two when the base is word
``-1``) and none otherwise.

6 Assertions
============

The concurrent assertions in the table below are compiled in simulation.

.. table:: Buffer and scheduler assertions

   ================================= ===============================================================
   Assertion                         Property
   ================================= ===============================================================
   ``a_one_access_per_cycle``        no bank has a read and a write in one cycle
   ``a_write_in_write_slot``         words are written only in slot 8
   ``a_write_order``                 the word's channel and index match the write pointer
   ``a_resume_at_tick``              a resume comes with a tick
   ``a_pointer_placed_before_write`` the resume split ends before the write slot
   ``a_tick_in_slot_zero``           the tick and slot 0 coincide
   ``a_window_start_at_tick``        ``i_window_start`` comes with a tick
   ``a_issue_held``                  no transfer is offered while the issue stage holds one
   ``a_backlog_count``               the backlog count stays within its depth
   ``a_lost_in_order``               a lost transfer follows the newest of its window's run
   ``a_engine_hold``                 the issue stage holds under ``i_eng_stop``
   ``a_request_held``                a stopped request stays valid and unchanged
   ``a_read_in_channel_slot``        a bank read happens in the slot of its channel
   ``a_read_address_range``          base bank below 3, base row below 22
   ``a_metadata_issued``             no issue metadata is overwritten before it leaves
   ``a_fault_with_transfer``         ``o_eng_fault`` is high only with ``o_eng_valid``
   ``a_lost_one_window``             a lost transfer belongs to the window of the waiting run
   ``a_abandon_between_issues``      no transfer is due in the cycle of an abandonment
   ``a_held_count``                  the held count of every group window is at most 4
   ``a_one_read_per_bank``           no bank is read by both window paths in one cycle
   ``a_one_read_per_bank_per_slot``  a group-window read happens in the slot of its channel
   ``a_read_count``                  step 4 reads at most ``min(3, 4 - h)`` words, from ``s`` on
   ``a_turn_group``                  successive samples of a channel take successive groups
   ``a_turn_in_line_mode``           the turn group lies below ``G``
   ``c_late_request``                cover: a request accepted after its slot
   ``c_backlog_used``                cover: a transfer enters the backlog
   ``c_backlog_overflow``            cover: a transfer finds the backlog full
   ================================= ===============================================================

The antecedents of ``a_engine_hold`` and ``a_request_held`` include the
sampled ``i_rst_n``. The edge that ends a one-cycle reset empties the issue
stage and the delay generator while ``i_rst_n`` is already high, so an
attempt started at that edge is not disabled.

7 Verification
==============

The unit test drives the ingress front, one lane and the buffer of slice 0
with one AFE stream and compares every transfer with a Python model written
from the Design Specification, section Sample buffer. It runs with
``make test`` or alone with
``PYTHONPATH=dv python3 -m pytest dv/unit/test_sample_buffer.py``.

.. table:: Unit tests

   ============================ ==========================================================================
   Test                         Checks
   ============================ ==========================================================================
   ``window_tracking``          skewed packing, fills and advances, zero weights, one dead channel,
                                accept and issue cycles, window contents, tap offsets, read and write
                                counts, slot ownership of every bank access
   ``delay_bounds``             delays at ``n + 248`` and ``n - 248`` and a 13-sample spread, no fault,
                                bit-exact windows
   ``window_faults``            delays beyond both bounds, a 21-sample spread, one late request and
                                the late requests behind it, fault flags and fault events
   ``engine_stop``              stops of one to three cycles, order kept, late issues faulted
   ``backlog_overflow``         a stop of 20 cycles and one over the window's last sample: every
                                request leaves once in order, a lost one with weight zero, the fault
                                flag and the last flag of its sample, runs across a sample boundary
                                and over channel 7 of the last sample, one fault event per lost or late
                                weighted transfer, exact transfers before the first stop
   ``backlog_abandon``          a stop over the last ten samples, then an abandonment while the backlog
                                and a run wait: nothing leaves after it and no fault event follows, the
                                transfers before it are the requests in order
   ``late_wake``                compute clock gated until the wake at sample 60: no edge before it,
                                accept schedule, empty windows, bounds at ``+248`` and ``-248``, a word
                                not yet written, a spread past the window, scheduler outputs and bank
                                enables low once the clock stops again
   ``resume_point``             24 windows, three for each phase ``R mod 8``, recording clock stopped from
                                period 242 to the resume pulse in the tick cycle of period ``R``,
                                ``R`` held from slot 7 of period 241, compute clock gated until the
                                wake. Writes: none in periods 242 to ``R + 6``, the first word
                                ``(R + c + 7) >> 3`` of every channel in its period, and the bank and
                                row of every word written in the window. With ``R = w - 264``:
                                seven channels at delay ``w - 248`` at the wake, no fault, and one
                                with its base word just below ``R``, faulted. With ``R = w - 240``:
                                base words at ``8 k - c = R - 8`` to ``R - 1`` faulted and at ``R`` to
                                ``R + 7`` not, then advances clean. With ``R = w - 24``: base words
                                at the last word written before the pause faulted, the others at
                                ``R`` to ``R + 7`` not. Fault flags, fault events and read counts
                                against the model, bit-exact windows on channels without a fault,
                                cover point C24
   ``idle_hold``                the ingress hold register and arrival count keep their values while
                                ``i_enable`` is low
   ``trigger_phase``            triggers one to nine cycles before the tick of period 0: sample 0
                                captured, no missing beat, every window compared
   ``stream_errors``            two missing beats and one extra beat while recording
   ``reset_in_traffic``         reset in mid-window, ports quiet in reset, tick aligned by a beat in
                                the first cycle after reset
   ``record_clock_after_reset`` reset in a window after its resume pulse, then a window whose
                                trigger is accepted one cycle before the tick, with the recording
                                clock stopped from the end of reset and started by ``recording``
                                as the power controller drives it: the bank and row of every word
                                written, bit-exact windows, read counts and no fault
   ============================ ==========================================================================

The tests use windows of 20 to 607 samples. The harness gates the
recording and compute clocks through ``gmb_clock_gate`` as the slice does.
Every test but ``late_wake`` and ``resume_point`` keeps the compute clock
enabled, and every test but ``resume_point`` and ``record_clock_after_reset``
keeps the recording clock enabled. The expected writes of both are computed
by the test from the packing and storage rules of the Design Specification.
The simulation checker of the buffer reads (``gmb_fv_bind_buffer.sv``) is
bound into the harness, so its assertions run in every case. The
two-stream pair of a slice, a new window after a completed one and reset
while a request is held mid-pipeline with a check of the following window
are not tested here.

7.1 Group windows
-----------------

The steps of a request in 8- and 16-line banks are written as a Python
reference from the Design Specification, section Group windows of the
sample buffer (``dv/unit/group_window_rules.py``). ``test_group_rules`` runs
the reference alone, with no simulator, and checks it against the bounds,
fill and read counts that the specification derives from the steps. It
checks the rules, not the RTL.

.. table:: Rule checks

   ====================================== ======================================================================
   Test                                   Checks
   ====================================== ======================================================================
   ``test_positive_bound_reached``        one group at ``+247`` (``G = 2``) or ``+245`` (``G = 4``), the others
                                          five or more words lower, every group in turn: no weighted fault,
                                          words ``b`` to ``b + 2`` in every window, tap offsets 0 to 20
   ``test_positive_bound_exceeded``       the same one sample higher: faults in some channels, not all
   ``test_shared_reads_at_equal_delays``  every line at ``+248``: the shared reads of step 5 keep every window
                                          complete
   ``test_negative_bound``                lowest group at ``-248``, then every line at ``-248``: no fault
   ``test_tracking_inside_bounds``        random delays stepping by 0 or 1 with a 13-sample group spread: no
                                          fault, the next word held at every advance, advances in every turn
                                          phase of every group
   ``test_fill_ahead_of_first_weight``    one refill per channel, ``FILL_LEAD`` samples before its first weight
   ``test_fill_at_wake_zero``             wake at 0 with one delay per channel at sample 0: three words read
                                          and shared at sample 0, no weighted fault
   ``test_refill_after_late_request``     a late weighted request is faulted, the next request refills every
                                          group, and the faults end within ``2 G`` samples
   ``test_reads_per_sample``              reads per channel and sample without refills at most ``G / 8``
   ====================================== ======================================================================

``test_group_windows`` compares the buffer of a 16-line build with the
reference in line modes 1 and 2 and with the released model in line mode 0,
through its own harness (``tb_group_windows.sv``) with group clocks gated by
the line mode. It checks the slot, fault, tap offsets, phases and group
windows of every transfer and, in line modes 1 and 2, the number of bank
reads against the reference's read count. Its six cases pass under
``make test``.
