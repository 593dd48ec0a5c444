.. ============================================================================
.. power.rst  Power controller and slice clocking
.. ============================================================================

=====================================
Power Controller and Slice Clocking
=====================================

1 Design
========

``gmb_power_ctrl`` runs on the core clock and drives two clock-gate enables
per slice. The recording clock of a slice runs while a window records, and stops early
in a slice that never wakes in the window.
The compute clock of slice ``k`` starts at the slice's wake and stops once
its slice accumulator has handed the last partial of the window to the
cascade node. Clocks, wake rule and the recursion start at depth are given
in the Design Specification, section Power. Each slice contains its two gates
(``u_record_gate`` and ``u_compute_gate``, both ``gmb_clock_gate``), and the
wrapper forces the enable high while reset is asserted.

At the record deadline (``i_record_valid``, slot 1 of period 240) the
controller computes one wake sample per slice. Two slices are handled per
cycle in a three-stage pipeline:

.. table:: Wake sample pipeline

   ======== =================================================================
   Cycle    Step
   ======== =================================================================
   D        ``F * PITCH`` registered, window length and skip flag kept
   D + 1    nearest live channel and its ``|2 g - N + 1|`` for two slices
   D + 2    aperture product ``A = |2 g - N + 1| * F * PITCH``
   D + 3    ``f_k = (A >> 8) + 1``, ``w_k`` or ``NEVER_WAKE`` staged
   ======== =================================================================

The nearest live channel is the highest live channel of a slice below the
array centre and the lowest live channel of a slice above it, because no
slice straddles the centre. A slice with every channel dead, a slice with
``f_k >= W`` and every slice of a skipped window get ``NEVER_WAKE``. The
staged samples are published together, and ``o_wake_valid`` pulses in cycle
``D + PASSES + 4``, where ``PASSES`` is half the slice count. That is cycle
``D + 8`` in the small build and ``D + 12`` in the large one, before the
first wake check in slot 8 of period 241.

2 Clock enables
===============

2.1 Compute clock
-----------------

Each slice has a pending flag, set by ``o_wake_valid`` when its sample is not
``NEVER_WAKE``. In slot 8 of period ``P`` the flag is compared against
``P - 241``, so ``o_wake`` and the enable rise together in the tick cycle of
period ``w_k + 242``. A two-bit count per slice holds the number of windows
woken and not yet drained. It counts up at the wake and down at a handover
with the last flag (``i_acc_valid`` high, ``i_acc_stop`` low,
``i_acc_last`` high). The enable is registered and is high whenever the
count is nonzero, so the handover cycle is included and a drain that
overlaps the next wake keeps the clock running.

2.2 Recording clock
-------------------

``o_record_en[k]`` follows ``i_recording``, except in a slice whose wake
sample is ``NEVER_WAKE``. Such a slice stops recording from the tick of
period 242 (``o_wake_valid`` marks it, and the flag takes effect in slot 8 of
period 241, after the lane's last write). Its lane and write pointer hold in
an idle state until recording ends.

When ``i_recording`` falls, the enable of every slice stays high until the
first beat, that beat's cycle included, or for at most two periods. The
ingress lane closes its window on that beat, so its state is correct when
the clock stops and again when it restarts at the next acceptance.

3 Slice clock domains
=====================

The parts of a slice sit on the clocks listed below.

.. table:: Clock of every part of a slice

   ================ ======================================================================
   Clock            Parts
   ================ ======================================================================
   recording        ingress lane, buffer write pointer
   compute          delay generator, read scheduler, window registers, issue stage,
                    line engines, slice accumulator
   core             three buffer banks
   ================ ======================================================================

Every signal that leaves a gated domain is low when its clock stops.
The table below lists each crossing and the reason it holds.

.. table:: Crossings out of the gated domains

   ============================ =========== ===============================================
   Signal                       From        Why it is low when the clock stops
   ============================ =========== ===============================================
   word valid, bank write       recording   high in slot 8 only, cleared by the edge that
                                            ends slot 8, and the clock stops only in or
                                            after a tick cycle
   bank read enables            compute     issued up to period ``W + 270``, long before
                                            the last handover
   accumulator valid            compute     the clock stops only after the last handover
   issue count                  compute     registered once per accepted channel, cleared
                                            by the edge after the last channel
   fault event                  compute     one-cycle pulse of an issue, cleared by the
                                            next edge
   ============================ =========== ===============================================

Each row is checked by a concurrent assertion in ``gmb_slice``.

4 Ports
=======

The controller has the ports listed below. Bit ``k`` of a vector belongs to
slice ``k``.

.. table:: ``gmb_power_ctrl`` ports

   ===================== ===== ================ ================================================
   Port                  Dir   Width            Description
   ===================== ===== ================ ================================================
   ``i_tick``            in    1                period tick
   ``i_slot``            in    4                slot, 0 to 8
   ``i_period``          in    16               period of the newest window
   ``i_window_start``    in    1                tick of period 0 (assertions only)
   ``i_window_id``       in    2                identifier of the newest window
   ``i_recording``       in    1                window control's recording
   ``i_beat_valid``      in    1                ingress front's beat, slot 1
   ``i_record_valid``    in    1                deadline pulse, slot 1 of period 240
   ``i_fnumber``         in    8                record's F-number
   ``i_skip``            in    1                the window is skipped
   ``i_length``          in    15               ``W``
   ``i_pitch``           in    12               ``PITCH`` of the bound bank
   ``i_dead``            in    N                dead mask of the bound bank
   ``i_acc_valid``       in    slices           accumulator valid of each slice
   ``i_acc_stop``        in    slices           cascade node's stop to each slice
   ``i_acc_last``        in    slices           last flag of each accumulator's tag
   ``o_record_en``       out   slices           recording clock enables
   ``o_compute_en``      out   slices           compute clock enables
   ``o_wake``            out   slices           wake pulse, first enabled cycle
   ``o_wake_window``     out   2                window identifier of the wake
   ``o_wake_sample[k]``  out   slices x 15      ``w_k``, held between ``o_wake_valid`` pulses
   ``o_wake_valid``      out   1                one pulse per window
   ===================== ===== ================ ================================================

The published samples reset to ``NEVER_WAKE``. The fields of the record,
the bank and the length are read only from ``i_record_valid`` to the
publish, when the specification holds them stable.

5 Assertions
============

The concurrent assertions in the table below are compiled in simulation.

.. table:: Assertions of ``gmb_power_ctrl``

   ============================== ===============================================================
   Assertion                      Property
   ============================== ===============================================================
   ``a_publish_latency``          ``o_wake_valid`` follows ``i_record_valid`` after the latency
   ``a_record_while_idle``        no deadline while a computation runs
   ``a_wake_valid_pulse``         ``o_wake_valid`` lasts one cycle
   ``a_asleep_only_never``        a slice that stopped recording has no pending wake
   ``a_woken_before_next_window`` every wake has happened before the next window starts
   ``a_wake_at_tick``             a wake falls on a tick, with its enable
   ``a_wake_at_sample``           the wake period is ``w_k + 242``
   ``a_two_windows_at_most``      a slice holds at most two open windows
   ``a_handover_while_open``      a last handover comes only from a woken slice
   ``a_valid_while_clocked``      accumulator valid only while the compute clock runs
   ============================== ===============================================================

6 Verification
==============

``dv/unit/test_power_ctrl.py`` runs the controller with its clock gates.
Every case runs on the small build, and ``wake_schedule`` and ``never_wake``
also on the large build. The testbench plays the window control, the
ingress beats and the slice accumulators. It takes the expected wake samples
from the reference model (``wake_samples``) and checks them against a
brute-force minimum over every live channel. In every cycle it checks the
wake pulses, both enables, the held samples and the edges that each gated
clock passes.

.. table:: Unit test cases

   ======================== ==================================================================
   Case                     Stimulus
   ======================== ==================================================================
   ``wake_schedule``        four back-to-back windows, random F-number, pitch and dead mask,
                            one all-dead slice, one slice with only its outer channel live
   ``never_wake``           outer slices past ``W``, a skipped window, ``f_k`` equal to ``W``
                            and one below it, every channel dead, recording stopped early
   ``drain_overlaps_wake``  the last partial of every slice is stopped until 20 periods after
                            the next window's wake
   ``reset_mid_window``     reset between the earliest and the latest wake, then a new window
   ``trigger_after_reset``  trigger accepted in the first cycle after reset, beats dropped
                            after the window so that the recording tail ends at its limit
   ======================== ==================================================================
