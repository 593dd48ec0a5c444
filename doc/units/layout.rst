.. ============================================================================
.. layout.rst  Layout of the units at 360 MHz
.. ============================================================================

=====================
Layout of the Units
=====================

1 Design
========

The full builds are far larger than one layout run can take, so the design
is laid out unit by unit. Each unit is synthesized alone at the slow corner
of the ASAP7 libraries, placed and routed by the stock ASAP7 flow on the
router from that netlist, and the routed netlist is then proved equal to the
unit's RTL. The slice (``gmb_slice``) is also laid out whole, with its
ingress lane, sample buffer, delay generator, four line engines, slice
accumulator, two clock gates and three buffer macros. Every unit uses the
same constraints (``syn/constraints.sdc``) and the same settings
(``syn/layout/config.mk``), but for the units of section 3.6.

A unit meets its targets when every signal net is routed, the router ends
with no design-rule violation, the setup and hold slacks are zero or
positive at the slow (WC) and the fast (BC) corner at 360 MHz, and the
equivalence check of the routed netlist passes.

1.1 Constraints
---------------

The table below gives the clock and port constraints that every unit is
laid out against. Times are in ps.

.. table:: Constraints

   ======================== ========= ============================================
   Constraint               Value     Note
   ======================== ========= ============================================
   Clock period             2,778     360 MHz
   Clock uncertainty        50        setup and hold
   Input delay, maximum     833       30 % of the period
   Input delay, minimum     150       register of the neighbouring unit
   Output delay, maximum    833       30 % of the period
   Output delay, minimum    -20       hold margin at the capturing register
   ======================== ========= ============================================

The minimum input delay stands for a launching register in the
neighbouring unit, which sits at the end of a clock tree like the unit's
own. It is about 100 ps of insertion delay and 50 ps of clock-to-output
delay. With the earlier 40 ps, every input of ``gmb_cascade_node`` failed
hold after clock-tree synthesis (worst -52 ps, 297 endpoints), because the
capturing register sits one insertion delay behind the edge that the input
delay is measured from.

The sample buffer laid out alone takes its recording and compute clocks on
the ports ``i_record_clk`` and ``i_compute_clk``. Both get a clock of the
core period with the uncertainty and transition of ``i_clk``, and the three
clocks are timed against one another as one synchronous group. In a slice
the same two clocks leave the clock gates on ``i_clk``. Synthesis and the
timer of the layout both carry ``i_clk`` through the gate cell
(``ICGx1_ASAP7_75t_R``) to the registers behind it, so the slice needs no
generated clock. Synthesis of the slice names no register without a clock,
and its slowest path (``u_delay_gen.u_recursion``) lies behind the compute
gate. The port budgets and the uncertainty are the same for every unit,
the slice and the builds.

The reset is one unbuffered net of very high fan-out until placement
buffers it. The floorplan repair therefore times data pins only
(``syn/layout/floorplan_pre.tcl``), and the reset is timed again from
placement on (``syn/layout/floorplan_post.tcl``).

1.2 Settings
------------

The table below gives the layout settings that differ from the flow's
defaults.

.. table:: Layout settings

   ============================ ===================================================
   Setting                      Value
   ============================ ===================================================
   ``CORNERS``                  WC and BC, the macros' libraries in both
   ``CORE_UTILIZATION``         40 %
   ``PLACE_DENSITY``            0.55
   ``TNS_END_PERCENT``          100
   ``PLACE_PINS_ARGS``          pins on every track of the edge
   ``MACRO_PLACE_HALO``         2 um by 2 um
   ``ADDITIONAL_LEFS``, libs    ``fakeram_256x128`` and ``fakeram7_2048x39``
   ``GDS_ALLOW_EMPTY``          the fakeram macros, which have no GDS view
   ============================ ===================================================

A unit alone has far more ports for its size than a block with pads.
``gmb_window_ctrl`` has 1,758 pins, which did not fit on every second track
of its edge, so the pins take every track. The macros are placed by the
flow's macro placer with no further setting.

2 Commands
==========

Each unit is laid out by

.. code-block:: sh

   make pnr SYNTH_TOP=gmb_cascade_node SYNTH_LIST=rtl/gmb_bf64.f NPROC=3

with the unit in ``SYNTH_TOP``. The target synthesizes the unit, runs the
layout in ``build/pnr/<unit>``, fails on a missing report, a negative
slack, a routing violation or an unrouted net, and then runs the
equivalence check of the routed netlist. ``make pnr-equiv`` repeats that
check alone on the routed netlist, also where the layout missed.
``make pnr-results`` reads the reports of every unit under ``build/pnr``
into the table of section 3, and fails on a missing report or section and
on a line it cannot parse.

After the layout checks, ``make pnr`` times hold at the fast corner once
more with every arc of the fast-corner cells (section 3.4) and fails on a
negative slack. ``make pnr-fast-hold`` runs that step alone on a routed
unit. ``make pnr-dsec`` proves the routed netlist equal to the synthesized
netlist of the same run (section 3.3).

The final report stage writes ``6_figures.rpt`` with the worst setup and
hold slack of each corner, the count of register clock pins that no clock
reaches, the count of logic cells and macros, and the count of signal nets
without a wire (``syn/layout/final_figures.tcl``). A unit with a register
that no clock reaches is given as partly timed, and ``make pnr`` fails on
it.
The routing violations are the count of the last pass of the detailed
router, and the area is the flow's design area, which includes the tap
cells and the macros but not the fill cells.

3 Results
=========

3.1 Units
---------

The table below gives the figures of each unit as laid out by ``make pnr``
with ``SYNTH_LIST=rtl/gmb_bf64.f`` and ``NPROC=3``, and read by
``make pnr-results``. Cells are the logic cells of the routed unit, clock
and repair buffers included, without fill and tap cells. Slacks are the
worst of the unit at each corner, in ps, from the parasitics extracted
from the routed wires. Route DRC is the violation count of the last
detailed-route pass, and unrouted nets are signal nets of two or more pins
without a wire.

.. table:: Units laid out at 2,778 ps

   ================= ====== ====== ======== ======== ======= ======== ======= ========= ======== ============
   Unit               Cells Macros Area um2 WC setup WC hold BC setup BC hold Route DRC Unrouted Result
   ================= ====== ====== ======== ======== ======= ======== ======= ========= ======== ============
   gmb_cascade_node   2,088      0    273.0   492.63   26.44 1,204.95    7.47         0        0 met
   gmb_power_ctrl     5,203      0    632.0   622.23   50.53   960.33    7.24         0        0 met
   gmb_window_ctrl    7,751      0    960.0   817.71   56.54   944.58    6.61         0        0 met
   gmb_line_store     4,912     10 34,596.0   582.93   81.49   914.36   12.42         0        0 met
   gmb_sequencer     16,822      0  2,184.0   693.65   22.00   918.45    6.25         0        0 met
   gmb_ingress_front 22,918      0  2,775.0   982.37   19.29 1,022.61    2.57         0        0 met
   gmb_regs          25,425      2 10,032.0   526.90   31.29   831.56    3.11         0        0 met
   gmb_corrector     19,241     10 36,328.0   393.25   57.99 1,242.43    0.89         0        0 met
   gmb_output_dma    26,253      1  4,718.0   804.75   37.83   960.04    5.83         0        0 met
   gmb_record_check   8,808      0  1,150.0   829.65   28.72 1,464.09    6.95         0        0 met
   gmb_slice_acc      1,928      0    247.0   608.55   68.12   992.28    5.09         0        0 met
   gmb_line_engine    5,386      0    690.0   615.82   41.40   947.03    7.65         0        0 met
   gmb_sqrt_engine    7,175      0    954.0 1,128.01   32.24 1,749.16    3.10         0        0 met
   gmb_sample_buffer 22,758      3  7,555.0   612.18   71.15   845.13   51.38         0        0 partly timed
   gmb_offset_gen    33,356      0  4,494.0   609.61   35.59 1,479.25    2.67         0        0 met
   gmb_delay_gen     56,418      0  7,503.0   545.67   30.98   893.66    3.34         0        0 met
   ================= ====== ====== ======== ======== ======= ======== ======= ========= ======== ============

Every unit but ``gmb_sample_buffer`` meets its targets. The sample buffer
has three clock ports (``i_clk``, ``i_record_clk`` and ``i_compute_clk``)
and the constraints create a clock on ``i_clk`` only. Its 5,648 register
pins on the other two clocks, the read scheduler among them, are
therefore not timed in the unit alone, and its slacks cover the ``i_clk``
registers only. ``make pnr-results`` prints met for it, because the
reports it reads do not count unclocked registers, so the table gives
partly timed instead.

The equivalence check that ``make pnr`` runs after the layout proved the
routed netlist of each unit in the table but ``gmb_delay_gen`` equal to
its RTL, with the macros compared at their pins. The check of
``gmb_delay_gen`` (56,418 cells) had not ended after 17 minutes and was
stopped, so its equivalence is open. For ``gmb_cascade_node`` and
``gmb_sample_buffer`` it was run by ``make pnr-equiv`` on the same routed
netlist. The sample buffer, with its three clocks, is checked with the
control rule off, so glitches and crossings between its clocks are not
checked. The check leaves the
registers free rather than paired one to one and takes the RTL from any
power-up state, so it says nothing on reset values.

3.2 Hold repair
---------------

The table below compares the cells of the synthesized netlist, from the
synthesis log that ``make pnr`` writes, with the repair buffers that the
layout added, from the flow's metrics of the final stage. Most of them
fix hold. In the four units whose logs were counted, the hold repairs
inserted 454 of the 626 buffers of ``gmb_cascade_node``, 5,547 of 9,740
in ``gmb_ingress_front``, 7,604 of 8,901 in ``gmb_corrector`` and 12,633
of 13,390 in ``gmb_delay_gen``. Every register-to-register path must cover
the 50 ps clock uncertainty and the skew of the tree, and the ports must
cover the minimum delays of section 1.1.

.. table:: Repair buffers

   ===================== =========== ========= =================
   Unit                  Synthesized Repair    Hold repair limit
                         cells       buffers   reached after CTS
   ===================== =========== ========= =================
   ``gmb_cascade_node``        1,430       626 no
   ``gmb_power_ctrl``          3,703     1,374 no
   ``gmb_window_ctrl``         4,567     3,128 yes
   ``gmb_line_store``          1,578     3,015 no
   ``gmb_sequencer``          12,919     3,557 no
   ``gmb_ingress_front``      12,866     9,740 yes
   ``gmb_regs``               21,153     3,621 no
   ``gmb_corrector``           9,692     8,901 yes
   ``gmb_output_dma``         20,817     5,053 no
   ``gmb_record_check``        6,913     1,750 no
   ``gmb_slice_acc``           1,245       648 yes
   ``gmb_line_engine``         4,277       983 no
   ``gmb_sqrt_engine``         5,117     1,931 yes
   ``gmb_sample_buffer``      21,104     1,067 no
   ``gmb_offset_gen``         25,132     7,689 yes
   ``gmb_delay_gen``          41,737    13,390 yes
   ===================== =========== ========= =================

Where the hold repair after clock-tree synthesis stopped at its buffer
limit, the repairs after global and detailed routing closed the rest. The
worst case was ``gmb_corrector``, which started that repair at -322 ps
(``u_plan.store_sine_r``) with 1,843 endpoints failing. In
``gmb_ingress_front`` 4,141 endpoints failed by up to -22 ps, the worst of
them in the stream hold registers (``hold_r``).

3.3 Unit settings
-----------------

Two units needed a setting of their own, and both are in
``syn/layout/config.mk``.

* ``gmb_regs`` failed the floorplan at 40 % utilization, because its two
  ``fakeram7_2048x39`` macros (166.6 um tall) did not fit in a core of
  154 um. It is laid out at 25 %.
* ``gmb_corrector`` ended at -0.18 ps of hold at the fast corner (one
  endpoint, ``s4_entry_r`` to ``s5_entry_r``) with no margin. Its hold
  repair keeps 10 ps in hand (``HOLD_SLACK_MARGIN``), and the table gives
  that run.

4 Limits
========

The figures hold for the sources and constraints they were measured on
and must be measured again after a change. The following checks were not
run or are weaker than they look.

* Each unit is laid out alone against the port budgets of section 1.1.
  Neither build nor the slice has been laid out, so paths between units
  are not timed after layout.
* The recording and compute clock domains of ``gmb_sample_buffer`` are not
  timed (section 3.1).
* The routed netlist of ``gmb_delay_gen`` is not proved equal to its RTL
  (section 3.1).
* The rows of ``gmb_power_ctrl`` and ``gmb_ingress_front`` were measured on
  their latest RTL. The other rows were measured before the latest changes
  to ``gmb_sync_fifo`` and ``gmb_line_engine``, which add and change
  assertions only.
* The fast-corner library gives ``XNOR2x2`` and ``XOR2x2`` a non-unate arc
  from A to Y that the slow-corner cells lack, and the timer skips that arc
  at the fast corner. The final reports warn on it in every unit (from 2
  cells in ``gmb_cascade_node`` to 264 in ``gmb_output_dma``). The
  positive and negative unate arcs of these cells are timed.
* The router's own rule check is the only design-rule check. There is no
  sign-off deck for ASAP7 in the flow, and the fakeram macros have no GDS
  view, so neither DRC nor LVS of the merged GDS was run.
* Power, IR drop and antenna figures are in the flow's reports but were not
  judged against a target.
