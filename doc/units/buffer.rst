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
window base, decides between hold, advance and fill, checks the window and
issues the bank reads in the channel's slot. Storage, windows, reads and
faults follow the Design Specification, section Sample buffer.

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
   T + 4    tap offsets, range check, hold, advance or fill, base register updated
   T + 5    written and overwritten checks, ``(b + 66) / 3`` by reciprocal product
   T + 6    base bank, ``/ 22`` by reciprocal product
   T + 7    base row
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
channel.

2.2 Read addresses
------------------

The bank and row of base word ``b`` are computed from ``b`` for every read,
as ``b mod 3`` and ``floor(b / 3) mod 22``, by two reciprocal
multiplications on ``b + 66`` (exact for every base that a 16-bit delay
gives). A fill reads the three banks at the rows of words ``b``, ``b + 1``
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

The window valid flags clear at ``i_window_start``. A base that moves back
or jumps by more than one word (outside the validated range) is handled by
a fill, which reads correct data but costs three accesses.

2.3 Faults
----------

A weighted request is faulted when a tap offset lies outside 0 to 20, when
the newest word read ends after sample ``n + 270``, or when the oldest word
read is more than 65 words older than the channel's newest written word.
A fault is reported on ``o_eng_fault`` of that transfer and by one
``o_fault_event`` pulse. The transfer still takes place. ``o_eng_fault`` is
reset and is low whenever ``o_eng_valid`` is low.

Two cases that the specification leaves open are handled as follows. A
request that arrives after its accept slot is accepted at once, reads
nothing, clears the channel's window valid flag and is a fault when its
weight is nonzero. A transfer that could not be presented in its slot
because the engines held the stage (``i_eng_stop``) is queued, leaves later
and is a fault when its weight is nonzero. The data of both is not
specified.

3 Issue stage
=============

The issue stage presents one channel per slot, weight zero included, so the
accumulator sees every channel of every sample the slice owns. For a
zero-weight transfer only the tag, channel, weight and fault are loaded,
and the window, tap offsets and phases keep their previous values so that
the engine operands do not toggle.

When ``i_eng_stop`` holds the stage in a cycle in which the next channel is
due, the due metadata enters a backlog of four entries and leaves, in
order, as soon as the stage is free. The backlog drains by one entry per
period (the cycle before slot 8 has no issue), so a stop of a few cycles is
absorbed. An overflow of the backlog would lose a transfer and is caught by
the assertion ``a_backlog_room``.

4 Ports
=======

The buffer has the ports listed below. ``tag_t``, ``window_t`` and the other
types are those of ``gmb_pkg``.

.. table:: ``gmb_sample_buffer`` ports

   ========================= ===== ========= ======================================================
   Port                      Dir   Width     Description
   ========================= ===== ========= ======================================================
   ``i_tick``                in    1         period tick
   ``i_slot``                in    4         slot, 0 to 8
   ``i_window_start``        in    1         pulse with the tick of period 0
   ``i_word_valid``          in    1         lane word, slot 8
   ``i_word_channel``        in    3         channel of the word
   ``i_word_index``          in    12        word index ``k`` (checked by assertion)
   ``i_word``                in    112       packed samples
   ``i_dly_valid``           in    1         delay request valid
   ``o_dly_stop``            out   1         high except in the request's accept slot
   ``i_dly_tag``             in    tag_t     window, sample ``n``, last
   ``i_dly_channel``         in    3         channel ``c``
   ``i_dly_int[l]``          in    4 x 16    integer delays ``i_l``
   ``i_dly_phase[l]``        in    4 x 6     phases
   ``i_dly_weight``          in    15        weight, zero for no issue
   ``o_eng_valid``           out   1         one transfer per channel slot
   ``i_eng_stop``            in    1         holds the issue stage
   ``o_eng_tag``             out   tag_t     as requested
   ``o_eng_channel``         out   3         channel
   ``o_eng_window``          out   336       words ``b``, ``b + 1``, ``b + 2`` from bit 0
   ``o_eng_tap_offset[l]``   out   4 x 5     ``o_l``
   ``o_eng_phase[l]``        out   4 x 6     phases
   ``o_eng_weight``          out   15        weight
   ``o_eng_fault``           out   1         window fault on this channel sample
   ``o_fault_event``         out   1         one pulse per faulted channel sample
   ========================= ===== ========= ======================================================

``o_dly_stop`` depends combinationally on ``i_dly_tag`` and
``i_dly_channel`` (an equality with the scheduled sample and channel), and
the request must not depend combinationally on ``o_dly_stop``. It is high
while ``i_rst_n`` is low.

5 Timing
========

A request for sample ``n`` of channel ``c`` is accepted in slot ``c`` of
period ``n + 270`` when it is presented then or earlier, and held with
``o_dly_stop`` until that slot. The bank reads are made in slot ``c`` of
period ``n + 271`` and ``o_eng_valid`` rises for the transfer in slot ``c``
of period ``n + 272``. Writes are made only in slot 8 and reads only in
slots 0 to 7, so no bank sees two accesses in a cycle.

The SRAM accesses per channel are one write per period for a live channel,
one read per advance, three reads per fill (two when the base is word
``-1``) and none otherwise.

6 Assertions
============

The concurrent assertions in the table below are compiled in simulation.

.. table:: Buffer and scheduler assertions

   ============================ ===============================================================
   Assertion                    Property
   ============================ ===============================================================
   ``a_one_access_per_cycle``   no bank has a read and a write in one cycle
   ``a_write_in_write_slot``    words are written only in slot 8
   ``a_write_order``            the word's channel and index match the write pointer
   ``a_tick_in_slot_zero``      the tick and slot 0 coincide
   ``a_window_start_at_tick``   ``i_window_start`` comes with a tick
   ``a_backlog_room``           no issue meets a full backlog
   ``a_backlog_count``          the backlog count stays within its depth
   ``a_engine_hold``            the issue stage holds under ``i_eng_stop``
   ``a_request_held``           a stopped request stays valid and unchanged
   ``a_read_in_channel_slot``   a bank read happens in the slot of its channel
   ``a_read_address_range``     base bank below 3, base row below 22
   ``a_metadata_issued``        no issue metadata is overwritten before it leaves
   ``a_fault_with_transfer``    ``o_eng_fault`` is high only with ``o_eng_valid``
   ``c_late_request``           cover: a request accepted after its slot
   ============================ ===============================================================

7 Verification
==============

The unit test drives the ingress front, one lane and the buffer of slice 0
with one AFE stream and compares every transfer with a Python model written
from the Design Specification, section Sample buffer. It runs with
``make test`` or alone with
``PYTHONPATH=dv python3 -m pytest dv/unit/test_sample_buffer.py``.

.. table:: Unit tests

   ==================== ==========================================================================
   Test                 Checks
   ==================== ==========================================================================
   ``window_tracking``  skewed packing, fills and advances, zero weights, one dead channel,
                        accept and issue cycles, window contents, tap offsets, read and write
                        counts, slot ownership of every bank access
   ``delay_bounds``     delays at ``n + 248`` and ``n - 248`` and a 13-sample spread, no fault,
                        bit-exact windows
   ``window_faults``    delays beyond both bounds, a 21-sample spread, one late request and
                        the late requests behind it, fault flags and fault events
   ``engine_stop``      stops of one to three cycles, order kept, late issues faulted
   ``stream_errors``    two missing beats and one extra beat while recording
   ``reset_in_traffic`` reset in mid-window, ports quiet in reset, tick aligned by a beat in
                        the first cycle after reset
   ==================== ==========================================================================

The tests use windows of 20 to 324 samples. The two-stream pair of a slice,
a new window after a completed one, a stop long enough to overflow the
backlog and reset while a request is held mid-pipeline with a check of the
following window are not tested here.
