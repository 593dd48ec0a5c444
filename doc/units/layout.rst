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

The delay generator and the slice are laid out in hierarchical form. Their
parts stay separate modules through synthesis and layout, with the names and
ports of the RTL, and the routed netlist is proved part by part (section
3.3). The parts kept are given in the table below. The other units are laid
out flat and proved whole.

.. table:: Parts kept in the hierarchical layouts

   ================= ===================================================================
   Unit              Parts kept
   ================= ===================================================================
   ``gmb_delay_gen`` ``gmb_depth_start``, ``gmb_tx_recursion``, ``gmb_aperture_weight``,
                     ``gmb_sync_fifo`` (the output queue), ``gmb_offset_gen`` and its
                     ``gmb_knot_schedule``, ``gmb_radicand``, ``gmb_sqrt_engine`` and
                     ``gmb_offset_interp``
   ``gmb_slice``     ``gmb_ingress_lane``, ``gmb_sample_buffer``, ``gmb_delay_gen`` with
                     the parts above, ``gmb_line_engine``, ``gmb_slice_acc``, and every
                     ``gmb_sync_fifo`` in them
   ================= ===================================================================

A unit meets its targets when every signal net is routed, the router ends
with no design-rule violation, every register is reached by a clock, the
setup and hold slacks are zero or positive at the slow (WC) and the fast
(BC) corner at 360 MHz, the fast-corner hold with every arc of the cells is
zero or positive (section 3.4), and the equivalence check of the routed
netlist passes.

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

.. list-table:: Layout settings
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - ``CORNERS``
     - WC and BC, the macros' libraries in both
   * - ``CORE_UTILIZATION``
     - 40 %
   * - ``PLACE_DENSITY``
     - 0.55
   * - ``TNS_END_PERCENT``
     - 100
   * - ``PLACE_PINS_ARGS``
     - pins on every track of the edge
   * - ``MACRO_PLACE_HALO``
     - 2 um by 2 um
   * - ``ADDITIONAL_LEFS``, libs
     - ``fakeram_256x128`` and ``fakeram7_2048x39``
   * - ``GDS_ALLOW_EMPTY``
     - the fakeram macros, which have no GDS view
   * - ``SYNTH_HIERARCHICAL``, ``OPENROAD_HIERARCHICAL``
     - 1 for a unit whose parts are kept (section 1)

A unit alone has far more ports for its size than a block with pads.
``gmb_window_ctrl`` has 1,758 pins, which did not fit on every second track
of its edge, so the pins take every track. The macros are placed by the
flow's macro placer with no further setting.

The parts kept are named by ``KEEP_<unit>`` in the Makefile, which ``make
synth`` keeps as modules and passes to the flow as ``SYNTH_KEEP_MODULES``.
``SYNTH_KEEP=`` on the command line lays the unit out flat. For such a unit
the floorplan hook also sources a router setting that keeps the ports of
every kept module through all steps, so that buffers, clock trees and new
logic stay on one side of each port (``tools/README.rst``).

2 Commands
==========

Every unit of the list below is laid out by

.. code-block:: sh

   make pnr NPROC=3

which runs each unit in turn from ``rtl/gmb_bf64.f`` (``PNR_LIST``). The
units are those of ``PNR_UNITS`` in the Makefile: ``gmb_cascade_node``,
``gmb_power_ctrl``, ``gmb_window_ctrl``, ``gmb_line_store``,
``gmb_sequencer``, ``gmb_ingress_front``, ``gmb_regs``, ``gmb_corrector``,
``gmb_output_dma``, ``gmb_record_check``, ``gmb_slice_acc``,
``gmb_line_engine``, ``gmb_sqrt_engine``, ``gmb_sample_buffer``,
``gmb_offset_gen``, ``gmb_delay_gen`` and ``gmb_slice``. ``PNR_JOBS`` runs
that many units side by side (1 by default) where the memory allows, and
``PNR_UNITS`` on the command line takes a shorter list. Each unit's output
is in ``build/pnr/<unit>.log``. A unit that fails does not stop the others.
At the end the target writes the table of every unit to
``build/pnr/results.rst`` and fails if any unit failed.

One unit is laid out by

.. code-block:: sh

   make pnr SYNTH_TOP=gmb_cascade_node SYNTH_LIST=rtl/gmb_bf64.f NPROC=3

For each unit the target synthesizes it, runs the layout in
``build/pnr/<unit>``, and then runs three checks, each to its end whatever
the others give. The layout check fails on a missing report, a negative
slack, a routing violation or an unrouted net. The fast-corner hold check
(``make pnr-fast-hold``) times hold once more with every arc of the
fast-corner cells (section 3.4). The equivalence check proves the routed
netlist equal to the unit's RTL. The outcome of each is written to
``build/pnr/<unit>/checks.txt``, and the unit fails if any check fails.

``make pnr-equiv`` repeats the equivalence check alone on a routed unit, also
where the layout missed, and writes its outcome into the same file.
``make pnr-results`` reads the reports of every unit under ``build/pnr``
into the table of section 3, and fails on a missing report or section and
on a line it cannot parse. ``make pnr-dsec`` proves the routed netlist
equal to the synthesized netlist of the same run (section 3.3).

The final report stage writes ``6_figures.rpt`` with the worst setup and
hold slack of each corner, the count of register clock pins that no clock
reaches, the count of logic cells and macros, and the count of signal nets
without a wire (``syn/layout/final_figures.tcl``). A unit with a register
that no clock reaches is given as partly timed, and ``make pnr`` fails on
it. The routing violations are the count of the last pass of the detailed
router, and the area is the flow's design area, which includes the tap
cells and the macros but not the fill cells.

3 Results
=========

Every unit of ``PNR_UNITS`` and the slice were laid out on the sources that
this document is committed with, by ``make pnr SYNTH_TOP=<unit>
SYNTH_LIST=rtl/gmb_bf64.f`` or by ``make pnr`` with a shorter
``PNR_UNITS`` list, two units side by side (``PNR_JOBS=2``) with two
threads each (``NPROC=2``), on a machine shared with tests, syntheses and
proofs. ``gmb_ingress_lane``, which is not in ``PNR_UNITS``, keeps its row
of release 1.1. The delay generator, the output DMA and the window
controller were laid out twice. The first run of the delay generator missed
hold at the fast corner by 1.29 ps on four endpoints and its routed knot
schedule was not equivalent, that of the output DMA missed hold by 0.58 ps,
and that of the window controller stopped in pin placement, because its
5,655 pins did not fit the edge of a core at 40 % utilization. The second
runs keep 10 ps in hand in the hold repair of the delay generator and the
output DMA, give the window controller a core at 30 %, and keep the logic
of the delay generator's parts behind outputs that the unit does not read
(section 3.3).

3.1 Units
---------

The table below gives the figures of each unit as read by ``make
pnr-results``. Cells are the logic cells of the routed unit, clock and
repair buffers included, without fill and tap cells. Slacks are the worst
of the unit at each corner, in ps, from the parasitics extracted from the
routed wires. Route DRC is the violation count of the last detailed-route
pass, and unrouted nets are signal nets of two or more pins without a wire.
Every arc is the fast-corner hold of section 3.4, and Equivalence the check
of section 3.3.

.. table:: Units laid out at 2,778 ps

   ================= ======= ====== ========= ======== ======= ======== ======= ========= ======== ========= ====== ===========
   Unit              Cells   Macros Area um2  WC setup WC hold BC setup BC hold Route DRC Unrouted Every arc Result Equivalence
   ================= ======= ====== ========= ======== ======= ======== ======= ========= ======== ========= ====== ===========
   gmb_cascade_node    3,631      0     461.0   398.06   37.48 1,160.41    7.67         0        0      7.67 met    proved
   gmb_power_ctrl      8,413      0   1,050.0   726.76   38.94   963.48    6.65         0        0      6.65 met    proved
   gmb_window_ctrl    25,547      0   2,845.0   841.71   13.00   954.27   -3.66         0        0     -3.66 missed proved
   gmb_line_store     13,433     40 137,582.0    -8.84   65.92   763.29   30.18         0        0     30.18 missed proved
   gmb_sequencer      49,933      0   6,456.0   224.36   24.30   870.54    3.91         0        0      3.91 met    proved
   gmb_ingress_front  24,108      0   2,809.0   963.63   21.79 1,012.72    2.77         0        0      2.77 met    proved
   gmb_regs           42,117      4  14,837.0   891.97   27.59   976.99    4.32         0        0      4.32 met    proved
   gmb_corrector     stopped in clock-tree synthesis, hold repair at its buffer limit (24,941 buffers)
   gmb_output_dma    111,675      4  19,315.0   392.82   26.05   811.62    3.01         0        0      3.01 met    proved
   gmb_record_check    9,128      0   1,203.0   871.01   28.49 1,463.53    6.39         0        0      6.39 met    proved
   gmb_slice_acc       1,932      0     248.0   619.97   65.39   992.26    4.83         0        0      4.83 met    proved
   gmb_line_engine     5,505      0     705.0   700.95   42.61   947.93    7.68         0        0      7.68 met    proved
   gmb_sqrt_engine     7,175      0     954.0 1,128.01   32.24 1,749.16    3.10         0        0      3.10 met    proved
   gmb_sample_buffer  30,073      3   8,243.0   631.53   31.87   855.69    1.02         0        0      1.02 met    proved
   gmb_offset_gen     33,841      0   4,528.0   633.21   35.73 1,584.13    1.65         0        0      1.65 met    proved
   gmb_delay_gen      60,019      0   7,881.0   521.68   20.68   903.00    7.34         0        0      7.34 met    failed
   gmb_ingress_lane    7,008      0     922.0   825.46   60.19 1,376.61    9.54         0        0      9.54 met    proved
   gmb_iq_demod       77,401      0  10,037.0   747.49   33.25 1,596.55    6.10         0        0      6.10 met    proved
   ================= ======= ====== ========= ======== ======= ======== ======= ========= ======== ========= ====== ===========

Four units miss a layout target on the sources that ship (K92). The
window controller misses hold at the fast corner by 3.66 ps, the line
store setup at the slow corner by 8.84 ps, and the corrector stops in the
hold repair after clock-tree synthesis. The routed delay generator meets
every timing target, but its knot schedule is not proved equal to its RTL
(section 3.3). The units that the four-line depth floor, rule V21 and the
full-width transmit index changed, the delay generator, the slice, the
power controller, the record check and the sequencer, meet every timing
target.

3.2 Slice
---------

The slice was laid out whole by

.. code-block:: sh

   make pnr SYNTH_TOP=gmb_slice SYNTH_LIST=rtl/gmb_bf64.f NPROC=3

with its parameters at their defaults and ``NPROC=2`` on the sources that
ship. The first run, with the delay generator's parts pruned of the logic
behind unread outputs, met every timing target, and its knot schedule and
offset interpolator were not proved. The second run keeps that logic
(section 3.3). The rows of the earlier runs, on earlier trees, are left
out.

.. table:: Slice laid out at 2,778 ps

   ============== ======= ====== ======== ======== ======= ======== ======= ========= ======== ======
   Run              Cells Macros Area um2 WC setup WC hold BC setup BC hold Route DRC Unrouted Result
   ============== ======= ====== ======== ======== ======= ======== ======= ========= ======== ======
   first          118,618      3 19,691.0    40.73   48.68   792.84    1.31         0        0 met
   second         122,904      3 20,222.0   204.76   44.84   788.56    2.28         0        0 met
   ============== ======= ====== ======== ======== ======= ======== ======= ========= ======== ======

The second run meets every layout target with 2.28 ps at the fast corner
with every arc and 204.76 ps of setup at the slow corner. Its parts were
proved as section 3.3 gives.

3.3 Equivalence
---------------

The equivalence check that ``make pnr`` runs after the layout proved the
routed netlist of every flat unit of section 3.1 equal to its RTL, with the
macros compared at their pins. The check leaves the registers free rather
than paired one to one and takes the RTL from any power-up state, so it says
nothing on reset values. The sample buffer, with its three clocks, is
checked with the control rule off, so glitches and crossings between its
clocks are not checked. Its routed netlist of section 3.1 was proved equal
in under a minute.

The routed netlists of the delay generator and the slice are proved part by
part. Each module of the routed netlist is proved against the same module
of the RTL under the parameters of its instance, with the parts below it as
black boxes, and each unit's own logic is proved with its parts as boxes.
Every part is proved from any power-up state but ``gmb_sync_fifo``, which is
proved from two cycles of reset for the reason given in Netlist Sign-off
Runs, section Equivalence. Three measures make the routed parts
comparable with the RTL. The third is that the floorplan's pass that
deletes dead logic is turned off where parts are kept, because it deleted
the logic behind the knot schedule's transmit-term outputs, which a
four-line delay generator leaves unread.

On the sources that ship, nine of the ten parts of the routed delay
generator are proved. Its knot schedule is not: the checker finds a
difference on ``o_source_depth``, one of the transmit-term outputs, in the
layout with the dead-logic pass and in the one without it, while the same
part of the synthesized netlist of the unit is proved (``make equiv-whole
SYNTH_TOP=gmb_delay_gen``, 531 s). The cause was not found (K92).

* The layout keeps the ports of every part. In the first hierarchical
  layout of the delay generator the repairs and the clock tree gave the
  parts new ports (23 on ``gmb_depth_start``: leaves of the clock tree,
  buffered copies of its inputs and nets of its parent), which no RTL
  module has, so every part was refused.
* The layout drops the driver of a bit that nothing on the other side of a
  border reads, such as the top two bits of the depth residue, which the
  recursion does not read. Such a bit is held at 0 on both sides of the
  proof that compares it. An output bit is held only where the part's
  routed module never names it and every instance leaves it open, and an
  input bit only where the part's routed module never names it, so the
  proof of each part covers every bit that its parent reads.

The table below gives the parts of the routed delay generator, proved by
the equivalence step of ``make pnr`` on the layout of section 3.1, on the
present sources.
Cells are those of the routed module without its boxes, repair buffers
included, and the time includes the synthesis of the part alone, whose
stages guide the check. Open bits are the bits held at 0 in the part's
proof.

.. table:: Parts of the routed gmb_delay_gen

   ======================= =========================================== ====== ===== ========= ========== ========
   Part                    Parameters                                   Cells Start Open bits Result     Time (s)
   ======================= =========================================== ====== ===== ========= ========== ========
   ``gmb_delay_gen``       defaults                                     4,836 any         113 equivalent       10
   ``gmb_depth_start``     ENGINE_ROOT_WIDTH=24 RESIDUE_WIDTH=40        1,113 any           2 equivalent        2
   ``gmb_offset_gen``      NUM_CHANNELS=128 SLICE_INDEX=0               2,156 any          23 equivalent        2
   ``gmb_sync_fifo``       DEPTH=24 WIDTH=37                            4,461 reset         0 equivalent        4
   ``gmb_tx_recursion``    DIFFERENCE_WIDTH=37                          9,636 any           0 equivalent        9
   ``gmb_aperture_weight`` APERTURE_WIDTH=27                            3,054 any           1 equivalent        8
   ``gmb_offset_interp``   KNOT_SLOTS=3                                17,695 any          21 equivalent       17
   ``gmb_radicand``        NUM_CHANNELS=128 TAG_WIDTH=10                4,235 any           0 equivalent    1,259
   ``gmb_knot_schedule``   KNOT_SLOTS=3 NUM_CHANNELS=128 SLICE_INDEX=0  1,956 any           2 equivalent        6
   ``gmb_sqrt_engine``     RADICAND_WIDTH=47 TAG_WIDTH=13               6,550 any           0 equivalent        5
   ======================= =========================================== ====== ===== ========= ========== ========

Every part is equivalent, so the routed delay generator is proved equal to
its RTL. Most of the run was spent in ``gmb_radicand`` (1,259 s, and
1,429 s on the earlier tree), which,
synthesized alone for the builds, is proved in under a minute. The hints of
every part come from its own synthesis alone, while the routed module was
built inside the delay generator, and the checker reads no hints of a part
from the stages of the whole unit. The 113 open bits of the delay
generator's own proof are inputs of its parts that their routed modules
never read, most of them fields of the record that the offset generator
does not use.

The table below gives the parts of the routed slice, proved by
``make pnr-equiv SYNTH_TOP=gmb_slice SYNTH_LIST=rtl/gmb_bf64.f NPROC=3
EQUIV_UNIT_JOBS=3`` on the hierarchical layout of section 3.2. The four line
engines are copies of one module, one for each instance, in the routed
netlist, and each is proved.

.. table:: Parts of the routed gmb_slice

   ====================================== =========================================== ====== ===== ========= ========== ========
   Part                                   Parameters                                   Cells Start Open bits Result     Time (s)
   ====================================== =========================================== ====== ===== ========= ========== ========
   ``gmb_slice``                          defaults                                     1,634 any         108 equivalent        1
   ``gmb_line_engine``                    defaults                                     5,132 any           0 equivalent      407
   ``gmb_line_engine_g_line_1_.u_engine`` defaults                                     4,562 any          21 equivalent      404
   ``gmb_line_engine_g_line_2_.u_engine`` defaults                                     4,580 any          21 equivalent      413
   ``gmb_line_engine_g_line_3_.u_engine`` defaults                                     4,554 any          21 equivalent      246
   ``gmb_slice_acc``                      defaults                                       724 any           0 equivalent        2
   ``gmb_sample_buffer``                  defaults                                    26,138 any           2 equivalent       46
   ``gmb_delay_gen``                      NUM_CHANNELS=128 SLICE_INDEX=0               4,622 any         113 equivalent        9
   ``gmb_ingress_lane``                   SLICE_INDEX=0                               11,688 any          12 equivalent       12
   ``gmb_sync_fifo__48dd419e``            DEPTH=2 WIDTH=106                            1,049 reset         0 equivalent        1
   ``gmb_sync_fifo__db91617f``            DEPTH=8 WIDTH=81                             4,347 reset         1 equivalent        2
   ``gmb_depth_start``                    ENGINE_ROOT_WIDTH=24 RESIDUE_WIDTH=40        1,203 any           2 equivalent        1
   ``gmb_offset_gen``                     NUM_CHANNELS=128 SLICE_INDEX=0               3,018 any          23 equivalent        3
   ``gmb_sync_fifo__dd54e4d2``            DEPTH=24 WIDTH=37                            4,253 reset         0 equivalent        3
   ``gmb_tx_recursion``                   DIFFERENCE_WIDTH=37                         10,013 any           0 equivalent       12
   ``gmb_aperture_weight``                APERTURE_WIDTH=27                            3,114 any           1 equivalent        6
   ``gmb_offset_interp``                  KNOT_SLOTS=3                                18,321 any          21 equivalent       27
   ``gmb_radicand``                       NUM_CHANNELS=128 TAG_WIDTH=10                4,999 any           0 equivalent    1,298
   ``gmb_knot_schedule``                  KNOT_SLOTS=3 NUM_CHANNELS=128 SLICE_INDEX=0  2,076 any           1 equivalent        8
   ``gmb_sqrt_engine``                    RADICAND_WIDTH=47 TAG_WIDTH=13               6,693 any           0 equivalent        7
   ====================================== =========================================== ====== ===== ========= ========== ========

Every part is equivalent, so the routed slice is proved equal to its RTL,
the delay generator inside it included. The run took about 35 minutes with
three parts at a time, of which ``gmb_radicand`` took 1,298 s and each line
engine 250 s to 410 s. The slice's own logic, with its two clock gates, was
proved in 1 s. The 21 open bits of each of line engines 1 to 3 are the
outputs that the slice reads from engine 0 alone, and the 108 of the
slice's own proof are inputs that its parts never read. The equivalence
step of ``make pnr SYNTH_TOP=gmb_slice`` had stopped on the sample buffer
before any proof, because the part splitter read the escaped name of the
issue backlog's data input as one bit. It now reads an escaped name with
its declared width, and the run of the table is the one after that
change.

Before the hierarchical layouts the flat routed netlists of both units were
checked whole and did not decide. The table below gives those runs of the
delay generator, each with a wall budget of 3,600 s. None found a
difference at a port. The flat routed slice gave no answer at 3,548 s in
the same way.

.. table:: Earlier runs on the flat gmb_delay_gen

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

   ================================= ======== ========= ========== ============
   Unit                              Flow, BC Every arc XNOR2x2,   Every arc,
                                     hold     hold      XOR2x2     through them
   ================================= ======== ========= ========== ============
   ``gmb_sample_buffer``                 0.24      0.24         49       157.93
   ``gmb_delay_gen``, flat               3.34      3.34         72        21.79
   ``gmb_delay_gen``, hierarchical       0.63      0.63        111         9.03
   ``gmb_slice``, first                 -0.89     -0.89        228         8.30
   ``gmb_slice``, second                 5.53      5.53        228        13.14
   ``gmb_slice``, split RTL              6.92      6.92        228        12.28
   ``gmb_slice``, hierarchical           6.49      6.49        206        10.69
   ``gmb_cascade_node``                  1.64      1.64          2        40.84
   ``gmb_corrector``                     0.89      0.89         87        25.73
   ``gmb_ingress_front``                 2.57      2.57          6        18.57
   ``gmb_regs``                          7.35      7.35         31        11.75
   ``gmb_output_dma``                    3.74      3.74         82         9.59
   ``gmb_slice_acc``                     5.09      5.09          7        46.33
   ``gmb_sqrt_engine``                   3.10      3.10          0 none
   ``gmb_offset_gen``                    2.67      2.67         52        10.25
   ================================= ======== ========= ========== ============

In these runs, all on earlier trees, the skipped arc hid no hold path. The
worst path through the cells with the extra arc kept at least 8.30 ps, and
the worst hold slack of each unit was the same with every arc as in the
flow. ``make pnr`` now runs the same check on every unit, and the Every arc column of section 3.1 gives its result, which again
equals the flow's fast-corner hold of each unit.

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

The counts are those of the earlier layouts and were not read again for
the units laid out again in section 3.1.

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

Four units needed a setting of their own, and all are in
``syn/layout/config.mk``.

* ``gmb_regs`` failed the floorplan at 40 % utilization, because its two
  ``fakeram7_2048x39`` macros (166.6 um tall) did not fit in a core of
  154 um. It is laid out at 25 %.
* ``gmb_corrector`` ended at -0.18 ps of hold at the fast corner (one
  endpoint, ``s4_entry_r`` to ``s5_entry_r``) with no margin. Its hold
  repair keeps 10 ps in hand (``HOLD_SLACK_MARGIN``). On the sources that
  ship, the repair after global routing then stopped at its limit of 4,779
  buffers and left -4.46 ps, so the repairs after clock-tree synthesis and
  global routing may add buffers up to 40 % of the instance count
  (``HOLD_BUFFER_PERCENT``, ``syn/layout/hold_repair.tcl``). The table gives
  that run.
* ``gmb_slice`` ended at -0.89 ps of hold at the fast corner with no
  margin (section 3.2). Its hold repair keeps 10 ps in hand too.
* ``gmb_ingress_lane``, which is laid out for the power figures, ended at
  -0.47 ps of hold at the fast corner with no margin (``o_word[102]``
  through its own enable). Its hold repair keeps 10 ps in hand as well.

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

3.8 IQ demodulator
------------------

The IQ demodulator was laid out flat by

.. code-block:: sh

   make pnr SYNTH_TOP=gmb_iq_demod SYNTH_LIST=rtl/gmb_bf64.f NPROC=3 EQUIV_WALL=1200

with the settings of every unit and none of its own, on the sources of
commit ``8ca24db``, which carry the changed filter and mixer. Its row of
section 3.1 was read by ``make pnr-results``. Synthesis gave 56,759 cells,
10,406 of them registers, with one clock gate (``u_gate``) and no macro.
The layout meets every target. Clock-tree synthesis traced ``i_clk``
through the gate, and the final report counts no register clock pin without
a clock. All 84,338 signal nets are routed, and the last pass of the
detailed router left no violation.

The hold repair after clock-tree synthesis found 7,905 failing endpoints,
the worst at -147.9 ps (``value_r[8]``), and inserted 13,047 buffers
without reaching its limit. The repair after global routing inserted 670
more. These buffers make up most of the growth from 56,759 to 76,559
cells. The slowest path at the slow corner runs in the filter from
``s5_parts_q_r[7]`` to ``s6_term_q_r[7]`` of tap 7 (787.78 ps of slack),
and the least hold slack at the fast corner is 5.73 ps. The fast-corner
check with every arc gives the same 5.73 ps, and the 103 ``XNOR2x2`` and
``XOR2x2`` cells lie on no hold path with less than 34.18 ps.

The equivalence step of the same run proved the routed netlist equal to the
unit's RTL, whole and from any power-up state, with the clock gate compared
at its pins, in about a minute of its 1,200 s budget (``EQUIV_WALL``).

The flow took 330 s from floorplan to the final report on three threads,
and the whole target with synthesis and its checks 574 s.

4 Limits
========

The figures hold for the sources and constraints they were measured on
(section 3). The following checks were not run or are
weaker than they look.

* Each unit and the slice are laid out alone against the port budgets of
  section 1.1. Neither build has been laid out, so paths between slices
  and the units around them are not timed after layout. The layout of
  ``gmb_bf64`` whole was started once and stopped in global placement
  (section 3.7).
* The sample buffer alone times its three clock ports as one synchronous
  group, each with a tree of its own. In the slice the three clocks share
  one root, and the slice row is the figure for that case.
* ``make pnr`` with no unit has not been run over all seventeen units in
  one call. The units were laid out in several calls with shorter lists
  (section 3).
  Only the IQ demodulator and the five units changed for it were laid out
  on the present sources. The other units and the slice keep the rows of
  the tree before (section 3).
* ``gmb_iq_demod`` is not in ``PNR_UNITS``, so ``make pnr`` with no unit
  leaves it out. It was laid out alone (section 3.8).
* The routed delay generator and slice are proved part by part. The proof
  holds at 0 the bits that the layout left without a driver because nothing
  across a kept border reads them, and ``gmb_sync_fifo`` is proved from
  reset only (section 3.3).
* The router's own rule check is the only design-rule check. There is no
  sign-off deck for ASAP7 in the flow, and the fakeram macros have no GDS
  view, so neither DRC nor LVS of the merged GDS was run.
* Power, IR drop and antenna figures are in the flow's reports but were not
  judged against a target.
