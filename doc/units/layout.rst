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
with no design-rule violation, every register is reached by a clock, the
setup and hold slacks are zero or positive at the slow (WC) and the fast
(BC) corner at 360 MHz, and the equivalence check of the routed netlist
passes. The Result column of the tables gives the layout alone, and the
equivalence is given in section 3.3.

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
without a wire. The rows of ``gmb_sample_buffer`` and ``gmb_delay_gen``
were measured with the constraints of section 1.1 as they now stand. The
other rows were measured before the recording and compute clocks were
added, which change nothing in a unit without those ports.

.. table:: Units laid out at 2,778 ps

   ================= ====== ====== ======== ======== ======= ======== ======= ========= ======== ======
   Unit               Cells Macros Area um2 WC setup WC hold BC setup BC hold Route DRC Unrouted Result
   ================= ====== ====== ======== ======== ======= ======== ======= ========= ======== ======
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
   gmb_sample_buffer 28,816      3  8,075.0   621.29   29.87   850.87    0.24         0        0 met
   gmb_offset_gen    33,356      0  4,494.0   609.61   35.59 1,479.25    2.67         0        0 met
   gmb_delay_gen     56,418      0  7,503.0   545.67   30.98   893.66    3.34         0        0 met
   ================= ====== ====== ======== ======== ======= ======== ======= ========= ======== ======

Every unit meets its targets. The sample buffer is now timed on all three
of its clocks, and its final report counts no register clock pin without a
clock. Its 5,648 registers on the recording and compute clocks made the
hold repair after clock-tree synthesis stop at its limit of 4,916 buffers
(3,557 endpoints failing, the worst at -44 ps in ``u_scheduler.u_base``),
and the repairs after routing closed the rest, to 0.24 ps at the fast
corner. The second run of ``gmb_delay_gen``
gave the same figures as the first.

3.2 Slice
---------

The slice was laid out whole by

.. code-block:: sh

   make pnr SYNTH_TOP=gmb_slice SYNTH_LIST=rtl/gmb_bf64.f NPROC=3

with its parameters at their defaults. The table below gives its three
runs. The first run, with the settings of every unit, ended at -0.89 ps of hold
at the fast corner on one endpoint of the read scheduler
(``u_buffer.u_scheduler.b_position_r[3][15]`` to ``c_position_r[3][15]``,
an inverter and an ``AO32x1`` behind the compute clock gate). The second
run keeps 10 ps in hand in the hold repair (section 3.6) and meets every
layout target. The third run repeats the second on the RTL in which the
read scheduler is split into ``gmb_read_base``, ``gmb_read_address`` and
``gmb_read_issue``, and its row is read by ``make pnr-results``. The rows
of the first two runs were read by the same script before the next run
replaced them.

.. table:: Slice laid out at 2,778 ps

   ============== ======= ====== ======== ======== ======= ======== ======= ========= ======== ======
   Run              Cells Macros Area um2 WC setup WC hold BC setup BC hold Route DRC Unrouted Result
   ============== ======= ====== ======== ======== ======= ======== ======= ========= ======== ======
   no hold margin 115,460      3 19,371.0   513.66   45.34   855.69   -0.89         0        0 missed
   10 ps margin   120,228      3 19,912.0   490.03   63.16   832.42    5.53         0        0 met
   split RTL      119,573      3 19,898.0   466.92   55.06   803.64    6.92         0        0 met
   ============== ======= ====== ======== ======== ======= ======== ======= ========= ======== ======

Synthesis gave 83,289 cells, 18,891 of them registers, with the two clock
gates and three ``fakeram_256x128`` macros, in each run. In the third run
clock-tree synthesis traced ``i_clk`` through both gates to 18,894 sinks.
The hold repair after it stopped at its limit of 18,396 buffers with
17,855 endpoints failing, and the repair after global routing inserted
13,950 more. The layout holds 34,231 repair buffers in all. The slowest
path at the slow corner runs in ``u_delay_gen.u_recursion``
(``start_residue_r`` to ``sum_r``). The third run took 272 s in the flow
with a peak of 1.6 GB, on a machine far less loaded than for the second
(1,415 s).

3.3 Equivalence
---------------

The equivalence check that ``make pnr`` runs after the layout proved the
routed netlist of every unit of section 3.1 but ``gmb_delay_gen`` equal to
its RTL, with the macros compared at their pins. The check leaves the
registers free rather than paired one to one and takes the RTL from any
power-up state, so it says nothing on reset values. The sample buffer,
with its three clocks, is checked with the control rule off, so glitches
and crossings between its clocks are not checked. Its routed netlist of
section 3.1 was proved equal in under a minute.

The equivalence of ``gmb_delay_gen`` is still open. The table below gives
the runs made to decide it, each with a wall budget of 3,600 s on the
shared machine. None found a difference at a port, and none ended in a
proof.

.. table:: Equivalence runs of gmb_delay_gen

   ======================================== ============================ ====================
   Target                                   Check                        Result
   ======================================== ============================ ====================
   ``make equiv``                           RTL against the synthesized  no answer at 3,535 s
                                            netlist, any power-up state
   ``make pnr-equiv EQUIV_RESET=i_rst_n``   RTL against the routed       no answer at 3,592 s
                                            netlist, from two ticks of
                                            reset
   ``make pnr-dsec``                        routed against synthesized   no answer at 3,600 s
                                            netlist, ABC ``dsec``
   ======================================== ============================ ====================

Both runs of the checker ended with no relation found between the
registers. With the reset named, it left 322 registers of the RTL without
a partner, among them 117 merged, 114 constant and 25 not found in the
netlist. Its simulation runs showed 206 points that differ with registers
paired by name or behaviour, but no difference at a port. A second run of
ABC on the same files with retiming off (``dsec -r -m``), started by
hand, gave no answer at 2,400 s either. The checker proposes to let
registers that no reset sets take their value after the reset
(``unset_registers: chosen_after_reset``), which was not run. The ABC
check compares two gate netlists with the same registers, so a proof
there, with ``make equiv`` on the synthesized netlist, would decide the
routed netlist too.

The equivalence check of the routed slice, run by ``make pnr`` after the
second layout, gave no answer at 3,548 s (2.7 GB) for the same reason, with
482 registers of the RTL left without a partner. It found no difference at
a port. The same check after the third layout was stopped unfinished at
the end of the work, after about ten minutes. The equivalence of the slice is open, and it holds the delay
generator, whose own check is open too.

3.4 Fast-corner arcs of XNOR2x2 and XOR2x2
------------------------------------------

The fast-corner library gives ``XNOR2x2`` and ``XOR2x2`` three timing arcs
from each input to ``Y``: a positive-unate and a negative-unate arc, each
under a condition on the other input, and a non-unate arc under no
condition. The slow-corner library has only the two conditioned arcs. The
flow links the slow-corner cells and maps the arcs of each corner onto
theirs, so at the fast corner the non-unate arc has no place and is passed
by (warning STA-1122 in every final report, which names the A input, but
the B input is passed by alike). Each edge from input to output is still
timed at the fast corner by one of the two conditioned arcs, with the
fast-corner tables.

The arc that is passed by can be faster than the conditioned arc of the
same edges. Compared point by point, the delay tables of the fast-corner
library (``asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120``) put it at most 5.6 ps
ahead from A rising to Y falling and 6.2 ps from B rising to Y falling for
``XNOR2x2``, and 0.4 ps and 0.5 ps for ``XOR2x2``. A hold path through one
of these cells can therefore arrive up to about 6 ps earlier than the flow
reports, so a fast-corner hold slack under 6 ps does not prove hold on
paths through them. ``make pnr`` now times hold once more with the
fast-corner cells linked alone (``syn/layout/fast_hold.tcl``), where every
arc is timed. The table below gives that check for the runs of this
datasheet, as written by ``make pnr-fast-hold``, with the count of
``XNOR2x2`` and ``XOR2x2`` cells and the worst hold slack of the paths
through them.

.. table:: Fast-corner hold with every arc, in ps

   ====================== ======== ========= ========== ============
   Unit                   Flow, BC Every arc XNOR2x2,   Every arc,
                          hold     hold      XOR2x2     through them
   ====================== ======== ========= ========== ============
   ``gmb_sample_buffer``      0.24      0.24         49       157.93
   ``gmb_delay_gen``          3.34      3.34         72        21.79
   ``gmb_slice``, first      -0.89     -0.89        228         8.30
   ``gmb_slice``, second      5.53      5.53        228        13.14
   ``gmb_slice``              6.92      6.92        228        12.28
   ====================== ======== ========= ========== ============

In these runs the skipped arc hides no hold path. The worst path through
the cells with the extra arc keeps at least 8.30 ps, and the worst hold
slack of each unit is the same with every arc as in the flow. The units of
section 3.1 that were not laid out again were not checked this way. Seven
of them end under 6.2 ps of fast-corner hold (``gmb_ingress_front``,
``gmb_regs``, ``gmb_corrector``, ``gmb_output_dma``, ``gmb_slice_acc``,
``gmb_sqrt_engine`` and ``gmb_offset_gen``), so their hold through these
cells is open until they are laid out again.

3.5 Hold repair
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
   ``gmb_sample_buffer``      20,973     7,299 yes
   ``gmb_offset_gen``         25,132     7,689 yes
   ``gmb_delay_gen``          41,737    13,390 yes
   ``gmb_slice``              83,289    34,231 yes
   ===================== =========== ========= =================

Where the hold repair after clock-tree synthesis stopped at its buffer
limit, the repairs after global and detailed routing closed the rest. The
worst case was ``gmb_corrector``, which started that repair at -322 ps
(``u_plan.store_sine_r``) with 1,843 endpoints failing. In
``gmb_ingress_front`` 4,141 endpoints failed by up to -22 ps, the worst of
them in the stream hold registers (``hold_r``).

3.6 Unit settings
-----------------

Three units needed a setting of their own, and all are in
``syn/layout/config.mk``.

* ``gmb_regs`` failed the floorplan at 40 % utilization, because its two
  ``fakeram7_2048x39`` macros (166.6 um tall) did not fit in a core of
  154 um. It is laid out at 25 %.
* ``gmb_corrector`` ended at -0.18 ps of hold at the fast corner (one
  endpoint, ``s4_entry_r`` to ``s5_entry_r``) with no margin. Its hold
  repair keeps 10 ps in hand (``HOLD_SLACK_MARGIN``), and the table gives
  that run.
* ``gmb_slice`` ended at -0.89 ps of hold at the fast corner with no
  margin (section 3.2). Its hold repair keeps 10 ps in hand too.

3.7 Small build
---------------

The small build was laid out whole once, by ``make pnr SYNTH_TOP=gmb_bf64
NPROC=3``, to be stopped past 10 GB of its own memory or 60 minutes, or
when less than 1.5 GB of the shared memory of the machine was left free.
Synthesis gave 762,245 cells, 169,194 of them registers, in 6 minutes with
a peak of 3.7 GB, and by its estimate of the layout met the clock with
15 ps to spare. The layout ran the floorplan, the macro placement and the
first placement steps, and had taken 160 iterations of global placement
(overflow 0.19) when the free memory of the machine fell below 1.5 GB,
23 minutes after the start. The run was stopped there, with a peak of
5.8 GB of its own. No timing after placement was reached.

4 Limits
========

The figures hold for the sources and constraints they were measured on
and must be measured again after a change. The following checks were not
run or are weaker than they look.

* Each unit and the slice are laid out alone against the port budgets of
  section 1.1. Neither build has been laid out, so paths between slices
  and the units around them are not timed after layout. The layout of
  ``gmb_bf64`` whole was started once and stopped in global placement
  (section 3.7).
* The sample buffer alone times its three clock ports as one synchronous
  group, each with a tree of its own. In the slice the three clocks share
  one root, and the slice row is the figure for that case.
* The rows of ``gmb_power_ctrl`` and ``gmb_ingress_front`` were measured on
  their latest RTL. The other rows of units that were not laid out again
  were measured before the latest changes to ``gmb_sync_fifo`` and
  ``gmb_line_engine``, which add and change assertions only.
* The routed netlists of ``gmb_delay_gen`` and ``gmb_slice`` are not
  proved equal to their RTL (section 3.3).
* The fast-corner hold of the units that were not laid out again is not
  checked with every arc of ``XNOR2x2`` and ``XOR2x2`` (section 3.4).
* The router's own rule check is the only design-rule check. There is no
  sign-off deck for ASAP7 in the flow, and the fakeram macros have no GDS
  view, so neither DRC nor LVS of the merged GDS was run.
* Power, IR drop and antenna figures are in the flow's reports but were not
  judged against a target.
