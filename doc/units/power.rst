.. ============================================================================
.. power.rst  Power controller and slice clocking
.. ============================================================================

=====================================
Power Controller and Slice Clocking
=====================================

1 Design
========

``gmb_power_ctrl`` runs on the core clock and drives two clock-gate enables
per slice. The recording clock of a slice runs while a window records. It
pauses from period 242 to the slice's resume point ``R_k`` in a slice that
wakes late, and stops from period 242 in a slice that never wakes in the
window. The compute clock of slice ``k`` starts at the slice's wake and stops once
its slice accumulator has handed the last partial of the window to the
cascade node, or once the slice abandons the window at the next publish. Clocks, wake rule and the recursion start at depth are given
in the Design Specification, section Power. Each slice contains its two gates
(``u_record_gate`` and ``u_compute_gate``, both ``gmb_clock_gate``), and the
wrapper forces the enable high while reset is asserted.

At the record deadline (``i_record_valid``, slot 1 of period 240) the
controller computes one wake sample per slice. Two slices are handled per
cycle in a four-stage pipeline:

.. table:: Wake sample pipeline

   ======== =================================================================
   Cycle    Step
   ======== =================================================================
   D        ``F * PITCH`` registered, length, skip flag and line mode kept
   D + 1    nearest live channel and its ``|2 g - N + 1|`` for two slices
   D + 2    ``F * PITCH`` times bits 3:0 and bits 6:4 of ``|2 g - N + 1|``
   D + 3    their sum, the aperture product ``A = |2 g - N + 1| * F * PITCH``
   D + 4    ``f_k = (A >> 8) + 1`` with the four-line floor, ``w_k`` or
            ``NEVER_WAKE`` and ``R_k`` staged
   ======== =================================================================

The resume point is formed beside ``f_k`` from the quotient ``q = A >> 8``
rather than from ``w_k``, so it adds no adder to the path. It is
``q - 279`` (``w_k - 264``) when ``q >= 522`` (``w_k >= 507``) and the slice
wakes, and 0 otherwise.

In a four-line bank ``f_k`` is at least the depth floor of 32 samples. A
slice whose quotient has no bit set above bit 4 (``f_k <= 32``) is staged
with ``w_k = 16`` directly, because that test is a few gates beside the
adder and not after it. The end test of the floor (``W <= 32``) is taken
with the length at the deadline, and such a window wakes no slice. The line
mode comes from ``i_line_mode`` at ``i_record_valid``, as the line-group
mask does, so it belongs to the window being scheduled. In 8- and 16-line
banks ``f_k`` keeps the plain quotient. The assertion ``a_four_line_floor``
checks that no four-line slice is staged below sample 16.

The nearest live channel is the highest live channel of a slice below the
array centre and the lowest live channel of a slice above it, because no
slice straddles the centre. A slice with every channel dead, a slice with
``f_k >= W`` and every slice of a skipped window get ``NEVER_WAKE``. The
staged samples and resume points are published together, and
``o_wake_valid`` pulses in cycle ``D + PASSES + 5``, where ``PASSES`` is
half the slice count. That is cycle ``D + 9`` (slot 1 of period 241) in the
small build and ``D + 13`` (slot 5) in the large one. An elaboration check
refuses a slice count whose publish would come after slot 7 of period 241,
where the stop decision needs it.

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
count is nonzero, so the handover cycle is included.

In the publish cycle, the cycle before ``o_wake_valid``, a slice whose count
is nonzero still holds the previous window, and ``o_abandon[k]`` is high.
The count returns to zero, so the enable falls in the next cycle, and
``o_abandon_id`` carries the identifier published last, which is the
abandoned window's. The slice, its cascade node and the window control take
the pulse (Design Specification, section Wake schedule). No wake falls in
that cycle, because every wake of the previous window comes before the
next window starts, so the count never exceeds one. It keeps two bits so
that ``a_one_window_at_most`` would see a second window.

2.2 Recording clock
-------------------

``o_record_en[k]`` follows ``i_recording``, except in a slice that pauses.
In slot 8 of period 241 the controller stops the recording clock of every
slice whose wake sample is ``NEVER_WAKE`` or whose resume point is nonzero,
from the tick of period 242. The lane wrote its last word of period 241 in
that slot, so it stops idle. The decision uses only samples published in
the current window. A flag set by ``o_wake_valid`` and cleared by
``i_window_start`` and reset marks them, and without it no slice stops.

A slice with a resume point keeps a pending resume. In slot 8 of every
period the controller compares ``R_k`` with the next period (a register
loaded with ``i_period + 1`` at each tick), so the enable rises and
``o_resume[k]`` pulses in the tick cycle of period ``R_k``. A slice that
never wakes stays stopped until ``i_recording`` falls. Reset clears the
pause, the pending resume, the flag and the published resume points.

When ``i_recording`` falls, the enable of every slice stays high until the
first beat, that beat's cycle included, or for at most two periods. The
ingress lane closes its window on that beat, so its state is correct when
the clock stops and again when it restarts at the next acceptance.

At ``o_resume`` the ingress lane loads its sample count with ``R_k`` and
writes no word for the next seven periods, whose words still hold samples
from before the pause. The buffer write pointer splits word ``R_k >> 3``
into bank and row in three stages on the recording clock (``word_digits``,
``word_place`` and ``wrap_row`` of ``gmb_pkg``) and is placed at phase
``R_k mod 8`` and that bank and row in slot 3, before the write slot.

2.3 Memory clocks
-----------------

Every ``gmb_ram_1rw`` gates its own clock, so a RAM takes an edge only at
the end of a cycle with an access. The wrapper places one
``gmb_clock_gate`` in front of its flop array or in front of each row of
macros. The enable of a gate is the access of its row in that cycle
(``i_en``, and in a tile of two rows the row select of the top address
bit), which is also the chip enable of the row's macros, so the users of the
wrapper are unchanged. The enable is formed in the cycle of the access and
meets the setup of the clock-gate cell as the enable of a flop does. The
row register of the line store, which selects the read data of a tile,
stays on the core clock and loads only on a read.

The RAMs of a build and their gates are listed in the next table.

.. table:: Memory clocks

   ================= ===================== ============= ========================================== =======
   RAM               Unit                  Words x bits  Mapping                                    Gates
   ================= ===================== ============= ========================================== =======
   banks 0 to 2      ``gmb_sample_buffer`` 176 x 112     one 256 x 128 macro each                   1 each
   line store        ``gmb_line_store``    4,096 x 192   two rows of five 2048 x 39 macros          2
   line FIFO         ``gmb_dma_line_fifo`` 256 x 128     one 256 x 128 macro                        1
   register tables   ``gmb_regs_table``    325 x 17      one 2048 x 39 macro each                   1 each
   ================= ===================== ============= ========================================== =======

Read data change only at the edge that ends a read. They hold through
writes, idle cycles and a reset with the enable low, because the macros
update their read data only on a read and the flop array keeps its read
enable on the gated clock. The gates are open in reset, so a RAM then takes
every edge and makes whatever access its enable asks for.

The assertion ``a_clock_only_with_access`` of the wrapper requires, in every
cycle with reset released, an edge of each memory clock exactly when its
row is accessed. A toggle flop on each gated clock is compared on the core
clock, and an unknown access fails the check. The check starts at the third
core edge of a simulation, because its registers are random before the
first edge. The case ``ram_clock_gate`` of ``test_common`` and a probe bound to
every wrapper in the top-level tests check the same rule from the ports.

2.4 Line-group clocks
---------------------

The controller also drives ``o_group_en[k]``, the gate enables of line groups
1 to 3 of slice ``k``. At the deadline pulse it takes the window's
``i_line_mode`` (groups 1 to 3 for ``LINE_MODE`` 2, group 1 for 1, none for 0
and 3) and publishes the mask with the wake samples. The enable of group
``g`` is ``o_compute_en[k]`` and bit ``g`` of the published mask. A window
still open in a slice is closed by its last handover or abandoned at the
publish that changes the mask, so the mask always belongs to the window that
the compute clock serves. Reset clears the mask, and in a four-line window
every group enable stays low.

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
   memory           three buffer banks, each behind its own gate (section 2.3)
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
                                            or an abandonment, which clears it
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

   ====================== ===== ================ ================================================
   Port                   Dir   Width            Description
   ====================== ===== ================ ================================================
   ``i_tick``             in    1                period tick
   ``i_slot``             in    4                slot, 0 to 8
   ``i_period``           in    16               period of the newest window
   ``i_window_start``     in    1                tick of period 0 (assertions only)
   ``i_window_id``        in    2                identifier of the newest window
   ``i_recording``        in    1                window control's recording
   ``i_beat_valid``       in    1                ingress front's beat, slot 1
   ``i_record_valid``     in    1                deadline pulse, slot 1 of period 240
   ``i_fnumber``          in    8                record's F-number
   ``i_skip``             in    1                the window is skipped
   ``i_length``           in    15               ``W``
   ``i_pitch``            in    12               ``PITCH`` of the bound bank
   ``i_dead``             in    N                dead mask of the bound bank
   ``i_line_mode``        in    2                ``LINE_MODE`` of the window, read at ``i_record_valid``
   ``i_acc_valid``        in    slices           accumulator valid of each slice
   ``i_acc_stop``         in    slices           cascade node's stop to each slice
   ``i_acc_last``         in    slices           last flag of each accumulator's tag
   ``o_record_en``        out   slices           recording clock enables
   ``o_compute_en``       out   slices           compute clock enables
   ``o_group_en[k]``      out   slices x 3       enables of line groups 1 to 3
   ``o_wake``             out   slices           wake pulse, first enabled cycle
   ``o_wake_window``      out   2                window identifier of the wake
   ``o_wake_sample[k]``   out   slices x 15      ``w_k``, held between ``o_wake_valid`` pulses
   ``o_wake_valid``       out   1                one pulse per window, by slot 7 of period 241
   ``o_resume_sample[k]`` out   slices x 15      ``R_k``, 0 for a slice that does not pause, held
                                                 as ``o_wake_sample``
   ``o_resume``           out   slices           tick cycle of period ``R_k``, with the enable
   ``o_abandon``          out   slices           the slice abandons its open window, in the
                                                 cycle before ``o_wake_valid``
   ``o_abandon_id``       out   2                identifier of the abandoned window
   ====================== ===== ================ ================================================

The published samples reset to ``NEVER_WAKE`` and the resume points to 0. The fields of the record,
the bank and the length are read only from ``i_record_valid`` to the
publish, when the specification holds them stable.

5 Assertions
============

The concurrent assertions in the table below are compiled in simulation.

.. table:: Assertions of ``gmb_power_ctrl``

   =============================== ===============================================================
   Assertion                       Property
   =============================== ===============================================================
   ``a_publish_latency``           ``o_wake_valid`` follows ``i_record_valid`` after the latency
   ``a_record_while_idle``         no deadline while a computation runs
   ``a_wake_valid_pulse``          ``o_wake_valid`` lasts one cycle
   ``a_published_by_stop``         the samples of the window are published by slot 8 of period 241
   ``a_woken_before_next_window``  every wake has happened before the next window starts
   ``a_no_resume_at_window_start`` no resume is pending when the next window starts
   ``a_wake_at_tick``              a wake falls on a tick, with its enable
   ``a_wake_at_sample``            the wake period is ``w_k + 242``
   ``a_handover_while_open``       a last handover comes only from a woken slice
   ``a_resume_before_wake``        a paused slice is never woken
   ``a_resume_at_tick``            a resume falls on a tick of period ``R_k`` with its enable
   ``a_resume_after_stop``         a resume point lies past period 242
   ``a_valid_while_clocked``       accumulator valid only while the compute clock runs
   ``a_one_window_at_most``        a slice holds at most one open window, and none wakes while one is open
   ``a_abandon_before_wake``       an abandonment meets neither a wake nor a partial of that slice
   ``a_group_with_compute``        a group enable is high only with the slice's compute enable
   ``a_groups_stable_while_open``  the published mask holds while the slice has a window open
   ``a_group_order``               the mask is none, group 1 or groups 1 to 3
   =============================== ===============================================================

6 Verification
==============

``dv/unit/test_power_ctrl.py`` runs the controller with its clock gates.
Every case runs on the small build, and ``wake_schedule``, ``never_wake``,
``resume_schedule`` and ``group_clocks`` also on the large build. The testbench plays the window control, the
ingress beats and the slice accumulators. It takes the expected wake samples
from the reference model (``wake_samples``) and checks them against a
brute-force minimum over every live channel. In every cycle it checks the
wake pulses, both enables, the held samples and the edges that each gated
clock passes. The expected resume points are formed in the testbench from
the wake samples by the rule of the Design Specification, and in every
cycle it checks ``o_resume``, the held resume points and the recording
enable of each paused slice.

.. table:: Unit test cases

   ======================== ==================================================================
   Case                     Stimulus
   ======================== ==================================================================
   ``wake_schedule``        four back-to-back windows, random F-number, pitch and dead mask,
                            one all-dead slice, one slice with only its outer channel live
   ``never_wake``           outer slices past ``W``, a skipped window, ``f_k`` equal to ``W``
                            and one below it, every channel dead, recording stopped early
   ``drain_overlaps_wake``  the last partial of every slice is stopped until 20 periods after
                            the next window's wake, so every slice abandons the window at the
                            publish and its clock stops in that cycle
   ``drain_before_publish`` the last partial is released two cycles before the next publish and
                            then stopped at random, so some slices drain and the others abandon
   ``reset_mid_window``     reset between the earliest and the latest wake, then a new window
   ``trigger_after_reset``  trigger accepted in the first cycle after reset, beats dropped
                            after the window so that the recording tail ends at its limit
   ``resume_schedule``      the worked example of the Design Specification first after reset,
                            a back-to-back window that wakes every slice early, wake samples
                            507 and 506 in the outer slices, and a random long window
   ``drain_across_pause``   the last partial of the older window stopped until 20 periods
                            after the newer window paused its late slices, every slice
                            abandoning the older window at the publish, no compute clock
                            while its slice is paused, resumes on time
   ``reset_while_paused``   reset while slices are paused, enables low from the second reset
                            cycle, then a trigger in the first cycle after reset and a window
                            with other resume points
   ``group_clocks``         16- and 8-line windows, a four-line window, a 16-line window
                            abandoned at the next publish, a skipped 16-line window and a
                            16-line window cut by a reset
   ======================== ==================================================================

Every case checks in every cycle that each group enable equals the compute
enable masked by the line mode of the window published last, and that each
group gate of the harness passes an edge exactly when its enable was high or
reset was asserted. The released cases run four-line windows only, so they
check that no group clock runs in them.

The top-level power tests of the verification plan run the controller in
both builds. The next table gives, for one transmit, the share of
slice-cycles with each clock on over the span from the trigger to the last
record, and the SRAM accesses per channel and input sample with gating.
The clock shares are measured figures, not targets. The SRAM figure has the
target of at most 0.3. Both rows were measured by ``make test`` on the
present sources, with the recording schedule of section 2.2.

.. table:: Gated clocks and SRAM accesses, one transmit

   ================================================== ======= ========= ======== =====================================
   Transmit                                           Compute Recording SRAM     Measured by
                                                      clock   clock     accesses
   ================================================== ======= ========= ======== =====================================
   Small build, W = 2,048, F-number 1, ``PITCH`` 256  0.7255  0.9674    0.2250   ``make test``, ``test_power_figures``
   Large build, W = 1,024, F-number 1, ``PITCH`` 128  0.4654  0.9153    0.1755   ``make test``, ``test_power_large``
   ================================================== ======= ========= ======== =====================================

7 Power Figures
===============

The power of each laid-out unit is taken from ``report_power`` of the
timer, run on the unit's routed netlist with the switching activity of a
simulated transmit. Two transmits are read, one with RF output and one with
IQ output, so that the IQ demodulator is seen both working and with its
clock gated off. The figures are recorded for information. They are not a
target, and the units are reported one by one, not summed to a figure of
the build.

7.1 Activity
------------

``make activity`` compiles the small build with tracing in a folder of its
own under ``build/activity``, so the build of ``make test`` is left
unchanged, and runs the two top-level test cases of the next table in it.
The IQ transmit is the RF transmit with IQ demodulation set in the bank,
with the settings of its test case: the same window, record and
scatterers, and the demodulator's phase increment, decimation and
low-pass taps. As in every top-level test, the power controller gates the
slice clocks, and the demodulator gates its own clock (``u_gate``) while no
IQ record is in it.

.. table:: Activity runs

   ============== ================================================ ====================================================
   Item           RF transmit                                      IQ transmit
   ============== ================================================ ====================================================
   Test case      ``single_transmit`` of ``dv/top/test_top.py``    ``iq24_decimation_2`` of ``dv/top/test_top_iq.py``
   Window         W = 1,024 on 64 channels, F-number 16            the same
   Output         RF24                                             IQ24, D = 2, phase increment 4,096 (2.5 MHz),
                                                                   16 window-method low-pass taps of DC gain 2
   Build          ``gmb_bf64``                                     ``gmb_bf64``
   Span           11,789 cycles (32.7 us)                          11,796 cycles (32.8 us)
   Activity file  ``build/activity/single_transmit.vcd``           ``build/activity/iq24_decimation_2.vcd``
   Span file      ``build/activity/single_transmit.span``          ``build/activity/iq24_decimation_2.span``
   ============== ================================================ ====================================================

Each span runs from the cycle of ``i_trig_valid`` to the first cycle of
``o_irq``, at 2,778 ps a cycle. The traced build records the ports and the
own signals, not those of submodules, of one instance of each unit and of
every clock-gate wrapper (``gmb_clock_gate``) inside the units
(``dv/activity/trace_scopes.vlt``). ``dv/activity/activity.py`` cuts each
dump to its transmit. The activity file starts with the value of every
traced signal at the trigger, so it holds the transmit alone.

Synthesis flattens a port that is an unpacked array in the RTL into one
vector with element 0 at the most significant end, while the trace names
each element apart. The elements are therefore renamed to their bit ranges
in that vector (``i_z[0]`` of ``gmb_slice_acc`` becomes ``i_z[75:57]``).
The span file gives the rising edges of every traced clock port in the
span, and the toggles and high time of the enable of every clock-gate
wrapper.

7.2 Power run
-------------

``make power`` reads, for each unit of ``POWER_UNITS`` and each transmit,
the routed netlist and the parasitics extracted after routing by ``make
pnr``, the unit constraints (``syn/constraints.sdc``) with propagated
clocks, and the typical-corner libraries (TT, 0.7 V, 25 C, RVT cells and
the two fakeram macros). The activity of the unit's instance is read with
``read_vcd -scope`` (``syn/layout/power.tcl``), and ``report_power`` is
written to ``build/power/<transmit>/<unit>.rpt``.
``syn/layout/power_table.py`` reads the reports of both transmits into
``build/power/table.rst`` and fails on a missing report, a missing section
or a line it cannot parse. A unit without a routed netlist, or a missing
activity or span file of either transmit, fails the target.
``POWER_UNITS`` can be given on the command line, so that only the units
laid out on a tree are read.

The timer derives a gated clock from the clock and the duty of the gate's
enable. That enable is formed inside the unit, where the routed netlist
keeps no RTL names, so the timer would estimate it from the unit's inputs
and count a clock that was stopped for the whole transmit as running part
of the time. ``power.tcl`` therefore gives the output of every clock-gate
cell two transitions for each edge that its wrapper passed in the span,
and its enable the traced toggles and duty. A clock-gate cell whose wrapper
is not in the span file fails the run.

A clock defined in the constraints takes its activity from its period, not
from the activity file, so a unit whose clock port is gated would count as
running. Each report therefore holds two power tables. The first has the
360 MHz clock of the constraints (free-running clock). The second has
``i_clk`` defined again with the mean period of its traced edges over the
span, which scales the clock tree and every activity that the timer derives
from the clock (traced clock rate). The two agree for a unit whose clock
port runs in every cycle.

7.3 Results
-----------

Six units were measured, on routed netlists of the sources of release
1.1. The IQ
demodulator and ``gmb_regs`` were laid out on the sources of commit
``8ca24db``, with the changed IQ filter, mixer and register block, and the
other four on earlier sources whose modules are the same. Each passed the
checks of ``make pnr`` with ``SYNTH_LIST=rtl/gmb_bf64.f``, its equivalence
check included (Layout of the Units). Both transmits were then simulated on
the sources of commit ``8ca24db`` by ``make activity``, and the units were
read by

.. code-block:: sh

   make power POWER_UNITS="gmb_delay_gen gmb_corrector gmb_iq_demod gmb_output_dma gmb_regs gmb_sequencer"

The other units of ``POWER_UNITS`` were not read.

The table below gives the power of the six units in both transmits, as
measured by ``make power``. Internal, switching, leakage and total power
are those of the traced clock rate, in uW at the typical corner.

.. table:: Power of the units measured on release 1.1, typical corner

   ============== =========== =========== ============ ============ ========== ========== ======== ========
   Unit           RF internal IQ internal RF switching IQ switching RF leakage IQ leakage RF total IQ total
                  uW          uW          uW           uW           uW         uW         uW       uW
   ============== =========== =========== ============ ============ ========== ========== ======== ========
   gmb_delay_gen      5,461.1     5,457.5      3,054.9      3,051.8        7.0        7.0  8,523.1  8,516.2
   gmb_corrector      1,151.1     1,151.1        351.9        351.9    1,291.9    1,291.9  2,794.9  2,794.9
   gmb_iq_demod       1,686.5     5,140.5        952.5      3,067.4       11.0       10.7  2,650.0  8,218.5
   gmb_output_dma     2,880.1     2,819.8      1,477.6      1,404.5      132.8      132.8  4,490.5  4,357.1
   gmb_regs           3,061.3     3,067.3        826.1        830.1      263.4      263.4  4,150.9  4,160.8
   gmb_sequencer      1,471.4     1,471.4        527.5        527.5        2.3        2.3  2,001.2  2,001.2
   ============== =========== =========== ============ ============ ========== ========== ======== ========

The next table gives, for the same runs, the total with the free-running
clock, the nets with a pin that took its activity from the file, of all
nets of the unit, the share of the unit's pins that did, and the share of
the span's cycles with a rising edge on each traced clock of the instance.
The annotated nets and pins are the same in both transmits.

.. table:: Activity of the units measured on release 1.1

   ============== ============================== ======== ======== ======================= ====== =========== ===========
   Unit           Instance                       RF free  IQ free  Annotated nets          Pins   RF clock    IQ clock
                                                 clock uW clock uW                                running     running
   ============== ============================== ======== ======== ======================= ====== =========== ===========
   gmb_delay_gen  g_slice[3].u_slice.u_delay_gen 10,543.0 10,542.0 430 of 5,843 (7.4 %)    0.21 % i_clk 80 %  i_clk 80 %
   gmb_corrector  u_corrector                     2,794.9  2,794.9 1,459 of 21,750 (6.7 %) 2.22 % i_clk 100 % i_clk 100 %
   gmb_iq_demod   u_iq_demod                      2,650.0  8,218.5 2,620 of 84,435 (3.1 %) 0.90 % i_clk 100 % i_clk 100 %
                                                                                                  iq_clk 0 %  iq_clk 78 %
   gmb_output_dma u_output_dma                    4,490.5  4,357.1 525 of 30,327 (1.7 %)   0.47 % i_clk 100 % i_clk 100 %
   gmb_regs       u_regs                          4,150.9  4,160.8 3,011 of 42,071 (7.2 %) 2.04 % i_clk 100 % i_clk 100 %
   gmb_sequencer  u_sequencer                     2,001.2  2,001.2 763 of 17,756 (4.3 %)   1.18 % i_clk 100 % i_clk 100 %
   ============== ============================== ======== ======== ======================= ====== =========== ===========

The clock gates inside the six units passed the shares of cycles listed
below, each read from its wrapper in the same runs.

.. table:: Clock gates of the units measured on release 1.1

   ============== =========================================== ========== ==========
   Unit           Clock gate                                  RF running IQ running
   ============== =========================================== ========== ==========
   gmb_corrector  u_line_store.u_store.g_gate[0].u_gate            0.0 %      0.0 %
   gmb_corrector  u_line_store.u_store.g_gate[1].u_gate            0.0 %      0.0 %
   gmb_iq_demod   u_gate                                           0.0 %     78.1 %
   gmb_output_dma u_regions.u_line_fifo.g_gate[0].u_gate          13.0 %     13.0 %
   gmb_regs       u_table.g_table[0].u_table.g_gate[0].u_gate      0.0 %      0.0 %
   gmb_regs       u_table.g_table[1].u_table.g_gate[0].u_gate      0.2 %      0.2 %
   ============== =========================================== ========== ==========

The IQ demodulator draws 8,218.5 uW in the IQ transmit, in which its gated
clock ran in 78.1 % of the cycles, and 2,650.0 uW in the RF transmit, in
which the gate passed no edge. The RF figure is that of the logic on the
free-running clock and of the data pins of the gated registers, whose
activity the timer propagates from the unit's inputs. The other units
differ by 3.0 % or less between the two transmits. The line store of the
corrector is not clocked in either transmit, because neither uses overlap
mode.

7.4 All units
-------------

The table below gives the total power of every unit of ``POWER_UNITS``.
The rows marked "release 1.1" are those of section 7.3. The rows marked
"release 1.0" are release 1.0's figures for an RF transmit
(``single_transmit``, 11,776 cycles), measured by ``make power`` on that
release's routed netlists. They were not measured again and have no IQ
figure. Release 1.0 had no clock-gate step, so the clocks of
its RAMs were estimated by the timer.

.. table:: Power of one transmit, every unit, typical corner

   ================= ===================================== ======== ======== ===========
   Unit              Instance                              RF total IQ total Source
                                                           uW       uW
   ================= ===================================== ======== ======== ===========
   gmb_ingress_lane  g_slice[3].u_slice.u_lane              1,038.9 --       release 1.0
   gmb_sample_buffer g_slice[3].u_slice.u_buffer            4,671.5 --       release 1.0
   gmb_delay_gen     g_slice[3].u_slice.u_delay_gen         8,523.1  8,516.2 release 1.1
   gmb_line_engine   g_slice[3].u_slice.g_line[0].u_engine  2,609.5 --       release 1.0
   gmb_slice_acc     g_slice[3].u_slice.u_acc                 504.0 --       release 1.0
   gmb_cascade_node  g_slice[3].u_cascade_node                288.3 --       release 1.0
   gmb_corrector     u_corrector                            2,794.9  2,794.9 release 1.1
   gmb_iq_demod      u_iq_demod                             2,650.0  8,218.5 release 1.1
   gmb_output_dma    u_output_dma                           4,490.5  4,357.1 release 1.1
   gmb_regs          u_regs                                 4,150.9  4,160.8 release 1.1
   gmb_sequencer     u_sequencer                            2,001.2  2,001.2 release 1.1
   gmb_window_ctrl   u_window_ctrl                            866.9 --       release 1.0
   gmb_ingress_front u_ingress_front                        3,041.4 --       release 1.0
   gmb_power_ctrl    u_power_ctrl                           1,023.6 --       release 1.0
   ================= ===================================== ======== ======== ===========

Release 1.0 gave 8,043.1 uW for the delay generator, 2,744.1 uW for the
corrector, 5,452.7 uW for the DMA, 4,612.1 uW for the registers and
2,055.9 uW for the sequencer in its RF transmit. These units changed for
IQ demodulation, and the DMA's line FIFO clock is now taken from the trace,
so the rows of release 1.1 replace those figures.

7.5 Limits
----------

The following limits apply to the figures of sections 7.3 and 7.4.

* Only the ports of a unit and the pins of its clock-gate cells take their
  activity from the file, because the routed netlists keep no internal net
  names of the RTL. Between 1.7 % and 7.4 % of the nets of a measured unit,
  and 0.21 % to 2.22 % of its pins, are annotated. The other pins take the
  activity that the timer propagates from the annotated pins and its
  default activity for the rest, so the internal and switching figures are
  estimates of the timer rather than measurements of the transmit.
* Only six units were measured, on the sources of release 1.1, and
  ``make power`` was not run on the present sources. The other eight rows
  of section 7.4 are release 1.0's RF figures, on that release's sources
  and without the clock-gate step, and no IQ figure exists for them.
* The corrector was measured with its line store inside it, so its
  figures include the store's macros and clock gates, as the unit of
  ``POWER_UNITS`` that holds both (``gmb_artifact_corrector``) does.
* Each unit is laid out with the default values of its parameters.
  ``gmb_power_ctrl`` and ``gmb_delay_gen`` are therefore laid out for 128
  channels and ``gmb_ingress_front`` for eight streams. The ports that the
  small build does not have take default activity, and the elements of
  their array ports land at the low end of the wider vectors (the four
  streams of the small build on streams 4 to 7 of ``gmb_ingress_front``).
  ``gmb_ingress_lane`` and ``gmb_delay_gen`` are laid out as slice 0 and
  read with the activity of slice 3.
* Slice 3 is one of the two slices at the array centre, which are woken
  first, so its units run longer than those of the outer slices.
* The figures cover the units alone. The wires between units, the slice
  clock gates, the slices other than slice 3 and the few registers of
  ``gmb_top`` outside the units are not included.
* The fakeram Liberty files charge a fixed energy at every clock edge of a
  macro and give the macros a fixed leakage. Each macro's clock runs only
  in the cycles of its accesses (section 2.3), so its internal power follows
  the accesses, and the macros' leakage makes up close to half of the
  corrector's total.
* The recording and compute clocks of ``gmb_sample_buffer`` are not
  defined in the unit constraints, so their nets follow the activity file
  as data nets.
* One transmit of each kind is read. The IQ figures hold for IQ24 at
  D = 2 and the taps of its test case. Other decimations and the IQ16
  layout were not read.
