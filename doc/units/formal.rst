.. ============================================================================
.. formal.rst  Formal proofs and their simulation assertions
.. ============================================================================

==========================================
Formal Proofs and Simulation Assertions
==========================================

1 Design
========

Three properties of the block are proved with SymbiYosys on small proof
harnesses, and each is also written as concurrent assertions that a
testbench binds into simulation. Every harness instantiates the units under
proof unchanged and drives their inputs from free solver choices, limited
only by the rules that the surrounding units guarantee. A harness follows
one watched object (a bank address, a contribution or a window), which the
solver picks freely, so that the proof covers every object of its kind.
Sequence properties are tracked by harness registers and checked with
immediate assertions, because the proof front end takes no sequences.

A job may read the package with some sizes reduced. ``make formal`` writes
that copy of ``rtl/gmb_pkg.sv`` to ``build/formal/packages/<job>/`` from the
values in ``formal/reduced_sizes.tsv``, and the units are read unchanged
against it. The reductions are listed below with the reason that each one
keeps the property's behaviour.

.. table:: Reduced package sizes

   ================== ========================== ======== ========= =====================================================
   Job                Parameter                  Design   Proof     Reason
   ================== ========================== ======== ========= =====================================================
   ``cascade_sum``    ``SAMPLE_INDEX_WIDTH``     15       3         windows of the harness are at most 4 samples long
   ``cascade_sum``    ``CONTRIB_WIDTH``          19       4         contributions are 0 or 1 in the harness
   ``cascade_sum``    ``PARTIAL_WIDTH``          22       5         a partial holds at most 8 contributions of 1
   ``cascade_sum``    ``SUM_WIDTH``              27       6         a line value holds at most 2 partials of 8
   ``cascade_sum``    ``WINDOW_ID_WIDTH``        2        1         at most two windows are in the chain
   ``cascade_sum``    ``CHANNELS_PER_SLICE``     8        2         the accumulator order does not depend on the count
   ``cascade_sum``    ``CHANNEL_INDEX_WIDTH``    3        1         follows ``CHANNELS_PER_SLICE``
   ``record_binding`` ``RECORD_DEADLINE``        240      4         the deadline stays ahead of the window end
   ``record_binding`` ``READ_LAG``               272      8         the window ends after the deadline, as in the design
   ``record_binding`` ``PERIOD_WIDTH``           16       6         covers the longest window of the harness
   ``record_binding`` ``SAMPLE_INDEX_WIDTH``     15       5         windows of the harness are at most 16 samples long
   ``record_binding`` ``FRAME_WIDTH``            16       2         the frame count only wraps sooner
   ================== ========================== ======== ========= =====================================================

.. table:: Proof jobs

   ============================ ============================ ==================================================
   Job                          Harness                      Units under proof
   ============================ ============================ ==================================================
   ``formal/buffer_reads``      ``gmb_fv_buffer_reads``      ``gmb_sample_buffer``, ``gmb_read_scheduler``
   ``formal/cascade_sum``       ``gmb_fv_cascade_sum``       two ``gmb_slice_acc``, two ``gmb_cascade_node``
   ``formal/record_binding``    ``gmb_fv_record_binding``    ``gmb_window_ctrl``, ``gmb_sequencer``
   ============================ ============================ ==================================================

``make formal`` runs every job under ``formal/`` side by side, writes each
log to ``build/formal/<job>.log`` and fails when any job does not end with
a pass. A failed, undecided or timed-out proof is therefore a failure.

2 Buffer reads
==============

2.1 Property
------------

No line reads a buffer word before it is written or after it is
overwritten. A bank read in slot ``c`` of period ``P`` belongs to channel
``c`` and to its weighted request for sample ``P - 271``, accepted in its own
slot one period earlier. The word found at the address read must have been
written in the current window, must belong to channel ``c`` and must be one
of the words ``b`` to ``b + 2`` of that request, with ``b`` computed in the
harness from the lowest delay as in the Design Specification, section
Sample buffer. A read with no such request is a failure too.

2.2 Harness
-----------

The harness runs the time base, writes one word per period in slot 8 in the
order of the ingress lane, and presents delay requests in sample and channel
order with free timing, so requests can be early, on time or late. Two
channels, picked by the solver, carry weights and all others carry zero.
The watched address is a free bank, channel and row, and the harness keeps
the identity of the last word written there. The banks are cut out, so read
data is free and only addresses are checked.

.. table:: Rules assumed for a weighted request

   ====================================================== ===========================
   Rule                                                   Source
   ====================================================== ===========================
   every delay lies within ``n - 248`` to ``n + 248``     validation rule V9
   the four delays lie within 13 samples                  validation rule V10
   one request per channel and sample, in order           delay generator interface
   windows of up to 16,384 samples, the next one from     window timeline
   period ``W + 272``
   ====================================================== ===========================

The step of at most one sample per sample is not assumed, so the proof
also covers a base that jumps. The read engine stop is held low in the
harness, so the backlog path is not part of this proof.

2.3 Induction invariants
------------------------

The proof is by k-induction. Helper assertions, proved with the property,
tie the scheduler period, the write pointer and the watched word to the
harness period: the write bank and row equal a ring counter of the
harness, the number of words written to the watched address fixes the
identity of its newest word, and a held request obeys the rules above.

3 Contributions per output sample
=================================

3.1 Property
------------

Each output sample holds exactly one contribution from every issued
channel-line. The solver picks a window, a slice, a channel and a sample.
The issued contribution of that channel-line is one and every other issued
contribution is zero, while contributions that are not issued carry any
value. Every line value of the window that leaves the last node must then
be one exactly where the watched channel-line was issued and zero
elsewhere. The harness also checks that the watched sample leaves once per
line, that it leaves only after the watched contribution was handed over
when the slice owns the sample, and that no node reports a tag error.

3.2 Harness
-----------

Two slice accumulators feed a head node and a body node. The engines of
each slice hand over eight channels per sample from the slice's wake sample
to the end of the window, with free valid timing and free stops at the
tail. The window control is modelled: a record may arrive while the last
window still has tokens in the chain, but at most one window waits at the
head and window identifiers are not reused while in the chain. Partials of
a window start only after the previous window has left the chain, as the
272-period lag guarantees. Windows are up to four samples long.

4 One record per transmit
=========================

4.1 Property
------------

Every line of a transmit uses a single parameter record. The solver picks a
window at its trigger. From the cycle in which the sequencer binds a slot
to it until its deadline, the bound slot does not change and, once armed,
its record does not change and its slot is not fetched again. At the
deadline the window control copies exactly that record and slot. From then
until the window is done, the descriptor slot and the stored record do not
change, the slot is not fetched again and is not released for another
window. No address is issued for a slot that still has a burst open.

4.2 Harness
-----------

The harness models the commit, swap and bank generation of the registers,
the corrector's window-done reports and a memory that answers every burst
with four beats, interleaved across identifiers. The record check unit is
cut out and replaced by free finish times and results that follow its
start, busy and done protocol. The slot number is a free input, so a period
can be one cycle long. This contains every real slot sequence. Eight bits of
each record vary, which is enough to tell two fetches apart. Window lengths
are at most 16 samples.

5 Results
=========

The buffer property is proved without a depth bound for the harness of
section 2, with windows of up to 16,384 samples. The other two proofs have not closed, so ``make formal`` fails. The
table below lists what each job reached on 8 cores. The first row is the
buffer job of ``make formal``. The other rows were run with SymbiYosys
directly on the harnesses of ``make formal``, with the engine and depth
named in the row. In ``make formal`` the cascade and record jobs use PDR
with a limit of 300 s, and both ended on that limit.

.. table:: Proof results

   ======================= ======================== ============ ==========================================================
   Job                     Engine                   Depth        Result
   ======================= ======================== ============ ==========================================================
   ``buffer_reads``        k-induction, Bitwuzla    10           passed, unbounded (9 min in ``make formal``)
   ``buffer_reads``        k-induction, Yices       12           base case passed, induction step undecided after 20 min
   ``cascade_sum``         PDR                      unbounded    undecided after 7 min
   ``cascade_sum``         bounded, ABC ``bmc3``    16           no failure through step 16, stopped in step 17
   ``record_binding``      PDR                      unbounded    undecided after 3 min (10 min with a fixed slot order)
   ``record_binding``      k-induction, Yices       8            base case passed, induction step undecided after 15 min
   ``record_binding``      bounded, ABC ``bmc3``    24           no failure through step 24, stopped in step 25
   ======================= ======================== ============ ==========================================================

The buffer proof takes longer than the 5 minutes planned for all three
jobs. A bounded run of 16 or 24 steps from reset reaches no output token of
a full window and no record deadline, so the bounded rows show only the
first steps of those properties. No counterexample to any property was
found. Every counterexample met while the harnesses were written came from
the harness itself and was fixed there.

6 Simulation assertions
=======================

Each property is also written as concurrent assertions for simulation. The
buffer and record checkers carry their own ``bind`` statements. The sum
checker has ports for every slice accumulator input and for the last
cascade node, and is instantiated by the testbench.

.. table:: Simulation checkers

   ============================ ======================= ===============================================================
   File                         Bound into              Assertions
   ============================ ======================= ===============================================================
   ``gmb_fv_bind_buffer.sv``    ``gmb_sample_buffer``   ``a_read_served``, ``a_read_written``, ``a_read_owned``,
                                                        ``a_read_in_window``
   ``gmb_fv_bind_sum.sv``       testbench               ``a_sum_exact``, ``a_token_once``, ``a_sample_in_range``
   ``gmb_fv_bind_record.sv``    ``gmb_top``             ``a_bind_held``, ``a_armed_record_held``,
                                                        ``a_armed_not_refetched``, ``a_record_bound``,
                                                        ``a_flight_not_refetched``, ``a_flight_slot``,
                                                        ``a_flight_record``
   ============================ ======================= ===============================================================

The buffer checker skips the word checks of a request that breaks rule V9
or V10, because such a request is a window fault by design.

With ``gmb_fv_bind_buffer.sv`` added to its source list, the six cases of
the sample buffer unit test passed under Verilator. The record and sum
checkers pass Verilator lint and slang, but no test has run them yet, and
none of the checkers has been run on the four-state simulator.
