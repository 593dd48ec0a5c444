.. ============================================================================
.. ingress.rst  Ingress front and per-slice ingress lane
.. ============================================================================

=====================================
Sample Ingress: Front and Lane
=====================================

1 Design
========

The ingress has one ``gmb_ingress_front`` for the block and one
``gmb_ingress_lane`` per slice. The front owns the period tick and the slot
counter, keeps one holding register and one arrival counter per AFE stream,
and captures every stream at the tick. The lane of slice ``k`` takes the
captured beat of stream ``k / 2``, selects each channel's lane, removes the
offset and packs eight corrected samples per buffer word with the channel
skew of the Design Specification, section Packing. It hands one word per
period to the sample buffer, which writes it in slot 8.

2 Pipeline
==========

The front and the lane form a fixed schedule within the period, listed in
the table below. Slot ``s`` is cycle ``s`` after the tick.

.. table:: Ingress schedule within period ``p``

   ====== ================================ ============================================
   Slot   Unit                             Action
   ====== ================================ ============================================
   0      front                            tick: holding register and count captured
   1      front to lane                    ``o_beat_valid``, beat or zero, missing flag
   1      lane                             lane select per channel into ``raw``
   2      lane                             ``sat_14(raw - offset)``, stored at its position
   2      lane                             completing word formed for channel ``7 - p mod 8``
   8      lane to buffer                   ``o_word_valid`` with channel, index ``p >> 3``
   ====== ================================ ============================================

A beat that arrives in the tick cycle belongs to the next tick. The holding
register of a stream is loaded by a beat that arrives while ``i_enable`` or
``i_recording`` is high, and keeps its value otherwise. The arrival counter
holds under the same condition, and the beat history used for a
realignment (four flops per stream) always runs. It must also load
while the block is enabled and idle, because the beat that becomes sample 0
can arrive before its trigger is accepted. The captured beat register
(``o_beat``) is loaded only at ticks in which ``i_recording`` is high,
because the lanes use no other beat. In the lane the select, sample and word
registers load only for a beat taken while recording, and for a live
channel.

Each lane channel keeps seven samples. The eighth sample of a word is taken
straight from the correction stage, so no second word register per channel
is needed. In a channel's first word of the window the positions below the
skew (samples with a negative index) are forced to zero when the word is
formed. A dead channel loads neither its sample register nor a word.

3 Ports
=======

3.1 Front
---------

The front has the ports below. Arrays indexed by stream are unpacked with
``NUM_STREAMS`` entries.

.. table:: ``gmb_ingress_front`` ports

   ======================= ===== ======= ==========================================================
   Port                    Dir   Width   Description
   ======================= ===== ======= ==========================================================
   ``i_afe_tvalid[s]``     in    1       stream beat valid
   ``i_afe_tdata[s]``      in    256     stream beat
   ``o_afe_tready[s]``     out   1       equal to ``i_rst_n``
   ``i_enable``            in    1       ``CTRL.ENABLE``
   ``i_recording``         in    1       a window records, sampled at the tick
   ``o_tick``              out   1       high in slot 0
   ``o_slot``              out   4       slot, 0 to 8
   ``o_tick_locked``       out   1       ``STATUS.TICK_LOCKED``
   ``o_beat_valid``        out   1       pulse in slot 1 after every tick
   ``o_beat[s]``           out   256     captured beat, zero for a missing beat
   ``o_missing[s]``        out   1       no beat in the capture window, with ``o_beat_valid``
   ``o_missing_event[s]``  out   1       missing while recording, one pulse
   ``o_extra_count[s]``    out   4       discarded beats at this tick while recording, else 0
   ======================= ===== ======= ==========================================================

3.2 Lane
--------

The lane has the ports below. ``SLICE_INDEX`` only identifies the instance,
because the top level routes stream ``SLICE_INDEX / 2`` to ``i_beat``.

.. table:: ``gmb_ingress_lane`` ports

   ======================= ===== ======= ==========================================================
   Port                    Dir   Width   Description
   ======================= ===== ======= ==========================================================
   ``i_beat_valid``        in    1       from ``o_beat_valid``
   ``i_beat``              in    256     captured beat of the slice's stream
   ``i_missing``           in    1       missing flag of that stream
   ``i_window_start``      in    1       pulse with the tick of period 0
   ``i_recording``         in    1       a window records
   ``i_resume``            in    1       tick of period ``R_k``, first cycle after a pause
   ``i_resume_sample``     in    15      ``R_k``, held from the wake publish
   ``i_remap[c]``          in    4       ``CHANNEL[g].lane`` of the bound bank
   ``i_offset[c]``         in    14      ``CHANNEL[g].offset``, signed
   ``i_dead[c]``           in    1       ``CHANNEL[g].dead``
   ``o_word_valid``        out   1       one pulse in slot 8 of a period, none for a dead channel
   ``o_word_channel``      out   3       ``7 - p mod 8``
   ``o_word_index``        out   12      word index ``k = p >> 3``
   ``o_word``              out   112     sample ``8 k - c + i`` in bits ``14 i + 13 : 14 i``
   ======================= ===== ======= ==========================================================

The remap, offset and dead inputs must hold the bound bank's values, and
must not change, while the window records.

4 Timing
========

4.1 Tick alignment
------------------

The slot counter is reset to slot 0 and runs freely. The tick is armed by
reset and by a rising ``i_enable``. The first beat on any stream that
arrives while armed and while ``i_recording`` is low moves the counter so
that the next tick comes five cycles after that beat's arrival cycle, and
sets ``o_tick_locked``. A rising ``i_enable`` clears ``o_tick_locked`` until
the next alignment. At the alignment the arrival counters are reloaded
with the beats of the last four cycles and the arrival cycle, which are the
part of the new capture window already past. A tick that falls in the
alignment cycle itself starts a short period and produces no
``o_beat_valid``.

4.2 Recording
-------------

``i_recording`` is sampled in the tick cycle. It must be high from the
cycle after the trigger is accepted through the cycle before the tick of
period ``W + 272``, so the captures of periods 0 to ``W + 271`` are counted
and the capture at the tick of period ``W + 272`` is not. The lane starts
its sample count at ``i_window_start`` and takes a beat only when
``i_recording`` was high at its tick, so the last word written in a window
is the one completed in period ``W + 271``.

4.3 Resume after a pause
------------------------

A slice that wakes late pauses its recording clock from period 242 to its
resume point ``R_k`` (Design Specification, section Recording schedule).
The lane stops idle, because it wrote its last word in slot 8 of period
241. In the tick cycle of period ``R_k`` the clock runs again and
``i_resume`` is high. The lane then loads its sample count with ``R_k``, so
the beat of that period is taken as sample ``R_k``, and it forms but does
not write the words completed in periods ``R_k`` to ``R_k + 6``. Those words
still hold samples from before the pause. From period ``R_k + 7`` on one
word is written per period, so word ``k`` of channel ``c`` is written
exactly when ``8 k - c >= R_k``. The buffer write pointer is placed at the
bank and row of word ``R_k >> 3`` in the same period (Power Controller and
Slice Clocking, section Recording clock).

5 Assertions
============

The concurrent assertions in the table below are compiled in simulation
(``SYNTHESIS`` undefined). Each is disabled while ``i_rst_n`` is low. A
realignment outside recording can shorten one period, so the beat spacing is
checked only for beats that the lane takes.

.. table:: Ingress assertions

   ========================= ==================================================================
   Assertion                 Property
   ========================= ==================================================================
   ``a_slot_in_range``       the slot never exceeds 8
   ``a_tick_period``         slot 8 is followed by slot 0 unless the tick realigns
   ``a_beat_in_slot_one``    ``o_beat_valid`` only in slot 1
   ``a_realign_idle``        the tick never realigns while a window records
   ``a_event_with_beat``     a missing event comes with the beat valid and the missing flag
   ``a_extra_with_beat``     an extra count comes with a present beat
   ``a_one_word_per_period`` the lane never forms a second word before the first is written
   ``a_resume_while_open``   a resume comes in an open, recording window with no sample in flight
   ``a_word_pulse``          ``o_word_valid`` lasts one cycle
   ``a_beat_spacing``        a beat taken while recording is followed by no beat for a period
   ========================= ==================================================================

6 Verification
==============

The ingress is tested together with the sample buffer by the unit test of
the sample buffer (Sample Buffer and Read Scheduler, section Verification).
It checks tick alignment after reset, zero samples and ``o_missing_event``
for dropped beats, ``o_extra_count`` for an extra beat, and, through the
buffer windows, every corrected and packed sample of one stream against a
Python model of the specification. ``idle_hold`` checks that the holding
register and the arrival counter keep their values while ``i_enable`` is
low, and ``trigger_phase`` accepts the trigger one to nine cycles before
the tick of period 0, before and after the beat of sample 0, and checks
that sample 0 is captured and not missing. Only one stream and lane 0 of the slice
pair are instantiated there, and the realignment on a rising ``i_enable``
with beats already flowing is not tested.
