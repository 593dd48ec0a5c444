.. ============================================================================
.. timing.rst  Synthesis timing of the units and builds at 360 MHz
.. ============================================================================

=====================
Timing at 360 MHz
=====================

1 Design
========

Both builds, and every unit alone, are synthesized at the slow corner of the
ASAP7 libraries against ``syn/constraints.sdc``. The clock period is
2,778 ps with 50 ps of uncertainty, and every port gets 30 % of the period
outside the block. The target is the single 360 MHz core clock of the
requirements, so every setup slack must be zero or positive. The SDC holds
one exception, the false path from ``i_rst_n``, which applies only in runs
that leave the reset to layout, such as ``make synth``. The reset is timed
from the block pin by ``make synth-reset`` (section 6).

A unit alone sees the same 30 % budget on its own ports, but for the ports
of the border budgets (Layout of the Units, section Constraints). This is
pessimistic where an input comes from a register of a neighbouring unit. A
path that starts at a port of a unit alone is called a port path below, and
it is judged again inside the builds, where it runs from register to
register or from a port of the block.

The slack in the tables is the one that synthesis reports with ideal clocks
and wire loads taken from fan-out, before any buffering or resizing. Beside
it is the slack that synthesis estimates for the placed design, with wires,
clock tree and port buffers. The two differ in both directions, and neither
replaces the layout run.

Both builds are held to 50 ps of setup slack or more. Synthesis draws its
cells anew after any change of the text, and a change in one unit has moved
the worst path of a build by up to about 200 ps, so a build that only just
meets the clock can be taken below zero by unrelated work. The paths that came out
under 50 ps in a build were therefore cut in the RTL (section 4.2), and those
still under it are listed in the known issues.

2 Commands
==========

The figures of this document were measured by the synth target. The large
build is the default top and the small build is named with its list:

.. code-block:: sh

   make synth
   make synth SYNTH_TOP=gmb_bf64 SYNTH_LIST=rtl/gmb_bf64.f

A unit is synthesized alone with the small build's list, which holds every
source the unit needs, for example:

.. code-block:: sh

   make synth SYNTH_TOP=gmb_sequencer SYNTH_LIST=rtl/gmb_bf64.f

The report is ``build/synth/<top>/synth.log``. It lists the five worst
endpoints of the design and then the five worst from register to register,
which a port path can hide in the first list. Its last timing report lists
every failing endpoint with its start point, one line each, followed by the
worst path of every port bus (section 5).

The synth-margin target takes the same arguments and runs the same
synthesis against a copy of the SDC with ``SYNTH_MARGIN`` ps (50 by default)
more clock uncertainty. The copy and the report are written to
``build/synth_margin/<top>``, and the failing endpoints of that report are
the endpoints with less slack than the margin. Synthesis works harder on
paths that miss, so the margin run serves only to find the paths to cut.
Every figure of the tables comes from ``make synth``.

.. code-block:: sh

   make synth-margin SYNTH_TOP=gmb_bf64 SYNTH_LIST=rtl/gmb_bf64.f

The thread count changes the run time but not the netlist.

Section 3.1 gives the sources of each build run, and section 3.2 those of
each unit row. The IQ demodulator of section 3.3, the failing paths of
sections 4.1 and 4.2 and the port paths of section 5 come from the sources
of release 1.1, before the units of multi-line acquisition changed, but
for those that a table says were measured on the present sources. A
release must repeat every run on the sources that ship.

3 Results
=========

3.1 Builds
----------

The table below gives the two builds on the sources that ship. Slacks are
in ps.

.. table:: Builds at 2,778 ps

   ============= ================================================== ========= ======= ========= ========== ==================================================
   Build         Make target                                        Cells     Worst   Total     Placed     Worst path
                                                                              slack   negative  estimate
   ============= ================================================== ========= ======= ========= ========== ==================================================
   ``gmb_bf64``  ``make synth SYNTH_TOP=gmb_bf64                    1,020,521    70.3         0         95 wide record check, line unit ``digits_low_r[3]``
                 SYNTH_LIST=rtl/gmb_bf64.f NPROC=2``                                                       to ``partial_low_r[32]``
   ``gmb_bf128`` ``make synth NPROC=2``                             1,752,260    46.2         0         95 wide record check, line unit ``digits_low_r[3]``
                                                                                                           to ``partial_low_r[32]``
   ============= ================================================== ========= ======= ========= ========== ==================================================

Both builds meet the clock by the slack of ideal clocks. The small build
has more than the 50 ps of section 1, but the large build has 46.2 ps, on
the line unit's partial product (K104). The next endpoints of both builds
are further bits of the line unit's partial products (``partial_low_r[33]``
at 123.4 ps and 104.1 ps), and the wide check's serial multiplier follows
in the large build (125.2 ps). The latest path of the placed estimate runs
inside lane 0 of the corrector in both builds, from ``s2_entry_r`` to
``s3_x_high_r`` in the small build and from ``s3_weight_r`` to
``s4_high_r`` in the large one. Synthesis took 4.2 GB of memory for the
small build and 6.9 GB for the large one, side by side on two threads
each.

3.2 Units
---------

The table below gives, for each unit synthesized alone, its size, its
worst setup slack, its total negative slack, the slack estimated for the
placed design and its worst path. Slacks are in ps. A worst path that
starts at an input (``i_``) is a port path. The rows of the flat units of
``PNR_UNITS`` come from the synthesis that ``make pnr`` ran first for each
unit on the sources that ship, with the arguments of ``make synth
SYNTH_TOP=<unit> SYNTH_LIST=rtl/gmb_bf64.f`` and the border budgets of the
constraints (Layout of the Units, section Results). The row of
``gmb_record_check_wide`` comes from ``make synth
SYNTH_TOP=gmb_record_check_wide SYNTH_LIST=rtl/gmb_bf128.f NPROC=2`` on the
sources that ship. The other rows come from release 1.1 or an earlier tree.
The rows of ``gmb_delay_gen`` and ``gmb_slice`` were measured flat on such
a tree. ``make synth`` now keeps their parts as modules for the layout
(``SYNTH_KEEP``), and ``SYNTH_KEEP=`` on the command line gives the flat
form again.

Synthesized with its parts kept, as the synthesis step of ``make pnr``
does, the delay generator (45,361 cells) reports -1,257.7 ps and a total
negative slack of -786,130.4 ps, and the slice (90,764 cells) -1,405.4 ps.
In both runs the worst path starts at the square-root engine's ``root_r`` of
stage 23 and runs through the offset generator's adder to the interpolator's
``knot_offset_r``, where the last full adder drives 96 loads across the
border of the kept interpolator with no buffer (1,995 ps on one cell). The
placed estimate of the same runs, which buffers such nets, meets the clock
with 54 ps and 32 ps, and the layout of these netlists is given in Layout of
the Units, section Units. The figures are therefore those of a netlist
before buffering, and the flat rows of the table are the ones that
describe the units' logic. The flat form was not synthesized on the present
sources.

.. table:: Units alone at 2,778 ps

   ========================== ========= ========= ========== ========== ==================================================================================
   Unit                       Cells     Worst     Total      Placed     Worst path
                                        slack     negative   estimate
   ========================== ========= ========= ========== ========== ==================================================================================
   ``gmb_regs``                  30,146     151.6          0         18 write strobe ``w_strb_r`` to the coefficient bank ``coeff_r``
   ``gmb_regs_banks``            12,682       262          0         30 port ``i_read_channel_index`` to ``o_read_channel_value``
   ``gmb_regs_events``            3,504       264          0        478 port ``i_record_late_event`` to ``counter_r``
   ``gmb_window_ctrl``           12,724     427.9          0        188 port ``i_tick`` to ``o_swap``
   ``gmb_sequencer``             39,053       6.9          0        209 port ``i_line_mode`` to ``ar_addr_r``
   ``gmb_record_check``           7,173     707.2          0        653 multiplier ``carry_r`` to ``result_r``
   ``gmb_record_check_wide``     17,041     283.2          0        319 line unit ``digits_low_r`` to the partial product ``partial_low_r``
   ``gmb_ingress_front``         12,871     353.3          0        129 ``slot_r`` to port ``o_tick``
   ``gmb_sample_buffer``         21,515     273.0          0        190 port ``i_dly_tag`` to the issue's ``request_phase_r``
   ``gmb_read_scheduler``         9,395     102.3          0   not read not read (``SYNTH_LIST=rtl/gmb_bf128.f``)
   ``gmb_delay_gen``             42,123       138          0        229 transmit recursion ``step_difference_r`` to ``sum_r``
   ``gmb_offset_gen``            25,663     345.9          0        446 radicand ``y1_depth_x_r`` to ``y2_product_low_r``
   ``gmb_sqrt_engine``            5,117     803.8          0        852 stage 23 to the remainder of stage 24
   ``gmb_line_engine``            4,431     189.6          0        347 port ``i_phase`` to ``select_coeff_r``
   ``gmb_slice_acc``              1,365     247.9          0        308 port ``i_channel`` to the partial queue
   ``gmb_slice``                 83,897      85.4          0        267 offset generator ``sine_r`` to delay generator ``product_low_r``
   ``gmb_cascade_node``           2,552     210.7          0        384 port ``i_chain_tag`` to ``skid_tag_r``
   ``gmb_artifact_corrector``    27,410    -218.5  -18,978.7          7 port ``i_desc`` to the plan's ``store_sine_r``
   ``gmb_output_dma``            81,058    -433.7  -84,030.6          9 port ``i_line_fields`` to a context's ``page_r``
   ``gmb_dma_planner``            3,845      65.9          0   not read not read (``SYNTH_LIST=rtl/gmb_bf128.f``)
   ``gmb_dma_writer``             3,332       951          0        876 port ``i_axi_awready`` to ``o_issue_ready``
   ``gmb_dma_packer``               670     203.5          0        196 port ``i_first`` to ``o_beat``
   ``gmb_power_ctrl``             6,105     307.6          0        279 port ``i_fnumber`` to ``scale_r``
   ``gmb_iq_demod``              57,223     334.0          0        311 mixer ``s2_cos_r`` to ``s3_parts_i_r``
   ========================== ========= ========= ========== ========== ==================================================================================

The sequencer's worst path starts at the line mode of its register port
(``i_line_mode``) and ends in the read address, which is summed for each
want before the pick. It had 16.6 ps in the run before the line unit
registered its digits, with the same logic. Inside the builds the line mode
comes from a register of the register unit, and the sequencer's worst path
from register to register, the line unit's ``partial_high_r``, has
240.6 ps.

The corrector is synthesized and laid out with its line store. Its worst
path is a port path from the window descriptors into a kept field of the
plan, and its worst from register to register (-215.5 ps) runs from lane
0's ``s1_valid_r`` through the store's enable, which reaches every macro,
into the part select ``read_part_r``. Both count the fan-out of nets that
no buffer drives yet. The placed estimate meets the clock with 7 ps, and
the routed unit meets it with 74.98 ps (Layout of the Units, section
Units). The output DMA's worst path starts at the line fields of its
input, and its worst from register to register has 97.9 ps. The line engine's port path is
the subject of section 4.2.

3.3 IQ demodulator
------------------

The filter of the IQ demodulator (``gmb_iq_demod``) holds four copies of
each coefficient in stage 4 (``s4_coeff_i_r`` and ``s4_coeff_q_r``), one for
each sample piece of the I and the Q term, and each copy feeds the two
partial products of its piece alone. The copies are kept apart in
synthesis. The table below gives the worst path of the unit in each run.
Slacks are in ps, and cells are those of the path, the launching register
excluded.

.. table:: Worst path of gmb_iq_demod

   =========== ================================================== ===== ======== ================================================
   Run         Make target                                        Cells    Slack Path
   =========== ================================================== ===== ======== ================================================
   Small build ``make synth SYNTH_TOP=gmb_bf64                     none     none no path of the unit among the five worst, so
               SYNTH_LIST=rtl/gmb_bf64.f``                                       none under the build's worst of 0.9
   Large build ``make synth``                                      none     none no path of the unit among the five worst, so
                                                                                 none under the build's worst of 85.0
   Unit alone  ``make synth SYNTH_TOP=gmb_iq_demod                   33    360.5 ``token_r[6][0]`` through the low accumulator
               SYNTH_LIST=rtl/gmb_bf64.f``                                       add to ``s7_emit_low_q_r[2][11]``
   =========== ================================================== ===== ======== ================================================

The unit alone has 56,759 cells, 10,406 of them registers, and the placed
estimate of synthesis leaves 216 ps. No port path of the unit is among its
five worst endpoints. The coefficient copies add 432 registers. Before
them the unit alone had 53,599 cells and 216.9 ps, from ``s4_coeff_r`` to
``s5_parts_i_r``, in the synthesis step of ``make pnr
SYNTH_TOP=gmb_iq_demod SYNTH_LIST=rtl/gmb_bf64.f``.

4 Failing paths
===============

4.1 IQ filter in the small build
--------------------------------

With one coefficient register per tap, every failing endpoint of ``make
synth SYNTH_TOP=gmb_bf64 SYNTH_LIST=rtl/gmb_bf64.f`` was a partial product
of the IQ filter, launched by bit 1 of a tap's coefficient. The bit drove,
through inverters with fan-outs of 24 to 35, the select of the
partial-product bits of the I and the Q term, which took 1,328 ps after the
clock-to-output delay of the register. The table below lists those
endpoints. Slacks are in ps, and the total negative slack was -217.1 ps.

.. table:: Failing endpoints of gmb_bf64 with one coefficient register

   ======================= ============================= =======
   Start                   End                           Slack
   ======================= ============================= =======
   ``s4_coeff_r[3][1]``    ``s5_parts_i_r[3][55]``       -55.1
   ``s4_coeff_r[3][1]``    ``s5_parts_q_r[3][55]``       -49.9
   ``s4_coeff_r[3][1]``    ``s5_parts_q_r[3][12]``       -43.5
   ``s4_coeff_r[5][1]``    ``s5_parts_i_r[5][55]``       -26.9
   ``s4_coeff_r[3][1]``    ``s5_parts_i_r[3][54]``       -17.8
   ``s4_coeff_r[3][1]``    ``s5_parts_q_r[3][54]``       -12.8
   ``s4_coeff_r[0][1]``    ``s5_parts_i_r[0][55]``       -11.1
   ======================= ============================= =======

The path was cut like the radicand (section 4.2), with one copy of the
coefficient for each sample piece of each term (section 3.3), without a
change of the pipeline depth. A version that held each coefficient as
radix-4 Booth digits in stage 4 instead left the IQ filter of the small
build 43.8 ps short and gave -140.5 ps on a delay generator path that had
met, and was not taken.

4.2 Units alone and earlier cuts
--------------------------------

Before the IQ demodulator was integrated, both builds met the clock with
more than 50 ps. ``gmb_line_engine`` alone has 189.6 ps on its worst
path, from port ``i_phase`` through the coefficient table to
``select_coeff_r``, and ``gmb_cascade_node`` has 210.7 ps on its worst path
from port ``i_chain_tag`` (section 3.2).

The port paths of ``gmb_regs`` (-22 ps from ``i_record_bus_error_event``)
and ``gmb_dma_planner`` (-66 ps from ``i_region_head``) were cut earlier by
an event register stage at the port of the registers and by forming each
context's next burst before the region head selects it. The rows of
``gmb_read_scheduler`` and ``gmb_dma_planner`` were measured after that
change with ``SYNTH_LIST=rtl/gmb_bf128.f``, and their placed estimate was
not read.

The paths below came out under 50 ps in a build and were cut in the RTL
without a change of any pipeline depth. The table gives the slack before the
cut in ``make synth`` and in ``make synth-margin``, whose 50 ps of extra
uncertainty take 50 ps off the slack of a given netlist, and the worst
slack of the build before the IQ demodulator was integrated, below which
no path of the build lay. In the release 1.1 runs of both builds none of
these paths failed. Their margin against 50 ps in those runs was not
read.

.. table:: Paths cut for the 50 ps margin

   ============= ============================================================= ========== ========== =========
   Build         Path                                                          Before,    Before,    Before IQ
                                                                               synth      margin
   ============= ============================================================= ========== ========== =========
   ``gmb_bf64``  cascade node, ``skid_valid_r`` to ``o_chain_value``           -167.9     not run    137.0
   ``gmb_bf64``  corrector, ``s3_x_low_r`` to ``s4_low_r``                     41.3       not run    137.0
   ``gmb_bf64``  corrector, ``s4_low_lower_r`` to ``s5_result_r``              34.2       not run    137.0
   ``gmb_bf64``  output DMA, ``s2_first_r`` to ``region_count_r``              -132.4     not run    137.0
   ``gmb_bf64``  offset interpolator, ``i1_fraction_r`` to ``i2_low_r``        -16.6      -3.2       137.0
   ``gmb_bf64``  radicand, ``y1_sine_r`` to ``y2_product_middle_r``            not run    -35.9      137.0
   ``gmb_bf64``  line engine, ``filter_weight_r`` to ``scale_product_r``       19.9       18.7       137.0
   ``gmb_bf128`` line engine, ``filter_weight_r`` to ``scale_product_r``       not run    32.0       66.3
   ``gmb_bf128`` sequencer ``state_r`` to record check ``xm_valid_r``          31.6       over 32.0  66.3
   ``gmb_bf128`` power controller, ``element_r`` to ``product_r``              22.7       not run    66.3
   ============= ============================================================= ========== ========== =========

The cuts are these:

* The cascade node keeps the ownership of each queued partial in a register
  beside the entry, judged by the wake samples of the next cycle, and selects
  its add by that ownership and the tag compare alone. The ownership of the
  chain and skid tokens is formed for each source apart, with the wake
  samples of all windows compared side by side, and the skid flag selects
  single bits. Synthesis still moves the select into the adder's operand and
  builds the add as a ripple chain, but the select now starts from
  registers.
* The power controller takes its aperture product as two partial products
  on the element bits below and above bit 4, registered in one cycle and
  summed in the next. The wake samples are then published one cycle later,
  in slot 5 of period 241 in the large build, inside the bound of slot 7.
* The corrector forms its low product as two products on the weight bits
  below and above bit 9. The first form summed them with the rounding and
  the addend in the next stage, which then failed (the third row). The
  addend is now added in the output register, ahead of the saturation, so
  that no stage holds more than two carry chains in a row.
* The DMA packer keeps the beat-closing condition of the next sample in a
  register beside its phase, one for each sample format. The emit of a
  continuing line no longer waits for the first-sample select and the byte
  offset, whose fan-out over the beat register filled the cycle ahead of the
  line FIFO's region counts.
* The offset interpolator forms each slope half as the sum of the
  difference shifted by each set fraction bit, gated by that bit. As a
  multiply, synthesis recoded the fraction, and the recoder and its select
  buffers took a third of the cycle ahead of the adder.
* The radicand keeps one copy of the sine per piece product. The shared
  copy and its recoder drove the partial products of all three multiplies,
  and their slew took a third of the cycle ahead of the adder.
* The line engine takes the weight product as two partial products on the
  weight halves in its scale stage and adds them with the rounding constant
  in its round stage. The engine keeps its six stages.
* The record check reads the liveness of the scan pair by index from a
  vector of all pairs. With a compare per pair, the path of the large build
  ran through a chain of about one gate per pair.

Both margin runs before the cuts had the qualified emit and no cut. The
large build's run did not show the record check path among its five worst.
The first four rows come from runs of the small build on the trees before
and between the cuts, each row from the run that showed it as the worst internal path.
A copy of the weight for the corrector's high product was tried against the
corrector's worst path in the release 1.1 builds, but synthesis merged it with the weight register and
the corrector alone came out unchanged, so it was not kept.
The -16.6 ps and 19.9 ps come from the
earlier runs of the small build with and without the qualified emit, on the
tree of the figures that this section replaces. The 31.6 ps is a run of the
large build with the first three cuts in. "Not run" means that no run of
that kind was made before the cut.

The paths below failed in earlier runs and were cut in the RTL. The table
gives each earlier slack and the worst slack of the same unit or build in
section 3 before the IQ demodulator was integrated, below which no path
of it lay, taken over internal paths for an internal one.

.. table:: Paths cut since the earlier runs

   ==================== ============================================================= ========= =========
   Unit                 Path                                                          Earlier   Before IQ
   ==================== ============================================================= ========= =========
   ``gmb_bf128``        offset generator, knot position accumulator                   -60       66.3
   ``gmb_bf128``        port ``i_axil_awaddr`` to the channel table of the banks      -44       -1.0
   ``gmb_bf64``         read scheduler, ``e_base_r`` to ``f_quotient_r``              -41       137.0
   ``gmb_slice``        offset generator, ``y1_sine_r`` to ``y2_product_low_r``       -125      85.4
   ``gmb_output_dma``   port ``i_ring_slot_shift`` to ``ctx_page_r``                  -180      336.9
   ``gmb_sequencer``    port ``i_tx_index`` to ``want_valid_r`` and ``drop_r``        -208      157
   ==================== ============================================================= ========= =========

The register banks now write the channel word one cycle after the host
write, from registers, rather than through the write decode from the port.
The sequencer wrapped the trigger index twice and compared the result with
the tags of four slots in the cycle after the trigger. It now registers the
tags of the transmit and its two successors in that cycle, taking both
wraps side by side, and matches them against the slots in the next cycle.
Binding therefore comes two cycles after the trigger, which is far ahead of
the record deadline.

4.3 Line unit in the large build
--------------------------------

The line unit of the wide record check registers its operands in one stage
and forms its two 17 x 17 bit partial products in the next. With the
second operand registered as a word, synthesis built each partial product
from radix-4 digits and recoded the operand inside the partial product
stage. In a run of ``make synth NPROC=2`` on the sources before the change,
that stage missed the clock by 11.4 ps, with a total negative slack of
-18.1 ps. The recoder took the path to 766 ps after the clock edge, through
the operand register (fan-out 21), an inverter (fan-out 18), an AO32 gate,
a second inverter (fan-out 13), an OR2 and an OA332 gate, ahead of the
adder tree and its carry chain.

The operand stage now registers the radix-4 digits of the second operand,
recoded from the operand select. Each of the nine digits of its low 16 and
of its high 17 bits is held as a negate, a one and a two flag. The partial
product stage adds the rows of the first operand that the digits select,
with the ones that complete the negated rows as one more word. No cycle,
result or port changes. The table below gives the worst path of the
partial product stage in each run before and after the change. Slacks are
in ps.

.. table:: Worst path of the line unit's partial products

   =========== ============================================= ======================== ======== ======================== ========
   Run         Make target                                   Path before              Before   Path after               After
   =========== ============================================= ======================== ======== ======================== ========
   Wide check  ``make synth SYNTH_TOP=gmb_record_check_wide  ``operand_b_r[2]`` to       134.2 ``digits_low_r[3]`` to      283.2
               SYNTH_LIST=rtl/gmb_bf128.f NPROC=2``          ``partial_low_r[32]``             ``partial_low_r[32]``
   Sequencer   ``make synth SYNTH_TOP=gmb_sequencer          ``operand_b_r[2]`` to       132.5 ``digits_high_r[0]`` to     240.6
               SYNTH_LIST=rtl/gmb_bf128.f NPROC=2``          ``partial_low_r[32]``             ``partial_high_r[31]``
   Large build ``make synth NPROC=2``                        ``operand_b_r[2]`` to       -11.4 ``digits_low_r[3]`` to       46.2
                                                             ``partial_low_r[32]``             ``partial_low_r[32]``
   =========== ============================================= ======================== ======== ======================== ========

In the large build the digit selects now end 498 ps after the clock edge,
behind the digit register (fan-out 19), an inverter (fan-out 19), an OR3
and an XOR2 gate. Synthesis spent most of the time saved on a smaller
adder, whose tree and carry chain took 2,153 ps against 1,955 ps before, so
the path gained 57.6 ps rather than the 268 ps of the select. It is still
the worst path of the large build and has less than the 50 ps of section 1
(K104). Synthesis sizes the adder by its placed estimate, which buffers the
two nets of fan-out 19 that the slack of ideal clocks counts unbuffered. A
version that held each digit twice, one copy for each half of its row, gave
320.9 ps in the wide check alone and was not synthesized in a build.

5 Port paths
============

5.1 Rule and report
-------------------

Every port is registered at both ends of the block, so the logic between an
input port and its first register, and between the last register and an
output port, should be no more than a compare or a select. A decode, an
adder, an arbiter or a queue status behind a port is cut with a register,
and a registered ready gets a skid entry.

The synthesis script reports the worst path of every port bus after the
failing endpoints. ``syn/port_paths.py`` reads that report and prints the
worst path of each port group, with its start and end point, the number of
cells on it (the launching register excluded), the cell types and the
slack:

.. code-block:: sh

   python3 syn/port_paths.py build/synth/gmb_bf64/synth.log

5.2 Paths cut
-------------

The table below compares the port paths of ``gmb_bf64`` that reached a
decode, an adder or a queue status before their first register, in a run
of ``make synth SYNTH_TOP=gmb_bf64 SYNTH_LIST=rtl/gmb_bf64.f`` on the
sources just before the cuts and in the run of section 5.3. Slacks are in
ps. No port report of ``gmb_bf128`` was made before the cuts.

.. table:: Port paths of gmb_bf64

   ============================== ================================== ======================================== ===== ================================== =======
   Group                          Start                              End                                      Cells Logic                                Slack
   ============================== ================================== ======================================== ===== ================================== =======
   AXI4-Lite in                   ``i_axil_wvalid``                  ``u_regs.w_data_r``                          3 handshake gate, load enable         1515.8
   AXI4 read data and response    ``i_axi_rid``                      ``u_sequencer.raw_r``                        9 ID select, lane compare             1016.4
   AXI4 write response, readies   ``i_axi_awready``                  ``u_output_dma.u_writer.aw_skid_addr_r``     5 skid select                         1251.8
   AXI4 read address ready        ``i_axi_arready``                  ``u_sequencer.tag_r``                        7 enable of the allocated slot        1123.9
   Sample streams                 ``i_afe_tvalid``                   ``u_ingress_front`` ``count_r``              8 OR of arrivals, realign select      1258.5
   Trigger                        ``i_trig_frame_start``             ``u_window_ctrl.end_period_r``               9 acceptance, swap, bank select       1083.4
   Reset                          ``i_rst_n``                        every register                               - synchronous reset                  untimed
   AXI4-Lite out                  ``u_regs.u_table.capture_r``       ``o_axil_arready``                           2 busy and reset gate                 1543.6
   AXI4 read address              ``u_sequencer.ar_valid_r``         ``o_axi_arvalid``                            1 reset gate                          1754.2
   AXI4 write address and data    ``u_output_dma.u_writer``          ``o_axi_awlen``                              2 buffer                              1683.6
   Stream and response readies    ``i_rst_n``                        ``o_afe_tready``, ``o_axi_bready``           0 no register (K60)                  untimed
   Interrupt                      ``u_regs.u_events.irq_status_r``   ``o_irq``                                    3 OR of enabled causes                1617.6
   ============================== ================================== ======================================== ===== ================================== =======

The write address was decoded from the port in the cycle of its handshake,
and this path failed the clock. The register port now takes the address,
data and strobes of a write and the address of a read into registers and
decodes them in the next cycle, which adds one cycle to every access
(Interface Specification, section Access rules). The DMA writer ends its
address and data channels in an output register with a skid entry, so
``awready`` and ``wready`` steer only that slice, and it registers the
write response before the response queue. The window control forms the end
period of both banks and the next frame number from registers, the ingress
front forms its beat sums from registers, and the sequencer counts read
beats per slot, so these ports only select. The cell count of ``wready``
grew because the port now steers 129 bits of the slice through buffers.

5.3 Worst path of each group
----------------------------

The two tables below give the worst path of each port group in
``make synth SYNTH_TOP=gmb_bf64 SYNTH_LIST=rtl/gmb_bf64.f`` and in
``make synth`` (``gmb_bf128``) on the sources of release 1.1. Slacks are in ps.
The end points are under ``u_top``.

.. table:: Port paths of gmb_bf64

   ============================== ================================== ================================================ ===== ================================== =======
   Group                          Start                              End                                              Cells Logic                                Slack
   ============================== ================================== ================================================ ===== ================================== =======
   AXI4-Lite in                   ``i_axil_wvalid``                  ``u_regs.w_data_r``                                  3 handshake gate, load enable         1525.7
   AXI4 read data and response    ``i_axi_rid``                      ``u_sequencer.raw_r``                                6 slot compare, beat bit, enable       983.1
   AXI4 write response, readies   ``i_axi_awready``                  ``u_output_dma.u_writer.u_aw_slice.skid_r``          5 skid select                         1261.3
   AXI4 read address ready        ``i_axi_arready``                  ``u_sequencer.tag_r``                                9 enable of the allocated slot        1012.3
   Sample streams                 ``i_afe_tvalid``                   ``u_ingress_front`` ``count_r``                      7 OR of arrivals, realign select      1340.6
   Trigger                        ``i_trig_valid``                   ``u_window_ctrl.period_r``                           7 acceptance, load enable             1204.6
   Reset                          ``i_rst_n``                        every register                                       - synchronous reset                  untimed
   AXI4-Lite out                  ``u_regs.u_table.read_pending_r``  ``o_axil_arready``                                   2 busy and reset gate                 1613.2
   AXI4 read address              ``u_sequencer.ar_valid_r``         ``o_axi_arvalid``                                    1 reset gate                          1748.7
   AXI4 write address and data    ``u_output_dma.u_writer``          ``o_axi_awlen``                                      2 buffer                              1683.6
   Stream and response readies    ``i_rst_n``                        ``o_afe_tready``, ``o_axi_bready``                   0 no register (K60)                  untimed
   Interrupt                      ``u_regs.u_events.irq_status_r``   ``o_irq``                                            3 OR of enabled causes                1605.3
   ============================== ================================== ================================================ ===== ================================== =======

.. table:: Port paths of gmb_bf128

   ============================== ================================== ================================================ ===== ================================== =======
   Group                          Start                              End                                              Cells Logic                                Slack
   ============================== ================================== ================================================ ===== ================================== =======
   AXI4-Lite in                   ``i_axil_wvalid``                  ``u_regs.w_data_r``                                  4 handshake gate, load enable         1441.9
   AXI4 read data and response    ``i_axi_rid``                      ``u_sequencer.raw_r``                                7 slot compare, beat bit, enable      1052.3
   AXI4 write response, readies   ``i_axi_wready``                   ``u_output_dma.u_writer.u_w_slice.data_r``           6 skid select, buffers                1085.7
   AXI4 read address ready        ``i_axi_arready``                  ``u_sequencer.tag_r``                                8 enable of the allocated slot        1171.7
   Sample streams                 ``i_afe_tvalid``                   ``u_ingress_front`` ``hold_r``                       5 load enable of the stream hold      1140.3
   Trigger                        ``i_trig_frame_start``             ``u_window_ctrl.end_period_r``                       9 acceptance, swap, bank select       1100.3
   Reset                          ``i_rst_n``                        every register                                       - synchronous reset                  untimed
   AXI4-Lite out                  ``u_regs.u_table.capture_r``       ``o_axil_arready``                                   1 busy and reset gate                 1608.2
   AXI4 read address              ``u_sequencer.ar_valid_r``         ``o_axi_arvalid``                                    1 reset gate                          1739.9
   AXI4 write address and data    ``u_output_dma.u_writer``          ``o_axi_awlen``                                      2 buffer                              1683.6
   Stream and response readies    ``i_rst_n``                        ``o_afe_tready``, ``o_axi_bready``                   0 no register (K60)                  untimed
   Interrupt                      ``u_regs.u_events.irq_status_r``   ``o_irq``                                            3 OR of enabled causes                1605.2
   ============================== ================================== ================================================ ===== ================================== =======

The stream readies and the AXI4 response readies (``o_afe_tready``,
``o_axi_bready``, ``o_axi_rready``) are ``i_rst_n`` itself, and the reset
is untimed in synthesis, so those groups have no path. The block has no
input or output outside the groups of the tables. The trigger reaches the
window's end period through the acceptance, the swap decision and the bank
select. The rows of the AXI4-Lite inputs come from the release 1.1 runs,
and the other rows from the earlier runs with one coefficient register per
tap, whose RTL of those paths is the same. In those earlier runs the read address of the register
port was decoded at the port into the one-hot coefficient select
(``coeff_select_r``), a 64-way decode ahead of the first register that the
rule of section 5.1 does not allow for. The select is now decoded from the
held address in the next cycle, and ``i_axil_araddr`` reaches
``u_read.ar_addr_r`` through one cell with 1,831.1 ps in the small build and
1,831.0 ps in the large build. The other input paths are the handshake gating and one select into the port's first
register, and every output path is at most a gate behind its register,
``o_irq`` being the OR of the enabled causes.

The table below gives the port paths of the register block alone in
``make synth SYNTH_TOP=gmb_regs SYNTH_LIST=rtl/gmb_bf64.f`` on the present
sources. Slacks are in ps, and the end points are under ``gmb_regs``.

.. table:: Port paths of gmb_regs

   ============================== ================================== ================================== ===== ================================== =======
   Group                          Start                              End                                Cells Logic                                Slack
   ============================== ================================== ================================== ===== ================================== =======
   AXI4-Lite in                   ``i_axil_wvalid``                  ``w_strb_r``                           3 handshake gate, load enable         1555.9
   AXI4-Lite read address         ``i_axil_araddr``                  ``u_read.ar_addr_r``                   1 load enable                         1837.6
   Other inputs                   ``i_bank_busy``                    ``u_banks.coeff_r``                    9 bank lock, coefficient enable        854.6
   AXI4-Lite out                  ``u_table.read_pending_r``         ``o_axil_arready``                     1 busy and reset gate                 1591.8
   Interrupt                      ``u_events.irq_status_r``          ``o_irq``                              3 OR of enabled causes                1611.7
   Other outputs                  ``active_r``                       ``o_offset``                           5 bank select                         1205.2
   ============================== ================================== ================================== ===== ================================== =======

The same run on the sources before the change gave 5 cells and 1,439.7 ps
from ``i_axil_araddr`` to ``u_read.coeff_select_r``, and its worst
AXI4-Lite input was ``i_axil_arvalid`` to ``coeff_select_r`` (4 cells,
1,356.3 ps). In both builds ``i_bank_busy`` is driven inside the block, by
the window control and the bank hold of the IQ demodulator, so the lock path
is not a port path of the block.

No port path is among the five worst endpoints of either run. While the
ports were being registered, three runs of the small build on intermediate
sources gave +142.7 ps, +15.4 ps and +143.8 ps and one -129.7 ps, worst on
the radicand or on the cascade node path, so the node path moved by over
270 ps with changes that did not touch it before it was cut.

5.4 Read ID path
----------------

The sequencer keeps the beat count of each slot as a one-hot register, and
the bit of the current beat enables its 128-bit lane of ``raw_r``. The
path from ``i_axi_rid`` to ``raw_r`` therefore holds the slot compare, the
AND with that bit and the fan-out of the enable to the lane, and no select
of a count or lane compare. Every beat is written in the same cycle as
before, so no record moves against its deadline.

Both builds of section 5.3 were synthesized with this change, and their
read ID rows in section 5.3 show it. In ``gmb_bf64`` the path from
``i_axi_rid`` ends at ``u_sequencer.raw_r`` after 6 cells with 983.1 ps
(three gates of the slot compare, the OR and inverter of the lane enable,
each driving 129 loads, and the hold mux of the flop), and in ``gmb_bf128``
after 7 cells with 1,052.3 ps. No count select or lane compare is left on
it. The table below gives the worst path from ``i_axi_rid`` of the
sequencer alone, from ``make synth SYNTH_TOP=gmb_sequencer
SYNTH_LIST=rtl/gmb_bf64.f`` on the sources just before and just after the
change. Slacks are in ps.

.. table:: Read ID path of gmb_sequencer alone

   ====== ========================= ===== ============================================== =======
   Run    End                       Cells Logic                                          Slack
   ====== ========================= ===== ============================================== =======
   Before ``beat_r``                    6 slot decode, two-bit beat compare, enable       1147.8
   After  ``raw_r``                     6 slot decode, AND with the beat bit, enable      1174.2
   ====== ========================= ===== ============================================== =======

Synthesis of the unit alone already took the compare per slot before the
change, so the select of the count does not show there. In both runs the
last three cells are the buffered enable of one 128-bit lane and the hold
mux of its flops, and in the run before the change the same enable also
advanced the beat count, whose flop is the end that the report names. The
worst slack of the unit was 46.1 ps before and 80.5 ps after, both on the
register path from ``want_valid_r`` to ``ar_addr_r``, which the change does
not touch.

6 Reset
=======

``make synth`` builds no buffer tree for ``i_rst_n``, which reaches every
reset register of a build as one net, so it leaves the reset untimed.
``make synth-reset`` synthesizes each build again, one after the other, with
the reset timed from the block pin. Its estimate buffers every net of 16
register pins or more and keeps those buffers in the netlist, so the reset
is timed through a tree of inverters and buffers at the slow corner. The
report in ``build/synth_reset/<top>/synth.log`` gives the worst path from
``i_rst_n``, the worst path to the clock-gate enables, the path to each
ready that is ``i_rst_n`` itself (K60) and every reset endpoint with its
slack. ``syn/reset_paths.py`` then fails the target if no path from
``i_rst_n`` is timed, if fewer register data pins or clock-gate enables are
timed than the reset reaches, if a section is missing or a line cannot be
read, or if any slack is negative. The count of registers reached is taken
from the fan-out of the port in the netlist, apart from the timing.

``syn/reset_hold.tcl`` times hold on the same paths at the fast corner with
OpenSTA, on the netlist of the run, the fast-corner libraries and the
project SDC at its minimum delays. The netlist has no parasitics, so its
wires carry no load and its clocks are ideal.

The table below gives the runs of ``make synth-reset
RESET_BUILDS=gmb_bf64`` and ``make synth-reset RESET_BUILDS=gmb_bf128`` on
the sources that ship, side by side, each with its hold step run by the
target. Slacks are in ps.

.. table:: Reset from ``i_rst_n`` at 2,778 ps

   ============= ========= ======== ======== =========== =========== ======== ======== ==========
   Build         Registers Reached  Timed    Clock gates Worst setup Enables  Readies  Worst hold
                                             timed                                     (fast)
   ============= ========= ======== ======== =========== =========== ======== ======== ==========
   ``gmb_bf64``    217,234   21,718   21,718    73 of 73       424.2    886.6    825.3      128.6
   ``gmb_bf128``   379,594   30,023   30,023  113 of 113       169.4    914.4    782.6      137.1
   ============= ========= ======== ======== =========== =========== ======== ======== ==========

The reset reaches the registers through their own resets, because no
internal valid or stop is formed with it (Design Specification, section
Internal interfaces), and through the load enables of the IQ
demodulator's capture and the RAM enables of the register tables, which
are held low in reset. The registers that it does not reach are datapath
registers without a reset. The worst setup path of both builds ends in the wide record check's serial multiplier (``sum_r[78]`` in
``gmb_bf64`` and ``b_r[17]`` in ``gmb_bf128``), and the worst clock-gate
enable is that of a context group of the output DMA. Hold was timed on
21,804 and 30,153 endpoints. The readies ``o_afe_tready``, ``o_axi_bready``
and ``o_axi_rready`` are reached through the tree and one output buffer.
The placed estimates of the same runs meet the clock with 105 ps and 44 ps.

The run is a synthesis estimate, not a layout of either build. Wires are
taken by fan-out, clocks are ideal, and the tree is the one synthesis builds
rather than the one placement would build, so the slack after layout can
differ in either direction. The figures ``reach`` and ``wire_lag`` of the
estimate, which delay inputs read over a large die, were left at their
defaults. The hold run has no wires and ideal clocks, so it gives no skew
of the clock tree against the reset tree.

With the reset false-pathed as in ``make synth`` (``RESET_TO_LAYOUT=1``)
the check fails, because the report holds no path from ``i_rst_n``. This
was shown on the DMA packer (``gmb_dma_packer``) synthesized alone by the
same script, not on a build.

7 Not run
=========

The checks below were not run.

* Hold is not timed in synthesis. Only the reset paths are timed for hold,
  by OpenSTA on the netlist of ``make synth-reset`` (section 6).
* Neither build was laid out whole. The units and the slice were laid out
  alone (Layout of the Units, section Results).
* The margin runs were not run on the present sources, and of the units
  alone only the rows named in section 3.2 were. The delay generator and
  the slice were synthesized on them only with their parts kept.
* The synthesis report gives the worst path of a build and its failing
  endpoints, not the worst path inside each unit of a build, so the
  changed units have no figure of their own from the builds of section
  3.1, only from their syntheses alone (section 3.2).
