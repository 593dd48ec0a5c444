.. ============================================================================
.. engine.rst  Line engines, slice accumulator and slice
.. ============================================================================

==========================================
Line Engines, Slice Accumulator and Slice
==========================================

1 Design
========

A slice has four ``gmb_line_engine`` instances, one per line, and one
``gmb_slice_acc``. All four engines take the same transfer from the read
scheduler (window, weight, tag and channel) with their own tap offset and
phase, apply the 64-phase cubic Lagrange filter and the weight as in the
Design Specification, section Engine arithmetic, and pass one contribution
``z`` per channel to the accumulator. The accumulator adds the issued
contributions of the eight channels into one 22-bit partial per line and
hands one transfer per sample, with all four partials, to the cascade node.

``gmb_slice`` wires the ingress lane, the sample buffer, the delay generator,
the four engines and the accumulator of one slice. The engines and the
accumulator run on the slice's compute clock (Design Specification, section
Clocks). They hold no window state, so they need no wake input. Their
pipelines are empty when the clock stops, because the clock runs until the
accumulator has handed over the window's last partials. When the slice
abandons a window (Design Specification, section Wake schedule), the slice
resets the valids of the engines and the accumulator with ``abandon``, in a
cycle in which the compute clock still runs, so they are empty then as
well. The slice holds ``o_acc_valid`` low in that cycle, because the
partial that the accumulator offers then is dropped.

2 Line engine
=============

2.1 Pipeline
------------

The engine has six stages. Every stage holds at most one 16 x 16 multiply
or one add of up to 32 bits with a small multiplexer.

.. table:: Engine stages

   ======= ============ ===================================================================
   Stage   Name         Work
   ======= ============ ===================================================================
   0       select       taps ``o`` to ``o + 3`` of the 24-sample window, ``COEFF[phi]``
   1       multiply     four 14 x 16 tap products
   2       pair         ``p0 + p1 + 8192`` and ``p2 + p3``
   3       filter       ``y = (sum) >>> 14``, 16 bits
   4       scale        ``y * w`` as two products on the weight halves, 16 x 7 and 16 x 8 bits
   5       round        ``z = (y w + 1024) >>> 11``, 19 bits, from the two products
   ======= ============ ===================================================================

A tap offset above 20 belongs to a faulted sample. It selects zeros instead
of reading past the window, and the result is not specified.

2.2 Issue rule
--------------

A transfer with a nonzero weight is issued. Each stage has two parts. The
token part (valid, issued flag, tag, channel) moves with every transfer, so
the accumulator sees the end of each sample whether or not its last channels
were issued. The data part of a stage loads only when an issued token
enters it, so a channel with zero weight leaves the tap, coefficient,
product and weight registers unchanged and the multipliers see no new
operands. ``o_issued`` marks a token whose ``o_z`` is valid.

2.3 Stop
--------

The engine stops as a whole when its last stage holds a token and
``i_stop`` is high. ``o_stop`` is then high towards the read scheduler.
Because ``i_stop`` comes from the registered queue state of the accumulator,
the stop path is one gate deep inside the engine.

3 Slice accumulator
===================

The accumulator takes engine 0's token, tag and channel for every line,
because the engines move in lockstep (checked by an assertion in the slice).
For channel 0 the partial starts from zero. Each accepted token adds
``z`` of every issued line. A line that is not issued keeps its partial
register unchanged except at channel 0. At channel 7 the sums of every line
group of the window are pushed with the tag into the queue of their group,
and the heads leave as group tokens, one per cycle, in the order of group
(Design Specification, section Slice accumulator).

The parameter ``MAX_LINES`` (4, 8 or 16) sets how many lines the
accumulator holds. The window's group count ``G`` is taken from
``i_line_mode`` at ``i_wake`` and is at most ``MAX_LINES / 4``. Group 0, the
output stage and the issue count run on ``i_clk``, the compute clock. The
partials and the queue of group ``g`` from 1 on run on ``i_group_clk[g]``,
and the registers of a group at or above ``G`` never load, so in a
four-line window only the registers of the four-line accumulator and the
group count take a clock edge.

.. table:: Queues of the accumulator

   ============== ========================================= ======================
   Group          Queue                                     Clock
   ============== ========================================= ======================
   0              ``u_queue``, two samples                  ``i_clk``
   0, ``G >= 2``  ``u_spill``, two more samples, newer ones ``i_group_clk[1]``
   1 to 3         ``u_group_queue``, four samples           ``i_group_clk[g]``
   ============== ========================================= ======================

In an 8- or 16-line window a sample of group 0 goes to ``u_spill`` when
``u_queue`` is full or the spill holds a sample, and the spill moves its
head into ``u_queue`` whenever that has room, so the head of group 0 is
always in ``u_queue``. ``o_stop`` is high while any queue of a group below
``G`` is full, where group 0 counts as full while the spill is full. It is
taken from registered queue state, so the engines stop only when finished
samples wait for the cascade. With the cascade at its pace this never
happens in specified operation (Design Specification, section Internal
interfaces). The partial registers load only for an accepted token of an
issued line or of channel 0, and the queues only at the end of a sample.
``o_issue_count`` is the registered count of issued channel-lines accepted
in the previous cycle, 0 or ``L``, since the weight is shared by the lines.

The slice forms four lines, so it instantiates the accumulator with
``MAX_LINES = 4``, no group clock and one group token per sample, which is
the transfer of release 1.1 with ``o_acc_group`` at 0.

4 Generated tables
==================

``gmb_coeff_table`` and ``gmb_window_table`` are constant tables written by
``rtl/gen/gen_tables.py``, which is committed with them. The coefficients
are rounded exactly from the rational Lagrange basis with
``fractions.Fraction``. Every phase sums to 16384 and the largest sum of
magnitudes is 20480, which gives ``|y| <= 10240``. The window values are
computed in double precision. No value lies within 0.0035 of a rounding
tie, so the rounding is not affected by the float error. Running the script
with ``--check`` compares the committed tables with a fresh output.

5 Ports
=======

The ports of ``gmb_line_engine`` are listed below.

.. table:: Ports of ``gmb_line_engine``

   ================== ===== ================== ==================================================
   Port               Dir   Type               Description
   ================== ===== ================== ==================================================
   ``i_clk``          in    1                  core clock
   ``i_rst_n``        in    1                  synchronous reset, active low
   ``i_valid``        in    1                  transfer from the read scheduler
   ``o_stop``         out   1                  transfer held
   ``i_tag``          in    ``tag_t``          window, sample, last
   ``i_channel``      in    3                  channel of the slice
   ``i_window``       in    ``window_t``       three words, word ``b`` in bits 111:0
   ``i_tap_offset``   in    5                  ``o_l``
   ``i_phase``        in    ``phase_t``        ``phi_l``
   ``i_weight``       in    ``weight_t``       ``w``, zero means not issued
   ``o_valid``        out   1                  token for every transfer
   ``i_stop``         in    1                  accumulator holds the token
   ``o_issued``       out   1                  ``o_z`` is valid
   ``o_tag``          out   ``tag_t``          tag of the token
   ``o_channel``      out   3                  channel of the token
   ``o_z``            out   19, signed         contribution
   ================== ===== ================== ==================================================

The ports of ``gmb_slice_acc`` are listed below.

.. table:: Ports of ``gmb_slice_acc``

   ================== ===== ======================== ============================================
   Port               Dir   Type                     Description
   ================== ===== ======================== ============================================
   ``i_clk``          in    1                        compute clock, group 0 and output stage
   ``i_group_clk``    in    3                        clocks of groups 1 to 3, bit ``g`` for
                                                     group ``g``
   ``i_wake``         in    1                        wake pulse, takes the line mode
   ``i_line_mode``    in    2                        ``LINE_MODE`` of the window
   ``i_valid``        in    1                        token of engine 0
   ``o_stop``         out   1                        a queue of a group in use is full
   ``i_tag``          in    ``tag_t``                tag of the token
   ``i_channel``      in    3                        channel of the token
   ``i_issued[l]``    in    1 each                   line issued, ``MAX_LINES`` lines
   ``i_z[l]``         in    19, signed, each         contributions, ``MAX_LINES`` lines
   ``o_acc_valid``    out   1                        group token
   ``i_acc_stop``     in    1                        cascade node holds the group token
   ``o_acc_tag``      out   ``tag_t``                tag of the sample
   ``o_acc_group``    out   2                        group ``g`` of the token
   ``o_acc_partial``  out   ``partial_t [3:0]``      ``P_4g+j(n)``, packed, line ``4 g + j`` in
                                                     element ``j``
   ``o_issue_count``  out   3 to 5                   issued channel-lines in the previous cycle
   ================== ===== ======================== ============================================

``gmb_slice`` has the ports of the slice in the top level. Its partials are
the packed ``partial_t [3:0]`` that the cascade node takes. The buffer's
``o_eng_fault`` is left unused in the slice, because the buffer reports each
fault through ``o_fault_event``.

The delay generator's ``o_dly_valid`` and the valids and stops of the
engines and the accumulator are formed from registers and inputs alone,
with no reset term. Their valid registers and queues reset synchronously,
so from the first edge of a reset every valid output is low, and so is
every stop of the engines and the accumulator.

6 Assertions
============

The concurrent assertions of the engine, the accumulator and the slice are
listed below.

.. table:: Assertions

   ================================= ==============================================================
   Assertion                         Property
   ================================= ==============================================================
   ``a_output_held``                 an engine output or accumulator output under stop is held
   ``a_wake_empty``                  the accumulator is empty and takes no token at a wake
   ``a_groups_in_step``              the group tokens of one sample carry one tag
   ``a_idle_operands_held``          a transfer that is not issued leaves the multiplier operands
   ``a_filter_range``                the filter sum gives ``|y| <= 10240``
   ``a_issue_is_valid``              an issued token is a valid token
   ``a_channel_order``               channels reach the accumulator 0 to 7 per sample
   ``a_one_tag_per_sample``          the eight channels of a sample carry one tag
   ``a_engines_in_lockstep``         the four engines agree on token, stop, tag, channel and issue
   ``a_record_quiet_when_stopped``   no lane word while the recording clock is stopped
   ``a_compute_quiet_when_stopped``  no handover, issue count, fault event or bank read while the
                                     compute clock is stopped
   ``a_resume_with_clock``           a resume comes on a tick with the recording clock enabled
   ``a_abandon_with_clock``          an abandonment comes with the compute clock on and no wake
   ``a_wake_with_clock``             a wake comes with the compute clock on, for the newest window
   ================================= ==============================================================

The antecedent of ``a_output_held`` includes the sampled ``i_rst_n``. A
reset or an abandonment of one cycle ends at an edge that empties the
engines and the accumulator while ``i_rst_n`` is already high, so an
attempt started at that edge is not disabled and would fail at the next
edge.

7 Verification
==============

``dv/unit/test_line_engine.py`` runs four engines and the accumulator in the
harness ``dv/unit/tb_line_engine.sv`` under ``make test``. The expected
partials come from a Python model of the Design Specification, with the
coefficients rounded from ``fractions.Fraction`` in the test itself. Each
partial and tag is compared bit for bit, and the sum of ``o_issue_count``
must equal four times the number of channel samples with a nonzero weight.

.. table:: Unit test cases

   ========================== ==================================================================
   Case                       Content
   ========================== ==================================================================
   ``arithmetic``             300 samples, random taps, offsets, phases, 30 percent zero weights
   ``extremes``               200 samples of full-scale samples and weights, all issued
   ``backpressure``           stop on 60 percent of cycles, gaps on 30 percent of transfers
   ``reset_in_traffic``       reset with samples in flight, then 50 samples under stop
   ``reset_handshake_quiet``  reset with the engines and the queue full under stop and a
                              transfer offered, every valid and stop low from the first edge
                              of reset, nothing taken, then 50 samples
   ``abandon_with_stop_held`` one-cycle pipeline reset from a registered abandon, as in the
                              slice, with the engines and the queue full and the stop held,
                              every valid and stop low after it, then 50 samples
   ========================== ==================================================================

``make test-four-state`` runs every case again on the four-state simulator
from X. Verilator reported no failure in ``abandon_with_stop_held`` with the
hold assertions that lacked the reset term, where the four-state simulator
reported ``a_output_held`` of every engine and of the accumulator.

The same file holds ``test_tables_current``, which runs the generator with
``--check`` and fails when a committed table differs from its output.

``dv/unit/test_line_groups.py`` runs 16 engines in four groups, each group on
a clock gate of its own, and the accumulator with ``MAX_LINES = 16`` in the
harness ``dv/unit/tb_line_groups.sv``. The expected group tokens come from
the same arithmetic, written again in that test, and each tag, group and
partial is compared bit for bit in the order of sample, then group. The
issue count must equal ``L`` times the number of channel samples with a
nonzero weight, and the harness counts the clock edges of every group.

.. table:: Unit test cases of the line groups

   ================================ ===========================================================
   Case                             Content
   ================================ ===========================================================
   ``eight_lines``                  200 samples at ``L = 8``, groups 2 and 3 take no edge
   ``sixteen_lines``                200 samples at ``L = 16``, one transfer per cycle
   ``sixteen_lines_backpressure``   stop on 70 percent of cycles, gaps on 20 percent of
                                    transfers, the queues fill and stop the engines
   ``four_lines_unclocked_groups``  a four-line window with stop, groups 1 to 3 take no edge
   ``mode_change``                  windows of 16, 4 and 8 lines back to back, each from its
                                    wake
   ``reset_in_traffic``             reset with group tokens queued under stop, then a clean run
   ================================ ===========================================================

The slice wrapper has no unit test of its own. Its connections are checked
by lint of the whole design, and its behaviour only by the top-level tests.
