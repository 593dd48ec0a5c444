.. ============================================================================
.. netlist.rst  Sign-off runs of the synthesized small build
.. ============================================================================

=====================
Netlist Sign-off Runs
=====================

1 Design
========

The synthesized builds are checked in three ways before a release. The
synthesis of each build is proved equal to its RTL part by part, the
netlist of the small build (``gmb_bf64``) runs two top-level cases of the
cocotb testbench in place of the RTL, one with RF and one with IQ records,
and the same netlist is started from X in the four-state simulator to show
that every control output is known once reset is released, after a reset of
one cycle and after one of 16 cycles. All three are sign-off runs outside
CI. The tool behind each step and the reasons for the choices below are
given in Ganges-MLA flow tools.

The netlist simulated is the one that ``make synth SYNTH_TOP=gmb_bf64``
writes, at the slow corner of the ASAP7 libraries with the SRAM macros as
cells. Both simulations read it with the kit's behavioural cell models of
the typical corner and the macro models in ``rtl/macros``. Its top module
is renamed ``gmb_bf64_gates``, and ``dv/netlist/gmb_bf64_gates.sv`` takes
the RTL top's name and ports around it, so the testbench top is unchanged.
The netlist writes each unpacked array port as one vector, element 0 in the
highest bits as a packed concatenation of the array would place it, and the
wrapper packs the stream ports to match.

2 Commands
==========

The table below gives the make targets, what each reads and its run time in
the runs of section 3. The times were taken on the shared eight-core
machine while other syntheses, layouts and tests ran beside them.

.. list-table:: Sign-off targets
   :header-rows: 1
   :widths: 40 41 19

   * - Target
     - Reads
     - Run time
   * - ``make synth SYNTH_TOP=gmb_bf64
       SYNTH_LIST=rtl/gmb_bf64.f NPROC=2``
     - sources of ``rtl/gmb_bf64.f``
     - 4.2 GB, side by side with the large build
   * - ``make synth NPROC=2``
     - sources of ``rtl/gmb_bf128.f``
     - 6.9 GB
   * - ``make equiv SYNTH_TOP=gmb_bf64
       SYNTH_LIST=rtl/gmb_bf64.f NPROC=2 EQUIV_UNIT_JOBS=2``
     - sources of ``rtl/gmb_bf64.f``
     - 522 s of proofs, about 5 minutes of wall time, memory not recorded
   * - ``make equiv NPROC=2 EQUIV_UNIT_JOBS=2``
     - sources of ``rtl/gmb_bf128.f``
     - 789 s of proofs, about 7 minutes of wall time, memory not recorded
   * - ``make test-netlist``
     - ``build/synth/gmb_bf64/gmb_bf64.v``
     - 180 s (81 s build, 99 s for the two cases), memory not recorded
   * - ``make test-netlist-reset``
     - ``build/synth/gmb_bf64/gmb_bf64.v``
     - 11 s for both lengths, memory not recorded

``make synth SYNTH_TOP=gmb_bf64`` must run first for the two simulations.
``make equiv`` needs no earlier synthesis, because it synthesizes every
part itself. ``make equiv-whole SYNTH_TOP=gmb_bf64`` proves the netlist of
``make synth`` as one design. ``NETLIST_CASES`` lists the cases of ``make
test-netlist``, each as a test module of ``dv/top`` and one of its cases
(``test_top:stream_late_4 test_top_iq:iq24_decimation_2`` by default).
Every case runs, and the target fails if any case fails or leaves no
result. ``NETLIST_RESETS`` lists the reset lengths of ``make
test-netlist-reset`` in cycles (``1 16`` by default), which run one after
the other. ``EQUIV_UNIT_JOBS`` sets how many parts are proved side by side
(1 by default), each with ``NPROC / EQUIV_UNIT_JOBS`` threads, and
``EQUIV_UNIT_BUDGET`` the time limit of each in seconds (1,800).

3 Results
=========

Every run of this section was made on the sources that ship, with the
netlists of ``make synth SYNTH_TOP=gmb_bf64 SYNTH_LIST=rtl/gmb_bf64.f
NPROC=2`` (1,020,521 cells) and ``make synth NPROC=2`` (1,752,260 cells)
of Timing at 360 MHz, section Builds, but for the further cases of section
3.2, which were run on earlier trees. The line store is a part of its own,
so the builds have 68 and 108 parts.

3.1 Equivalence
---------------

The whole build does not decide on this machine. ``make equiv-whole
SYNTH_TOP=gmb_bf64`` on an earlier netlist of 762,245 cells was stopped
after 6.5 minutes of its 60-minute budget, when the checker held 8.2 GB and
its certificate checker 1.9 GB, still growing. ``make equiv`` therefore
proves a build in parts. Each part is one module of ``EQUIV_UNITS`` under
one set of parameters, synthesized alone with the part modules below it as
black boxes, and proved against its own RTL with the same boxes. The parts
are found from the top down, so every parameter set that the instances of
the build carry is proved. The glue is the top (``gmb_bf64`` or
``gmb_bf128`` with ``gmb_top``) with every part as a black box. It holds
the wiring of the top and the slices, the two clock gates of each slice and
their enables, and the top's adder tree that sums the issue counts of the
slices. The delay generator and the offset generator are parts of their
own, with their parts as boxes, and so is every ``gmb_sync_fifo``. The IQ
demodulator is one part, its mixer, filter, coefficient table and queue
included.

The table below gives the parts of ``gmb_bf64`` in the run of ``make equiv
SYNTH_TOP=gmb_bf64 SYNTH_LIST=rtl/gmb_bf64.f NPROC=2 EQUIV_UNIT_JOBS=2``,
with the parameter sets of their instances. Cells are those of one part
without its boxes. A part that does not depend on the slice index is proved
once for all slices.

.. table:: Parts of gmb_bf64 proved alone

   ======================= ============== ========= ================ ===== ========== ========
   Part                    Parameter sets Instances       Cells each Start Result     Time (s)
   ======================= ============== ========= ================ ===== ========== ========
   glue                    one                    1              372 any   equivalent 4
   ``gmb_regs``            one                    1           30,146 any   equivalent 45
   ``gmb_window_ctrl``     one                    1           12,724 any   equivalent 4
   ``gmb_sequencer``       one                    1           39,053 any   equivalent 42
   ``gmb_ingress_front``   one                    1            6,450 any   equivalent 2
   ``gmb_power_ctrl``      one                    1            3,887 any   equivalent 5
   ``gmb_ingress_lane``    8                      8            4,700 any   equivalent 3 to 5
   ``gmb_sample_buffer``   one                    8           19,202 any   equivalent 15
   ``gmb_delay_gen``       8                      8   2,894 to 3,129 any   equivalent 6 to 11
   ``gmb_depth_start``     one                    8              966 any   equivalent 1
   ``gmb_tx_recursion``    one                    8            7,575 any   equivalent 3
   ``gmb_aperture_weight`` one                    8            2,551 any   equivalent 4
   ``gmb_offset_gen``      8                      8            1,145 any   equivalent 1
   ``gmb_knot_schedule``   8                      8   2,754 to 2,861 any   equivalent 4 to 9
   ``gmb_radicand``        one                    8            3,563 any   equivalent 4
   ``gmb_sqrt_engine``     one                    8            5,329 any   equivalent 2
   ``gmb_offset_interp``   one                    8           14,824 any   equivalent 8
   ``gmb_line_engine``     one                   32            4,431 any   equivalent 20
   ``gmb_slice_acc``       one                    8              742 any   equivalent 1
   ``gmb_cascade_node``    8                      8   2,007 or 2,552 any   equivalent 2 to 3
   ``gmb_corrector``       one                    1           16,169 any   equivalent 15
   ``gmb_line_store``      one                    1            3,553 any   equivalent 2
   ``gmb_iq_demod``        2                      2 62,708 or 63,100 any   equivalent 51 to 52
   ``gmb_output_dma``      one                    1           77,778 any   equivalent 62
   ``gmb_sync_fifo``       8                     15      90 to 7,401 reset equivalent 1 to 3
   ======================= ============== ========= ================ ===== ========== ========

All 68 parts are equivalent, the glue included, so ``make equiv
SYNTH_TOP=gmb_bf64`` passes. The proofs of the parts took 522 s in all,
two parts at a time on one thread each. The output DMA and the IQ
demodulator are the largest parts and their proofs the longest.

The table below gives the parts of ``gmb_bf128`` in the run of ``make
equiv NPROC=2 EQUIV_UNIT_JOBS=2``, in the same form.

.. table:: Parts of gmb_bf128 proved alone

   ======================= ============== ========= ================ ===== ========== ========
   Part                    Parameter sets Instances       Cells each Start Result     Time (s)
   ======================= ============== ========= ================ ===== ========== ========
   glue                    one                    1              719 any   equivalent 8
   ``gmb_regs``            one                    1           43,273 any   equivalent 157
   ``gmb_window_ctrl``     one                    1           12,760 any   equivalent 5
   ``gmb_sequencer``       one                    1           39,123 any   equivalent 44
   ``gmb_ingress_front``   one                    1           12,871 any   equivalent 4
   ``gmb_power_ctrl``      one                    1            6,105 any   equivalent 5
   ``gmb_ingress_lane``    16                    16            4,700 any   equivalent 3 to 5
   ``gmb_sample_buffer``   one                   16           19,202 any   equivalent 14
   ``gmb_delay_gen``       16                    16   2,894 to 3,196 any   equivalent 5 to 10
   ``gmb_depth_start``     one                   16              966 any   equivalent 1
   ``gmb_tx_recursion``    one                   16            7,575 any   equivalent 4
   ``gmb_aperture_weight`` one                   16            2,551 any   equivalent 5
   ``gmb_offset_gen``      16                    16            1,147 any   equivalent 1 to 2
   ``gmb_knot_schedule``   16                    16   2,742 to 2,879 any   equivalent 4 to 9
   ``gmb_radicand``        one                   16            3,726 any   equivalent 4
   ``gmb_sqrt_engine``     one                   16            5,329 any   equivalent 3
   ``gmb_offset_interp``   one                   16           14,824 any   equivalent 7
   ``gmb_line_engine``     one                   64            4,431 any   equivalent 20
   ``gmb_slice_acc``       one                   16              742 any   equivalent 1
   ``gmb_cascade_node``    16                    16   2,007 or 2,552 any   equivalent 2 to 4
   ``gmb_corrector``       one                    1           16,169 any   equivalent 15
   ``gmb_line_store``      one                    1            3,553 any   equivalent 2
   ``gmb_iq_demod``        2                      2 62,708 or 63,100 any   equivalent 52 to 54
   ``gmb_output_dma``      one                    1           77,778 any   equivalent 67
   ``gmb_sync_fifo``       8                     23      90 to 7,401 reset equivalent 1 to 3
   ======================= ============== ========= ================ ===== ========== ========

All 108 parts are equivalent, the glue included, so ``make equiv`` passes.
The proofs of the parts took 789 s in all.

Every part but ``gmb_sync_fifo`` is proved from any power-up state, with
the registers free rather than paired one to one. The FIFO is proved from
two cycles of reset (``EQUIV_FROM_RESET``). On an earlier tree a read
pointer of the delay generator's 24-entry output queue that powered up past
the storage read outside it, where the RTL gave x, and the check of
that queue alone ended with no answer after 46 s, the checker naming the
missing reset. The FIFO now reads zero for those pointer values, but no
check of it from any power-up state has been run since. The references
still leave some values open (x), such as constants with x bits, and every
job requires the netlist to agree for every value of such an x, so none is
taken as a don't-care.

3.2 Top-level cases on the netlist
----------------------------------

``make test-netlist`` builds the netlist once and runs the two cases of the
table below with the testbench and checks of ``make test``. Each case
checks every line record, header and samples, bit for bit against the
fixed-point model, and then the counters, the interrupt, ``STICKY_ERR`` and
``STATUS``. The IQ case also checks the model's IQ operation count and the
error-to-signal ratio of its IQ records against the double-precision
chain. The bound property checkers of ``formal/`` and the SRAM access probe
are left out, because they bind into RTL modules that the flat netlist does
not keep. The probe's counter stays at zero, and neither case reads it.

.. table:: Cases of make test-netlist

   ========================================= ===================================== ====== =====
   Case                                      Stimulus                              Result Run
   ========================================= ===================================== ====== =====
   ``stream_late_4`` (``test_top``)          one RF transmit, W = 512, stream 2    passes 37 s
                                             four cycles late
   ``iq24_decimation_2`` (``test_top_iq``)   one IQ24 transmit, D = 2, W = 1,024   passes 62 s
   ========================================= ===================================== ====== =====

Both cases pass, so ``make test-netlist`` passes. Every one of the four
line records of each case matched the model bit for bit. The IQ records of
``iq24_decimation_2`` have an error-to-signal ratio of -57.62 dB against
the double-precision chain, over 32,640 IQ operations.

The cases of the table below were run once on the netlist of the sources
of commit ``f56d16e`` of main, before the last changes of
the IQ filter and the register block (``--reuse-build`` of
``dv/netlist/netlist_sim.py``). The first four are one IQ transmit each at
W = 1,024, and the last is three back-to-back windows of 256 samples at
D = 8. Every record of each matched the model.

.. table:: Further IQ cases on the netlist

   ======================== ================= ========= =======
   Case                     Error-to-signal   Result    Run
   ======================== ================= ========= =======
   ``iq24_decimation_1``    -56.65 dB         passes    35 s
   ``iq24_decimation_4``    -58.31 dB         passes    36 s
   ``iq24_decimation_8``    -58.40 dB         passes    35 s
   ``iq16_decimation_4``    -58.02 dB         passes    37 s
   ``iq_back_to_back_256``  not computed      passes    40 s
   ======================== ================= ========= =======

The testbench's handover-stop forces reach into the cascade nodes of the
RTL, so the netlist build leaves them out (``GMB_TB_NETLIST``), and no case
that holds a stop runs on the netlist. The IQ cases that count the edges of
the demodulator's gated clock read ``u_iq_demod.iq_clk`` of the RTL, and
the SRAM cases read the probe, so both kinds would fail on the netlist and
were not run there.

On an earlier tree, ten more cases of ``dv/top/test_top.py`` were run once
on the netlist (``--reuse-build`` of
``dv/netlist/netlist_sim.py``), with the results given in the table below.
Three of them fail, each only on checks that read the delay interface of
the slices (``g_slice[i].u_slice`` of the RTL), which the flat netlist does
not keep. Those checks fail there by design, and so do the cover points C4
and C5 that the same monitor counts. Every line record of the three matched
the model, and their error-to-signal ratios were -51.2 to -60.3 dB.

.. table:: Further cases on the netlist

   ======================= ========================================= =======
   Case                    Result                                    Run
   ======================= ========================================= =======
   ``missing_beat``        passes                                    30 s
   ``dead_mask_commit``    passes                                    51 s
   ``reset_mid_traffic``   passes                                    43 s
   ``trigger_during_tail`` passes                                    45 s
   ``back_to_back_256``    passes                                    34 s
   ``dma_stall_overflow``  passes                                    45 s
   ``stream_early_4``      passes                                    28 s
   ``single_transmit``     fails, delay interface not found          31 s
   ``steering_sweep``      fails, delay interface not found, C4 and  123 s
                           C5 not hit
   ``spread_limit``        fails, delay interface not found          59 s
   ======================= ========================================= =======

``stream_late_4`` failed at first. Each of the four line records had 504
of its 512 samples different from the model (first at sample 7, where the
netlist gave 0 or 1 and the model 2), while every other check passed. The
records had the echoes of the model at the right depths, with one sixth to
one seventh of its RMS amplitude and a correlation with it below 0.1, as a
sum of the channels under wrong delays would give. The cause was the
wrapper. Synthesis flattens an unpacked array port with element 0 in the
highest bits, as a packed concatenation of the array would place it, and
the wrapper had put element 0 in the lowest bits. The four AFE streams
thus reached the netlist in reverse order, and every channel was delayed
and weighted as a channel of another stream. The netlist itself was not at
fault, and the wrapper now places stream 0 in the highest bits.

The runs that located the fault are given in the table below. Each ran
``stream_late_4`` with the same stimulus, and a run marked identical gave
the same four records, bit for bit, as the first one. The clock-gate cell
was replaced through the ``--replace`` option of
``dv/netlist/netlist_sim.py`` by models kept in the build folder, not in
the project.

.. list-table:: Runs of the netlist case
   :header-rows: 1
   :widths: 63 37

   * - Run
     - Result
   * - Netlist, kit models, old wrapper
     - fails, 504 of 512 samples per line
   * - Clock-gate cell replaced by a latch and an AND gate, written like
       the wrapper's own simulation model
     - fails, identical
   * - Clock-gate cell replaced by a wire from the clock
     - fails, identical
   * - Another seed for the random initial state
     - fails, identical
   * - Synthesis's word-level reference of the RTL in place of the
       netlist, before cell mapping, with Yosys's models of its cells
     - fails, identical
   * - Reference, corrected wrapper
     - passes
   * - Netlist, kit models, corrected wrapper
     - passes

The clock gates were suspected first, because a gated clock built from a
latch can give its edge in a later delta than the data that its flops
capture. The cell's model is a latch that is open while the clock is low
and an AND gate, which is also the form of the clock-gate wrapper's own
simulation model (``rtl/common/gmb_clock_gate.sv``). At the rising edge the
latch is closed, so the gated edge follows from the clock alone and comes
in the same step, and the flip-flop models update with nonblocking
assignments, so a gated flop reads the old value of its neighbour. A small
probe of the kit's cell and flip-flop models, built the same way as the
case, copied a counter of the free clock into flops on the gated clock
under an enable that toggled every cycle, and matched an ungated copy in
all 40 cycles checked. The macro pins were also ruled out. The netlist
connects them by name, the macro libraries declare their buses from the
most significant bit down, as the models do, and the word-level reference
used the same models.

3.3 Reset from X
----------------

``make test-netlist-reset`` runs ``dv/netlist/gmb_netlist_reset_tb.sv`` on
the netlist once for each reset length of ``NETLIST_RESETS``, a reset of
one cycle and one of 16 cycles by default. The length is the harness
parameter ``RESET_CYCLES``. Every register, latch and macro output starts at
X. The inputs are held idle, valids low and readies high, and ``i_rst_n`` is
low from time 0 over ``RESET_CYCLES`` rising edges. Each control output is
then required to be 0 or 1 at the falling edge of each of 200 cycles. The
control outputs are the four stream readies, the five handshakes of the
register port, the five of the memory port (``awvalid``, ``wvalid``,
``bready``, ``arvalid``, ``rready``) and ``o_irq``. Payload outputs, which
their valid qualifies, are counted but not checked.

The one-cycle reset is the shortest that the Interface Specification
(section Reset) allows. It is released a quarter period after its rising
edge, as a reset synchronizer releases it, so the first falling edge checked
is the one that follows the reset edge. A longer reset is released at the
falling edge after its last rising edge, and the first falling edge checked
follows the first rising edge with ``i_rst_n`` high. Its run also prints the
control outputs in the second and in the last reset cycle. The table below
gives the two default runs.

.. table:: Reset of the two runs

   ========= ============================== ===================================
   Reset     Release of ``i_rst_n``         First falling edge checked
   ========= ============================== ===================================
   1 cycle   a quarter period after the     after the reset edge
             reset edge
   16 cycles at the falling edge after the  after the first rising edge with
             16th rising edge               ``i_rst_n`` high
   ========= ============================== ===================================

Each length runs in a folder of its own (``build/netlist/reset_1`` and
``build/netlist/reset_16``), and the next length runs also when one fails. A
run passes only if the simulator ends without an error and its log holds the
closing line of the harness for its own length, which is printed only after
all 200 cycles were checked and found known. A run that stops early, crashes
or checks fewer cycles therefore fails, and the target fails if any run
fails.

Before the simulations the target runs ``dv/netlist/reset_ports.py``, which
fails unless the harness names every output of ``rtl/top/gmb_bf64.sv``
exactly once, as control or as payload, and every element of the stream
readies. The top has 34 outputs, 12 of them control (15 bits) and 22
payload (311 bits). The IQ demodulator added no port at the top.

The table below gives the run of ``make test-netlist-reset`` on the
sources that ship, with the netlist of ``make synth SYNTH_TOP=gmb_bf64
SYNTH_LIST=rtl/gmb_bf64.f NPROC=2``. The run times are
those that the target prints for each length, simulator build included.

.. table:: Control outputs of the netlist from X

   =================================================== ============ ============
   Point                                               1-cycle      16-cycle
                                                       reset        reset
   =================================================== ============ ============
   Netlist cells                                       1,020,521    1,020,521
   Control outputs unknown before the first clock edge 2 of 15      2 of 15
   Control outputs not 0 in the second reset cycle     no such      0 of 15
                                                       cycle
   Control outputs unknown in the last reset cycle     not sampled  0 of 15
   Cycles after reset with an unknown control output   0 of 200     0 of 200
   Payload bits unknown in the last cycle              173 of 311   173 of 311
   Result                                              passes       passes
   Run time                                            6 s          5 s
   =================================================== ============ ============

On earlier trees the 16-cycle run passed on the netlist of release 1.1 and
on that of an earlier tree of section 3.2. A copy of the netlist in which
the driver of ``o_irq`` was cut was run once on an earlier tree, and the
harness reported ``o_irq`` as z in every cycle and failed.

3.4 Findings
------------

The same harness run on the RTL with every register at X passes as well,
but the RTL's assertion ``a_controls_known`` of the line FIFO RAM
(``u_output_dma.u_regions.u_line_fifo``) fails in 199 of the 200 cycles
after reset. Its enable is X because the beat valid of the line FIFO is
``packer_emit[s2_record_r]``, and ``s2_record_r`` has no reset, so the
four-state RTL reads the flags with an unknown index. Hardware reads a
flag of a reset packer there, and the netlist run shows the control outputs
known, but a run of the RTL from X reports the assertion.

The beat valid is now qualified by the stage valid (design review T2). The
top-level case ``stream_late_4`` of the RTL from X
(``make four-state-top_gmb_bf64-from-x``) reports the assertion without
that change and passes with it. The harness of this section has not been
run again on the RTL.

4 Limits
========

The equivalence proofs cover the syntheses of the parts, made from the same
sources, libraries and constraints as ``make synth``, not the flat netlist
of ``make synth`` itself, which is the one simulated in section 3. The FIFO
parts are proved after reset only. Neither simulation has been run on a
routed netlist or on the large build. The reset runs of section 3.3 check
that the control outputs are known, not their values, so they do not show
that every port accepts a transfer in the first cycle after reset, as the
Interface Specification (section Reset) requires. They run without timing,
so the release of ``i_rst_n`` within the cycle is not exercised. The
further cases of section 3.2 were run on the sources before the last
changes of the IQ filter and the register block, and the ten cases of
``dv/top/test_top.py`` on an earlier tree only.
