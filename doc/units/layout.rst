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
(``syn/layout/config.mk``), apart from the unit settings of section 1.3.

The corrector is laid out as one unit with its line store.
``gmb_artifact_corrector`` holds the corrector's logic (``gmb_corrector``)
and its line store (``gmb_line_store``), with the store's 40 macros and the
clock gate of its wide registers, side by side, and the paths between them
are timed in its layout.

The delay generator and the slice are laid out in hierarchical form. Their
parts stay separate modules through synthesis and layout, with the names and
ports of the RTL, and the routed netlist is proved part by part (section
3.2). The parts kept are given in the table below. The other units are laid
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
zero or positive (section 3.3), and the equivalence check of the routed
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
delay. The capturing register of a unit sits one insertion delay behind the
edge that the input delay is measured from, so an input path with little
logic needs about the unit's own insertion delay less 150 ps of hold
delay.

The sample buffer laid out alone takes its recording and compute clocks on
the ports ``i_record_clk`` and ``i_compute_clk``. Both get a clock of the
core period with the uncertainty and transition of ``i_clk``, and the three
clocks are timed against one another as one synchronous group. In a slice
the same two clocks leave the clock gates on ``i_clk``. Synthesis and the
timer of the layout both carry ``i_clk`` through the gate cell
(``ICGx1_ASAP7_75t_R``) to the registers behind it, so the slice needs no
generated clock. The line store gates its wide registers inside the
corrector in the same way, so the corrector has no clock port but
``i_clk``. The
uncertainty and the port budgets of the table are the same for every unit,
the slice and the builds, apart from the border budgets below.

Some ports have logic on both sides of a border between units laid out
apart. With the budgets of the table each unit may spend up to 70 % of the
period on such a port, so both units can meet the clock alone while the
path joined through the top misses it. The check ``make borders`` lists
these ports from the netlist of each build. Each of them is given a stamp,
the time after the clock edge by which the driving unit has settled the
value and from which the receiving unit may use it. The driver's maximum
output delay is the period less the stamp and the receiver's maximum input
delay is the stamp, so the two sides add up to one period. The driver's
minimum output delay is -150 ps, so that it holds the value for the 150 ps
that the receiver's minimum input delay assumes, and the hold repair of the
layout pads these outputs to meet it. All receivers of a port share its
stamp. A receiver fed through glue logic at the top from several drivers
takes the latest driver's stamp plus 200 ps for the glue. A listed port
that its unit does not have stops synthesis and layout with an error.

The table below gives the border budgets, in ps after the clock edge.

.. list-table:: Border budgets
   :header-rows: 1
   :widths: 22 22 8 40 8

   * - Driver
     - Output
     - Stamp
     - Receivers and inputs
     - Stamp
   * - ``gmb_ingress_front``
     - ``o_tick``
     - 850
     - ``gmb_window_ctrl``, ``gmb_slice``, ``gmb_cascade_node`` and
       ``gmb_power_ctrl``, ``i_tick``
     - 850
   * - ``gmb_window_ctrl``
     - ``o_recording``
     - 1,500
     - ``gmb_regs``, ``gmb_ingress_front``, ``gmb_power_ctrl`` and
       ``gmb_slice``, ``i_recording``
     - 1,500
   * - ``gmb_window_ctrl``
     - ``o_window_start``
     - 1,650
     - ``gmb_power_ctrl`` and ``gmb_slice``, ``i_window_start``
     - 1,650
   * - ``gmb_window_ctrl``
     - ``o_accept``
     - 1,650
     - ``gmb_regs`` and ``gmb_sequencer``, ``i_accept``
     - 1,650
   * - ``gmb_window_ctrl``
     - ``o_overrun``, ``o_swap``
     - 1,650
     - ``gmb_regs``, ``i_overrun`` and ``i_swap``
     - 1,650
   * - ``gmb_window_ctrl``
     - ``o_deadline``
     - 1,800
     - ``gmb_sequencer``, ``i_deadline``
     - 1,800
   * - ``gmb_power_ctrl``
     - ``o_record_en``
     - 2,200
     - ``gmb_slice``, ``i_record_en``
     - 2,200
   * - ``gmb_power_ctrl``
     - ``o_abandon``
     - 900
     - ``gmb_cascade_node`` and ``gmb_slice``, ``i_abandon``
     - 900
   * - ``gmb_power_ctrl``
     - ``o_abandon``
     - 900
     - ``gmb_regs``, ``i_fault_event``, and ``gmb_window_ctrl``,
       ``i_abandon_event``, through glue
     - 1,100
   * - ``gmb_slice``
     - ``o_acc_valid``
     - 1,389
     - ``gmb_cascade_node`` and ``gmb_power_ctrl``, ``i_acc_valid``
     - 1,389
   * - ``gmb_slice``
     - ``o_acc_tag``, ``o_acc_partial``
     - 1,389
     - ``gmb_cascade_node``, ``i_acc_tag`` and ``i_acc_partial``
     - 1,389
   * - ``gmb_slice``
     - ``o_acc_final``
     - 1,389
     - ``gmb_power_ctrl``, ``i_acc_last``
     - 1,389
   * - ``gmb_artifact_corrector``
     - ``o_chain_stop``
     - 900
     - ``gmb_cascade_node``, ``i_chain_stop``, through glue
     - 1,100
   * - ``gmb_artifact_corrector``
     - ``o_upper_addr``, ``o_table_addr``
     - 1,944
     - ``gmb_regs``, ``i_upper_addr`` and ``i_table_addr``
     - 1,944
   * - ``gmb_regs``
     - ``o_table_data``, ``o_upper_data``
     - 1,389
     - ``gmb_artifact_corrector``, ``i_table_data`` and ``i_upper_data``
     - 1,389
   * - ``gmb_regs``
     - ``o_offset``
     - 1,111
     - ``gmb_slice``, ``i_offset``
     - 1,111
   * - ``gmb_regs``
     - ``o_remap``
     - 1,389
     - ``gmb_slice``, ``i_remap``
     - 1,389
   * - ``gmb_sequencer``
     - ``o_bind_extension``, ``o_bind_record``
     - 2,100
     - ``gmb_window_ctrl``, ``i_bind_extension`` and ``i_bind_record``
     - 2,100
   * - ``gmb_sequencer``
     - ``o_bind_valid``
     - 1,111
     - ``gmb_window_ctrl``, ``i_bind_valid``
     - 1,111
   * - ``gmb_sequencer``
     - ``o_bind_ready``, ``o_bind_bus_error``, ``o_bind_reject``
     - 1,500
     - ``gmb_window_ctrl``, ``i_bind_ready``, ``i_bind_bus_error`` and
       ``i_bind_reject``
     - 1,500
   * - ``gmb_output_dma``
     - ``o_dma_idle``
     - 1,200
     - ``gmb_regs``, ``i_dma_idle``
     - 1,200
   * - ``gmb_iq_demod``
     - ``o_bank_hold``
     - 1,111
     - ``gmb_regs``, ``i_bank_busy``, through glue
     - 1,311
   * - ``gmb_window_ctrl``
     - ``o_bank_busy``
     - 1,111
     - ``gmb_regs``, ``i_bank_busy``, through glue
     - 1,311

The reset is one unbuffered net of very high fan-out until placement
buffers it. The floorplan repair therefore times data pins only
(``syn/layout/floorplan_pre.tcl``), and the reset is timed again from
placement on (``syn/layout/floorplan_post.tcl``).

1.2 Settings
------------

The table below gives the layout settings that differ from the flow's
defaults for every unit.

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

A unit alone has far more ports for its size than a block with pads, so the
pins take every track of the edge. The macros are placed by the flow's
macro placer with no further setting.

The parts kept are named by ``KEEP_<unit>`` in the Makefile, which ``make
synth`` keeps as modules and passes to the flow as ``SYNTH_KEEP_MODULES``.
``SYNTH_KEEP=`` on the command line lays the unit out flat. For a unit with
kept parts the floorplan hook sources a router setting that keeps the ports
of every kept module through all steps, so that buffers, clock trees and
new logic stay on one side of each port (Ganges-MLA flow tools). The same
hook (``syn/layout/unread_outputs.tcl``) marks the flat net behind every
output of a kept module that nothing outside the module reads as not to be
touched. The repairs take such a port for no load, and a buffer or inverter
tree built on its net can leave the port on the other polarity, so that the
routed part no longer equals its RTL. The hook marks 150 nets in the delay
generator and 238 in the slice.

1.3 Unit settings
-----------------

The table below gives the settings of single units, all in
``syn/layout/config.mk``, with the reason for each.

.. list-table:: Unit settings
   :header-rows: 1
   :widths: 22 33 45

   * - Unit
     - Setting
     - Reason
   * - ``gmb_regs``
     - ``CORE_UTILIZATION`` 25 %
     - Its two ``fakeram7_2048x39`` macros (166.6 um tall) do not fit in
       the core of 154 um that 40 % gives.
   * - ``gmb_window_ctrl``
     - ``CORE_UTILIZATION`` 30 %
     - Its 5,655 pins do not fit on the edge of the core that 40 % gives.
   * - ``gmb_window_ctrl`` (``HOLD_BUFFER_UNITS``)
     - 10 ps in hand in the hold repair (``HOLD_SLACK_MARGIN``), and
       buffers up to 40 % of the instances in the repairs after clock-tree
       synthesis and after global routing (``HOLD_BUFFER_PERCENT``,
       ``syn/layout/hold_repair.tcl``)
     - Without the margin hold misses by a few ps after routing, and with
       it the default buffer allowance runs out before hold is met.
   * - ``gmb_artifact_corrector``
     - clock tree kept to 100 ps of skew (``CLOCK_SKEW_LIMIT``, through a
       hook before clock-tree synthesis, Ganges-MLA flow tools), 15 ps in
       hand in the hold repair and buffers up to 60 % of the instances
       (``syn/layout/pre_cts.tcl``, ``syn/layout/hold_repair.tcl``)
     - The 40 macros spread the clock tree over a core of about 590 um, so
       every input path needs about 400 ps of hold delay against the
       minimum input delay, and the repair after clock-tree synthesis
       inserts about 25,000 hold buffers. Left free, the tree of the store
       laid out alone put its registers about 400 ps behind the macros.
       With 10 ps in hand hold missed by 3.40 ps at the slow corner, and
       with 20 ps the padded paths from ``i_desc`` into the plan missed
       setup by 27.00 ps.
   * - ``gmb_slice``, ``gmb_delay_gen``, ``gmb_ingress_lane``,
       ``gmb_sequencer``, ``gmb_regs`` (``HOLD_MARGIN_UNITS``)
     - 10 ps in hand in the hold repair (``HOLD_SLACK_MARGIN``)
     - Without the margin hold misses by under 1.3 ps at the fast corner
       after routing.
   * - ``gmb_output_dma``
     - 20 ps in hand in the hold repair (``HOLD_SLACK_MARGIN``)
     - With 10 ps in hand hold misses by 7.04 ps at the fast corner after
       routing, into a macro's write data, 17 ps below the estimate on
       which the repair after global routing had met it.

1.4 Borders between units
-------------------------

The border budgets of section 1.1 are needed wherever a port has logic on
both sides of a border between units laid out apart. ``make borders`` finds
every such port pair in the netlist of a build and checks that the budgets
cover it.

The target synthesizes the build named by ``BORDER_BUILD`` (``gmb_bf64`` by
default) with every unit of ``BORDER_UNITS`` kept as a module, so that the
top's own logic is left as cells between them. These units are
``gmb_regs``, ``gmb_window_ctrl``, ``gmb_sequencer``, ``gmb_ingress_front``,
``gmb_power_ctrl``, ``gmb_slice``, ``gmb_cascade_node``,
``gmb_artifact_corrector``, ``gmb_iq_demod`` and ``gmb_output_dma``, and
the target stops before synthesis if one of them is not in ``PNR_UNITS``.
The corrector is kept whole with its line store, as it is laid out, so the
ports between the two are inside one unit and no border of the check.
``gmb_iq_events`` is not laid out alone, so it is part of the top's logic.
The netlist is made again only when a source, the SDC, the synthesis script
or the unit list changes. ``syn/unit_borders.py`` then reads it with the pin
directions, functions and groups of the slow-corner Liberty files, and
classes each cell as the table below gives.

.. table:: Cell classes

   ============ ======================================================= ==============
   Class        Liberty cell                                            On a path
   ============ ======================================================= ==============
   Register     ``ff`` or ``latch`` group, ``memory`` group (the SRAM   start or end
                macros), ``clock_gating_integrated_cell``
   Buffer       one input, one output whose function is the input or    not counted
                its inverse
   Constant     no input, output function 0 or 1                        no path
   Logic        any other cell with a function on every output          one cell
   ============ ======================================================= ==============

Every bit of every port of a unit module then gets one of the classes of
the table below, by the cells between it and the registers of its module.

.. table:: Port classes

   ============ =========================================== =============================================
   Class        Input                                       Output
   ============ =========================================== =============================================
   registered   reaches only register pins, through         driven by a register, through buffers only
                buffers only
   logic        reaches a register through a logic cell     driven by a register through a logic cell
   feed-through reaches an output of the same module        driven from an input of the same module
   constant     none                                        tied to 0 or 1
   unread       reaches no register and no output           none
   ============ =========================================== =============================================

A feed-through counts as logic, because its unit times it against both of
its port budgets. The script follows every net from a unit output through
the top's logic to the unit inputs that it reaches. A bit pair is a finding
when both ends are logic or feed-through, also where the two ends are ports
of one instance. Findings are reported by port pair, with the instance
pairs, the bits, the top's logic between them (none, buffers or logic), and
the logic cells of the worst bit in the driver, the top and the receiver.
The report also lists every path that crosses a unit from border to border
through a feed-through, and every unit output that nothing reads. It is
written to ``build/borders/<build>/borders.txt``.

The script reads the stamps from the list ``border_budgets`` of
``syn/constraints.sdc``, the list that synthesis and the layout apply. A
finding is covered when its driver port and its receiver port both have a
row, and the receiver's stamp is at least the driver's, plus 200 ps where
the top has logic between them. The target fails on a finding with no row
at either end, on a finding whose stamps do not add up so (the budget does
not hold), and on a row that names a unit not in ``PNR_UNITS``, a unit that
the check does not keep, or a port that the unit's module lacks. A row at
no finding of the build is listed but does not fail, because a change of
the RTL can take a path away. The target also fails on a list that it
cannot read (a row other than unit, port and stamp, a port given twice, a
list set more than once or without its end), on a netlist or Liberty file
that is missing or cannot be read, on a cell that cannot be classed, on a
port of a unit or an input of a cell with no connection, and on a unit
input with no driver.

The check reads the structure of the netlist and the rows of the list, so
the following is not seen.

* Delay. The check compares stamps, not delays. Whether a unit settles an
  output by its stamp, or uses an input in the time left after it, is shown
  only by the layout of the unit against the constraints. The 200 ps for
  the top's logic is taken whatever the depth of that logic.
* The constraints as applied. The SDC is read as text, so the check sees
  the rows of the list but not the delays that the SDC sets from them.
* A unit left out of the check. A unit of ``PNR_UNITS`` that sits at the
  top of the build but is not in ``BORDER_UNITS`` is synthesized into the
  top's logic, and its ports are not seen.
* The netlists that are laid out. The logic at each port comes from the
  synthesis of the whole build with the units kept, which can place it
  otherwise than the synthesis of the unit alone, and the layout's repair
  buffers are not in it. The timing of this synthesis is not read.
* Single bits of a feed-through. A path through a unit from border to
  border is listed by port, where any bit of the input reaches any bit of
  the output.
* Paths between a unit and the top's own registers (the chain pace and the
  issue sum) or the block's ports, because the top's logic is not laid out
  on its own. The borders inside the slice and inside the corrector are
  timed by their own layouts.
* Load. A registered port with a large fan-out in the top is not a
  finding, however slow its driver is.
* Hold. Only the logic on each side is classed, and no minimum delay is
  checked.

2 Commands
==========

Every unit of the list below is laid out by

.. code-block:: sh

   make pnr PNR_JOBS=3 NPROC=2

which runs each unit from ``rtl/gmb_bf64.f`` (``PNR_LIST``). The units are
those of ``PNR_UNITS`` in the Makefile: ``gmb_cascade_node``,
``gmb_power_ctrl``, ``gmb_window_ctrl``, ``gmb_artifact_corrector``,
``gmb_sequencer``, ``gmb_ingress_front``, ``gmb_regs``, ``gmb_iq_demod``,
``gmb_output_dma``, ``gmb_record_check``, ``gmb_slice_acc``,
``gmb_line_engine``, ``gmb_sqrt_engine``, ``gmb_sample_buffer``,
``gmb_offset_gen``, ``gmb_delay_gen`` and ``gmb_slice``. ``PNR_JOBS`` runs that many units side by side (1 by
default), ``NPROC`` gives the threads of each, and ``PNR_UNITS`` on the
command line takes a shorter list. Each unit's output is in
``build/pnr/<unit>.log``. A unit that fails does not stop the others. At
the end the target writes the table of every unit to
``build/pnr/results.rst`` and fails if any unit failed.

One unit is laid out by

.. code-block:: sh

   make pnr SYNTH_TOP=gmb_cascade_node SYNTH_LIST=rtl/gmb_bf64.f NPROC=3

For each unit the target synthesizes it, runs the layout in
``build/pnr/<unit>``, and then runs three checks, each to its end whatever
the others give. The layout check fails on a missing report, a negative
slack, a register that no clock reaches, a routing violation or an
unrouted net. The fast-corner hold check (``make pnr-fast-hold``) times
hold once more with every arc of the fast-corner cells (section 3.3). The
equivalence check proves the routed netlist equal to the unit's RTL. The
outcome of each is written to ``build/pnr/<unit>/checks.txt``, and the unit
fails if any check fails.

``make pnr-equiv`` repeats the equivalence check alone on a routed unit, also
where the layout missed, and writes its outcome into the same file.
``make pnr-results`` reads the reports of every unit under ``build/pnr``
into the table of section 3, and fails on a missing report or section and
on a line it cannot parse. ``make pnr-dsec`` proves the routed netlist
equal to the synthesized netlist of the same run.

The final report stage writes ``6_figures.rpt`` with the worst setup and
hold slack of each corner, the count of register clock pins that no clock
reaches, the count of logic cells and macros, and the count of signal nets
without a wire (``syn/layout/final_figures.tcl``). The table gives a unit
with a register that no clock reaches as partly timed, unless it also
misses a slack, in which case it is given as missed. The routing
violations are the count of the last pass of the detailed router, and the
area is the flow's design area, which includes the tap cells and the macros
but not the fill cells.

3 Results
=========

Every unit of ``PNR_UNITS`` was laid out on the present sources by the
three calls below, three units side by side with two threads each, on a
machine of eight cores shared with other runs.

.. code-block:: sh

   make pnr PNR_UNITS="gmb_artifact_corrector gmb_regs gmb_output_dma gmb_sequencer gmb_window_ctrl gmb_iq_demod gmb_ingress_front gmb_power_ctrl gmb_cascade_node" PNR_JOBS=3 NPROC=2
   make pnr PNR_UNITS="gmb_record_check gmb_sqrt_engine gmb_offset_gen" PNR_JOBS=3 NPROC=2
   make pnr PNR_UNITS="gmb_slice gmb_delay_gen gmb_sample_buffer gmb_line_engine gmb_slice_acc" PNR_JOBS=3 NPROC=2

The registers and the output DMA missed hold at the fast corner in the
first call, by 0.40 ps and 7.04 ps, and were laid out again with the hold
allowances that section 1.3 gives them. The corrector was
laid out again after a change to comments in its RTL, and the sequencer
after its line unit registered its digits (Timing at 360 MHz, section Line
unit in the large build), by

.. code-block:: sh

   make pnr PNR_UNITS="gmb_output_dma gmb_regs" PNR_JOBS=2 NPROC=2
   make pnr SYNTH_TOP=gmb_artifact_corrector SYNTH_LIST=rtl/gmb_bf64.f NPROC=2
   make pnr SYNTH_TOP=gmb_sequencer SYNTH_LIST=rtl/gmb_bf64.f NPROC=2

The equivalence step of the slice's layout in the third call, which
proves the parts one at a time, was stopped after 40 minutes, and the
routed slice was proved by

.. code-block:: sh

   make pnr-equiv SYNTH_TOP=gmb_slice SYNTH_LIST=rtl/gmb_bf64.f EQUIV_UNIT_JOBS=5 NPROC=5

which proves five parts side by side with one thread each. Every figure of
sections 3.1 to 3.4 comes from the last of these runs for each unit. The
border check of section 3.5 was run on its own.

3.1 Units
---------

The table below gives the figures of each unit as read by ``make
pnr-results`` after these runs. Cells are the logic cells of the routed
unit, clock and repair buffers included, without fill and tap cells.
Slacks are the worst of the unit at each corner, in ps, from the
parasitics extracted from the routed wires. Route DRC is the violation
count of the last detailed-route pass, and unrouted nets are signal nets
of two or more pins without a wire. Every arc is the fast-corner hold of
section 3.3, and Equivalence the check of section 3.2.

.. table:: Units laid out at 2,778 ps

   ====================== ======= ====== ========= ======== ======= ======== ======= ========= ======== ========= ====== ===========
   Unit                   Cells   Macros Area um2  WC setup WC hold BC setup BC hold Route DRC Unrouted Every arc Result Equivalence
   ====================== ======= ====== ========= ======== ======= ======== ======= ========= ======== ========= ====== ===========
   gmb_cascade_node         3,596      0     464.0   452.45   22.10   973.46    6.96         0        0      6.96 met    proved
   gmb_power_ctrl           8,625      0   1,069.0   271.76   42.28   472.53    5.23         0        0      5.23 met    proved
   gmb_window_ctrl         24,775      0   2,757.0   352.08   28.96   484.07    8.46         0        0      8.46 met    proved
   gmb_artifact_corrector  75,416     40 144,098.0    74.98   73.50   431.03    4.11         0        0      4.11 met    proved
   gmb_sequencer           53,993      0   6,909.0   571.35   23.98   773.36    6.15         0        0      6.15 met    proved
   gmb_ingress_front       24,170      0   2,837.0   311.65   21.84   551.22    2.43         0        0      2.43 met    proved
   gmb_regs                52,954      4  15,768.0   111.40   65.08   617.87    8.06         0        0      8.06 met    proved
   gmb_iq_demod            77,249      0  10,055.0   493.76   55.89   764.86    5.55         0        0      5.55 met    proved
   gmb_output_dma         113,337      4  19,335.0   471.01   51.32   793.78    7.91         0        0      7.91 met    proved
   gmb_record_check         9,128      0   1,203.0   871.01   28.49 1,463.53    6.39         0        0      6.39 met    proved
   gmb_slice_acc            1,932      0     242.0   569.68   59.84 1,246.15    7.34         0        0      7.34 met    proved
   gmb_line_engine          5,494      0     697.0   731.18   63.72   997.61    7.87         0        0      7.87 met    proved
   gmb_sqrt_engine          7,175      0     954.0 1,128.01   32.24 1,749.16    3.10         0        0      3.10 met    proved
   gmb_sample_buffer       30,340      3   8,252.0   601.18   30.86   839.55    4.64         0        0      4.64 met    proved
   gmb_offset_gen          33,841      0   4,528.0   633.21   35.73 1,584.13    1.65         0        0      1.65 met    proved
   gmb_delay_gen           59,912      0   7,859.0   532.86   21.25 1,554.33    7.29         0        0      7.29 met    proved
   gmb_slice              126,847      3  20,521.0    14.07   52.92   254.27    5.13         0        0      5.13 met    proved
   ====================== ======= ====== ========= ======== ======= ======== ======= ========= ======== ========= ====== ===========

Every unit meets every target, every register is reached by a clock, and
every routed netlist is proved equal to its RTL. The corrector is laid out
whole, with its line store, the store's 40 macros and the clock gate of its
wide registers, under the skew limit of section 1.3. The least setup margin
is the slice's 14.07 ps at the slow corner, on a port path from
``i_offset[42]``, whose border stamp is 1,111 ps, through 25 hold buffers
into ``o_word[108]`` of the ingress lane. The least fast-corner hold is the offset generator's 1.65 ps, on
``y1_x_square_low_r[23]`` of the radicand, a register that holds its value
through its own enable.

3.2 Equivalence
---------------

The equivalence check that ``make pnr`` runs after the layout proves the
routed netlist of every flat unit equal to its RTL, with the macros
compared at their pins. The check leaves the registers free rather than
paired one to one and takes the RTL from any power-up state, so it says
nothing on reset values. The sample buffer, with its three clocks, is
checked with the control rule off, so glitches and crossings between its
clocks are not checked.

The routed netlists of the delay generator and the slice are proved part by
part. Each module of the routed netlist is proved against the same module
of the RTL under the parameters of its instance, with the parts below it as
black boxes, and each unit's own logic is proved with its parts as boxes.
Every part is proved from any power-up state but ``gmb_sync_fifo``, which is
proved from two cycles of reset for the reason given in Netlist Sign-off
Runs, section Equivalence. Four measures make the routed parts comparable
with the RTL.

* The layout keeps the ports of every part, so that no buffer, clock-tree
  leaf or repair gives a part a port that its RTL module lacks.
* The nets behind outputs that nothing outside a part reads are not touched
  by the repairs (section 1.2).
* The floorplan's pass that deletes dead logic is turned off where parts
  are kept, because it deletes the logic behind such outputs, for example
  the knot schedule's transmit-term outputs, which a four-line delay
  generator leaves unread.
* The layout drops the driver of a bit that nothing on the other side of a
  border reads, such as the top two bits of the depth residue, which the
  recursion does not read. Such a bit is held at 0 on both sides of the
  proof that compares it. An output bit is held only where the part's
  routed module never names it and every instance leaves it open, and an
  input bit only where the part's routed module never names it, so the
  proof of each part covers every bit that its parent reads.

The table below gives the parts of the routed delay generator, proved by
the equivalence step of its layout in the third call of section 3, one part
at a time with two threads. Cells are those of the routed module without
its boxes, repair buffers included, and the time includes the synthesis of
the part alone, whose stages guide the check. Open bits are the bits held
at 0 in the part's proof.

.. table:: Parts of the routed gmb_delay_gen

   ======================= ==================================================== ====== ===== ========= ========== ========
   Part                    Parameters                                            Cells Start Open bits Result     Time (s)
   ======================= ==================================================== ====== ===== ========= ========== ========
   ``gmb_delay_gen``       defaults                                              4,976 any         397 equivalent        7
   ``gmb_depth_start``     ENGINE_ROOT_WIDTH=24 RESIDUE_WIDTH=40                 1,227 any           0 equivalent        1
   ``gmb_offset_gen``      NUM_CHANNELS=128 SLICE_INDEX=0                        2,230 any           5 equivalent        2
   ``gmb_sync_fifo``       DEPTH=24 WIDTH=37                                     4,285 reset         0 equivalent        2
   ``gmb_tx_recursion``    DIFFERENCE_WIDTH=37                                  10,075 any           0 equivalent        5
   ``gmb_aperture_weight`` APERTURE_WIDTH=27                                     3,151 any           0 equivalent        3
   ``gmb_radicand``        NUM_CHANNELS=128 NUM_DIRECTIONS=5 TAG_WIDTH=13        4,521 any           0 equivalent    1,424
   ``gmb_sqrt_engine``     RADICAND_WIDTH=47 TAG_WIDTH=16                        7,127 any           0 equivalent        3
   ``gmb_offset_interp``   KNOT_SLOTS=3 MAX_LINES=4 WRITE_PORTS=1               18,928 any           0 equivalent        9
   ``gmb_knot_schedule``   ENGINES=1 KNOT_SLOTS=3 MAX_LINES=4 NUM_CHANNELS=128   3,401 any           0 equivalent      303
                           SLICE_INDEX=0
   ======================= ==================================================== ====== ===== ========= ========== ========

Every part is equivalent, so the routed delay generator is proved equal to
its RTL. Most of the run is spent in ``gmb_radicand`` and then in
``gmb_knot_schedule``. The hints of every part come from its own synthesis
alone, while the routed module was built inside the delay generator, and
the checker reads no hints of a part from the stages of the whole unit.

The table below gives the parts of the routed slice, proved by ``make
pnr-equiv`` of section 3. The four line engines are copies of one module,
one for each instance, in the routed netlist, and each is proved.

.. table:: Parts of the routed gmb_slice

   ====================================== ==================================================== ====== ===== ========= ========== ========
   Part                                   Parameters                                            Cells Start Open bits Result     Time (s)
   ====================================== ==================================================== ====== ===== ========= ========== ========
   ``gmb_slice``                          defaults                                              2,074 any          57 equivalent        1
   ``gmb_line_engine``                    defaults                                              5,053 any           0 equivalent    1,425
   ``gmb_line_engine_g_line_1_.u_engine`` defaults                                              5,093 any           0 equivalent    1,425
   ``gmb_line_engine_g_line_2_.u_engine`` defaults                                              5,063 any           0 equivalent    1,425
   ``gmb_line_engine_g_line_3_.u_engine`` defaults                                              5,104 any           0 equivalent    1,425
   ``gmb_slice_acc``                      defaults                                                737 any           0 equivalent        1
   ``gmb_sample_buffer``                  defaults                                             26,184 any           0 equivalent       27
   ``gmb_delay_gen``                      NUM_CHANNELS=128 SLICE_INDEX=0                        4,570 any         397 equivalent        8
   ``gmb_ingress_lane``                   SLICE_INDEX=0                                        11,307 any           0 equivalent       10
   ``gmb_sync_fifo__48dd419e``            DEPTH=2 WIDTH=106                                     1,067 reset         0 equivalent        1
   ``gmb_sync_fifo__db91617f``            DEPTH=8 WIDTH=81                                      5,744 reset         0 equivalent        3
   ``gmb_depth_start``                    ENGINE_ROOT_WIDTH=24 RESIDUE_WIDTH=40                 1,260 any           0 equivalent        1
   ``gmb_offset_gen``                     NUM_CHANNELS=128 SLICE_INDEX=0                        2,772 any           5 equivalent        2
   ``gmb_sync_fifo__dd54e4d2``            DEPTH=24 WIDTH=37                                     4,276 reset         0 equivalent        3
   ``gmb_tx_recursion``                   DIFFERENCE_WIDTH=37                                   9,980 any           0 equivalent        9
   ``gmb_aperture_weight``                APERTURE_WIDTH=27                                     3,155 any           0 equivalent        6
   ``gmb_radicand``                       NUM_CHANNELS=128 NUM_DIRECTIONS=5 TAG_WIDTH=13        4,444 any           0 equivalent    1,423
   ``gmb_sqrt_engine``                    RADICAND_WIDTH=47 TAG_WIDTH=16                        6,948 any           0 equivalent        4
   ``gmb_offset_interp``                  KNOT_SLOTS=3 MAX_LINES=4 WRITE_PORTS=1               18,710 any           0 equivalent       16
   ``gmb_knot_schedule``                  ENGINES=1 KNOT_SLOTS=3 MAX_LINES=4 NUM_CHANNELS=128   3,375 any           0 equivalent        6
                                          SLICE_INDEX=0
   ====================================== ==================================================== ====== ===== ========= ========== ========

Every part is equivalent, so the routed slice is proved equal to its RTL,
the delay generator inside it included. The outputs of line engines 1 to 3
that the slice leaves unread keep their drivers, so no bit of an engine is
held open. The 57 open bits of the slice's own proof are inputs of its
parts that their routed modules never read. The proof took 24 minutes,
most of it in the four line engines and ``gmb_radicand``, about 1,425 s
each, side by side.

3.3 Fast-corner arcs of XNOR2x2 and XOR2x2
------------------------------------------

The fast-corner library gives ``XNOR2x2`` and ``XOR2x2`` three timing arcs
from each input to ``Y``: a positive-unate and a negative-unate arc, each
under a condition on the other input, and a non-unate arc under no
condition. The slow-corner library has only the two conditioned arcs. The
flow links the slow-corner cells and maps the arcs of each corner onto
theirs, so at the fast corner the non-unate arc has no place and is passed
by (warning STA-1122 in the final report of every unit that has these
cells, which names the A input, but the B input is passed by alike). Each edge from input to output is still
timed at the fast corner by one of the two conditioned arcs, with the
fast-corner tables.

The arc that is passed by can be faster than the conditioned arc of the
same edges. Compared point by point, the delay tables of the fast-corner
library (``asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120``) put it at most 5.6 ps
ahead from A rising to Y falling and 6.2 ps from B rising to Y falling for
``XNOR2x2``, and 0.4 ps and 0.5 ps for ``XOR2x2``. A hold path through one
of these cells can therefore arrive up to about 6 ps earlier than the flow
reports, so a fast-corner hold slack under 6 ps does not prove hold on
paths through them. ``make pnr`` therefore times hold once more with the
fast-corner cells linked alone (``syn/layout/fast_hold.tcl``), where every
arc is timed. The table below gives that check for the runs of section 3,
as written to ``6_fast_hold.rpt``, with the count of ``XNOR2x2`` and
``XOR2x2`` cells and the worst hold slack of the paths through them.

.. table:: Fast-corner hold with every arc, in ps

   ========================== ======== ========= ========== ============
   Unit                       Flow, BC Every arc XNOR2x2,   Every arc,
                              hold     hold      XOR2x2     through them
   ========================== ======== ========= ========== ============
   ``gmb_cascade_node``           6.96      6.96         22        30.67
   ``gmb_power_ctrl``             5.23      5.23         33         9.74
   ``gmb_window_ctrl``            8.46      8.46          4        61.91
   ``gmb_artifact_corrector``     4.11      4.11        443        25.50
   ``gmb_sequencer``              6.15      6.15        362        20.11
   ``gmb_ingress_front``          2.43      2.43          1        46.03
   ``gmb_regs``                   8.06      8.06         45        11.13
   ``gmb_iq_demod``               5.55      5.55         86        61.20
   ``gmb_output_dma``             7.91      7.91        338        18.40
   ``gmb_record_check``           6.39      6.39         16        21.84
   ``gmb_slice_acc``              7.34      7.34          6        53.39
   ``gmb_line_engine``            7.87      7.87          0         none
   ``gmb_sqrt_engine``            3.10      3.10          0         none
   ``gmb_sample_buffer``          4.64      4.64         56       150.72
   ``gmb_offset_gen``             1.65      1.65         45        11.02
   ``gmb_delay_gen``              7.29      7.29        112        11.31
   ``gmb_slice``                  5.13      5.13        193        12.47
   ========================== ======== ========= ========== ============

In every unit the worst hold with every arc equals the flow's fast-corner
hold, so the skipped arc hides no hold path in these layouts. The paths
through ``XNOR2x2`` and ``XOR2x2`` keep at least 9.74 ps, in the power
controller.

The warnings of these runs also name ``XNOR2x1`` and ``XOR2x1``, which
eight units hold, 1 to 12 cells each. The fast-corner library gives them
the same non-unate arc, and by the same comparison it is up to 33.4 ps
ahead of the conditioned arc, from an input falling to ``Y`` falling. The
check with every arc times these cells too, so its worst slack covers the
paths through them, but its cell count and the last column of the table
take in ``XNOR2x2`` and ``XOR2x2`` only.

3.4 Hold repair
---------------

Every register-to-register path must cover the 50 ps clock uncertainty and
the skew of the tree, and the ports must cover the minimum delays of
section 1.1, so most repair buffers fix hold. The table below compares the
cells of the synthesized netlist, from the synthesis step of the same run,
with the hold buffers that the repairs after clock-tree synthesis and after
global routing inserted, from the logs of those steps, and says whether the
first repair stopped at its buffer limit. Where a repair padded hold in
more than one pass, the table gives the sum.

.. table:: Hold repair buffers

   ========================== =========== ========= ========= ========== ========
   Unit                       Synthesized Hold buf. Hold buf. Limit      Routed
                              cells       after CTS after GRT after CTS  cells
   ========================== =========== ========= ========= ========== ========
   ``gmb_cascade_node``             2,552       533        33 no            3,596
   ``gmb_power_ctrl``               6,105     1,369        78 no            8,625
   ``gmb_window_ctrl``             12,724     7,025       213 no           24,775
   ``gmb_artifact_corrector``      27,410    25,900    14,351 no           75,416
   ``gmb_sequencer``               39,053     8,782     3,073 yes          53,993
   ``gmb_ingress_front``           12,871     3,640     3,091 yes          24,170
   ``gmb_regs``                    30,146     8,703     8,442 yes          52,954
   ``gmb_iq_demod``                57,223    13,172       620 no           77,249
   ``gmb_output_dma``              81,058    18,586     5,914 yes         113,337
   ``gmb_record_check``             7,173     1,318        82 no            9,128
   ``gmb_slice_acc``                1,365       304        10 no            1,932
   ``gmb_line_engine``              4,431       458        30 no            5,494
   ``gmb_sqrt_engine``              5,117     1,156       644 yes           7,175
   ``gmb_sample_buffer``           21,515     5,123     2,099 yes          30,340
   ``gmb_offset_gen``              25,663     5,611     1,432 yes          33,841
   ``gmb_delay_gen``               45,361    10,000     2,061 yes          59,912
   ``gmb_slice``                   90,764    19,947    11,527 yes         126,847
   ========================== =========== ========= ========= ========== ========

Where the repair after clock-tree synthesis stopped at its limit, the
repair after global routing closed the rest of hold. The corrector ends
with 40,251 hold buffers against 27,410 synthesized cells. Its repair after
clock-tree synthesis inserted 25,254 of them, and 646 more after the setup
repair that followed, and its repair after global routing inserted 14,347
and then 4. Its clock tree spans a core of 40 macros with an insertion
delay of 481 ps to 500 ps (the tree builder's estimate), so every input
path is padded by a few hundred ps against the minimum input delay of
150 ps.

3.5 Borders
-----------

The border check of section 1.4 was run on the present sources and
constraints by

.. code-block:: sh

   make borders NPROC=4
   make borders BORDER_BUILD=gmb_bf128 NPROC=4

one after the other, on a machine of eight cores shared with other runs.
The target took 7 min and 5.8 GB for the small build and 11 min 30 s and
10.0 GB for the large build, most of it in synthesis. Both builds give the
same 41 port pairs with logic on both sides. Every one of them is covered
by rows of the border budgets whose stamps hold, so the target passes on
both builds, and every one of the 69 rows is at a finding in both. The
table below gives the port pairs of the small build by the units that they
join, with the worst bit of each unit pair as logic cells in the driver,
the top and the receiver. Their stamps are those of section 1.1.

.. table:: Border paths of gmb_bf64

   ========================== ========================== ===== ======================================== ======
   Driver                     Receiver                   Pairs Driver ports                             Cells
   ========================== ========================== ===== ======================================== ======
   ``gmb_window_ctrl``        ``gmb_regs``                   5 ``o_swap``, ``o_recording``,             8+0+15
                                                               ``o_bank_busy``, ``o_accept``,
                                                               ``o_overrun``
   ``gmb_regs``               ``gmb_slice``                  2 ``o_offset``, ``o_remap``                1+0+20
   ``gmb_power_ctrl``         ``gmb_cascade_node``           1 ``o_abandon``                            1+0+17
   ``gmb_iq_demod``           ``gmb_regs``                   1 ``o_bank_hold``                          3+1+13
   ``gmb_output_dma``         ``gmb_regs``                   1 ``o_dma_idle``                           4+0+13
   ``gmb_slice``              ``gmb_cascade_node``           3 ``o_acc_tag``, ``o_acc_valid``,          1+0+13
                                                               ``o_acc_partial``
   ``gmb_window_ctrl``        ``gmb_ingress_front``          1 ``o_recording``                           6+0+6
   ``gmb_artifact_corrector`` ``gmb_cascade_node``           1 ``o_chain_stop``                          2+1+8
   ``gmb_artifact_corrector`` ``gmb_regs``                   2 ``o_table_addr``, ``o_upper_addr``       10+0+1
   ``gmb_ingress_front``      ``gmb_window_ctrl``            1 ``o_tick``                                2+0+8
   ``gmb_sequencer``          ``gmb_window_ctrl``            6 ``o_bind_extension``, ``o_bind_ready``,   8+0+1
                                                               ``o_bind_record``, ``o_bind_bus_error``,
                                                               ``o_bind_reject``, ``o_bind_valid``
   ``gmb_window_ctrl``        ``gmb_sequencer``              2 ``o_deadline``, ``o_accept``              3+0+6
   ``gmb_window_ctrl``        ``gmb_power_ctrl``             2 ``o_recording``, ``o_window_start``       6+0+3
   ``gmb_window_ctrl``        ``gmb_slice``                  2 ``o_window_start``, ``o_recording``       1+0+8
   ``gmb_power_ctrl``         ``gmb_regs``                   1 ``o_abandon``                             1+1+6
   ``gmb_ingress_front``      ``gmb_slice``                  1 ``o_tick``                                2+0+5
   ``gmb_slice``              ``gmb_power_ctrl``             2 ``o_acc_final``, ``o_acc_valid``          2+0+5
   ``gmb_ingress_front``      ``gmb_cascade_node``           1 ``o_tick``                                2+0+4
   ``gmb_power_ctrl``         ``gmb_slice``                  2 ``o_abandon``, ``o_record_en``            1+0+5
   ``gmb_ingress_front``      ``gmb_power_ctrl``             1 ``o_tick``                                2+0+3
   ``gmb_power_ctrl``         ``gmb_window_ctrl``            1 ``o_abandon``                             1+2+2
   ``gmb_regs``               ``gmb_artifact_corrector``     2 ``o_table_data``, ``o_upper_data``        1+0+3
   ========================== ========================== ===== ======================================== ======

Five port pairs have logic in the top, those into ``i_bank_busy``,
``i_chain_stop``, ``i_fault_event`` and ``i_abandon_event``, and their
receivers' stamps leave the 200 ps for it. Several paths cross a unit from
border to border in one cycle. The window controller passes ``i_tick`` of
the ingress front through to ``o_recording``, ``o_window_start``,
``o_accept``, ``o_deadline``, ``o_overrun`` and ``o_swap``, and the
register file's ``o_enable`` and ``o_commit_pending`` through to
``o_accept``, ``o_overrun`` and ``o_swap``. The slice passes ``i_abandon``
of the power controller through to ``o_acc_valid``, and the power
controller passes ``i_recording`` through to ``o_record_en``. In the large
build the worst bit of a unit pair has up to three logic cells more or
fewer in all than in the small build, and the pairs of the slices and
cascade nodes come in 16 instances where the small build has 8.

The synthesis with the units kept misses the clock, and its timing is not
used by the check. In the small build it misses by 442 ps from the ingress
front's ``slot_r`` into the read issue of slice 6, a path whose driver is
registered and so is no finding. Its first 421 ps are one inverter at the
ingress front's ``o_slot`` with 69 loads in the top, which the check does
not see. In the large build it misses by 310 ps inside the corrector, from
lane 0's ``s1_valid_r`` to the line store's ``read_row_r``.

4 Limits
========

The figures hold for the sources and constraints they were measured on
(section 3). The following checks were not run or are weaker than they
look.

* Each unit and the slice are laid out alone against the port budgets of
  section 1.1. Neither build has been laid out whole on these sources, so
  paths between slices and the units around them are timed only by the
  placed estimate of synthesis (Timing at 360 MHz, section Builds).
* ``make borders`` shows that the stamps of every border path with logic
  on both sides add up to one period (section 3.5). Whether each unit
  meets its stamps is shown only by its layout against these constraints.
* The sample buffer alone times its three clock ports as one synchronous
  group, each with a tree of its own. In a slice the three clocks share
  one root, and the slice row is the figure for that case.
* ``gmb_ingress_lane`` is not in ``PNR_UNITS``. On these sources it is laid
  out only inside the slice.
* The units were laid out in the several calls of section 3, not in one.
  ``make pnr`` over all seventeen units of ``PNR_UNITS`` has not been run in
  one call on these sources. The layout run of the slice did not end its
  own equivalence step, and the slice was proved by ``make pnr-equiv``.
* The routed delay generator and slice are proved part by part. The proof
  holds at 0 the bits that the layout left without a driver because nothing
  across a kept border reads them, and ``gmb_sync_fifo`` is proved from
  reset only (section 3.2).
* The fast-corner check with every arc gives its cell count and the slack
  through the cells for ``XNOR2x2`` and ``XOR2x2`` only. ``XNOR2x1`` and
  ``XOR2x1`` lose the same arc in the flow and are covered only by the
  worst slack of the check (section 3.3).
* The router's own rule check is the only design-rule check. There is no
  sign-off deck for ASAP7 in the flow, and the fakeram macros have no GDS
  view, so neither DRC nor LVS of the merged GDS was run.
* Power, IR drop and antenna figures are in the flow's reports but were not
  judged against a target.
