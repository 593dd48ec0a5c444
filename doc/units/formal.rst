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
   ``cascade_sum``    ``CONTRIB_WIDTH``          19       4         issued contributions are 0 or 1 in the harness
   ``cascade_sum``    ``PARTIAL_WIDTH``          22       5         a partial holds at most 2 contributions of 1
   ``cascade_sum``    ``SUM_WIDTH``              27       6         a line value holds at most 2 partials
   ``cascade_sum``    ``WINDOW_ID_WIDTH``        2        1         at most two windows are in the chain
   ``cascade_sum``    ``CHANNELS_PER_SLICE``     8        2         the accumulator order does not depend on the count
   ``cascade_sum``    ``CHANNEL_INDEX_WIDTH``    3        1         follows ``CHANNELS_PER_SLICE``
   ``cascade_sum``    ``NUM_LINES``              4        2         every line takes the same path through the chain
   ``cascade_sum``    ``LINE_WIDTH``             2        1         follows ``NUM_LINES``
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
harness, so the backlog path is not part of this proof. Both clocks of the
buffer are the harness clock. The slice wakes for sample 0 of every window
at the tick of period ``WAKE_PERIOD``, and requests start only after the
wake, as the delay generator starts from it. A slice that wakes later is not
covered.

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
head and window identifiers are not reused while in the chain. The wake
samples are published with the record, and the pacing tick of the head is a
free input. Partials of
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

None of the three jobs ends with a decided result within its 5-minute limit,
so ``make formal`` fails, and the three jobs are listed in
``dv/expected_failures.txt`` under the known issue of the open proofs. The buffer
job is decided: with the slices woken by the power controller it passes
without a depth bound, in 6.2 minutes of processor time (371 s), over the
5-minute limit, so it runs with a limit of 900 s and stays listed. Its
induction step first found an unreachable state in which the read scheduler
still ran on from the last window when the next one started, which the
helper assertions ``inv_request_awake`` and ``inv_served_awake`` exclude. No counterexample to a property was found
at the design sizes. The table lists what each run reached. The runs of this table were
made on a machine shared with other work, so a wall-clock time gives a
fraction of a processor, and the processor time is given where it was read.

.. table:: Proof results

   ======================= ===================== ========================= ===================================================================
   Job                     Sizes                 Engine, depth             Result
   ======================= ===================== ========================= ===================================================================
   ``buffer_reads``        design                k-induction, Bitwuzla, 10 passed, unbounded, 371 s of processor time, with the wake
   ``buffer_reads``        design, before wake   k-induction, Bitwuzla, 10 passed, unbounded, about 9 min on an idle 8-core machine
   ``buffer_reads``        design                PDR                       undecided, 5 of the assertions proved after 170 s of processor time
   ``cascade_sum``         reduced, 4 lines      PDR                       undecided at the 300 s limit
   ``cascade_sum``         reduced, 2 lines      PDR                       undecided at the 300 s limit, about 50 s of processor time
   ``cascade_sum``         reduced, 2 lines      bounded, ABC ``bmc3``     no failure through step 14
   ``cascade_sum``         reduced, 2 lines      k-induction, Yices, 24    undecided after 4 min
   ``record_binding``      design                PDR                       undecided at the 300 s limit
   ``record_binding``      design                bounded, ABC ``bmc3``     no failure through step 18
   ``record_binding``      deadline 4, lag 8     bounded, ABC ``bmc3``     assertion ``a_armed_not_refetched`` or its neighbour fails in step 13
   ``record_binding``      deadline 4, lag 12    bounded, ABC ``bmc3``     the same failure in step 17
   ``record_binding``      as above, length 8 on bounded, ABC ``bmc3``     no failure through step 23
   ======================= ===================== ========================= ===================================================================

A cover run of ``cascade_sum`` at the reduced sizes with windows of 2
samples (``c_two_full_windows``) reaches two whole windows out of the chain
in step 12, so a bounded run of the summation job would need about 12 steps
per pair of windows before stalls. The bounded runs above reach no such
depth for the record job, whose window ends 272 periods after its trigger.

The failure of the record job at reduced sizes shows only when the read lag
is cut below its design value (8 or 12 periods against 272). It moves by
exactly the change of the lag, so it follows the end of a window, which the
harness reaches only with a short lag. The harness lets a window length be
0, which the registers never give (windows are 256 samples or more). With
lengths of 8 or more, deadline 4 and lag 12, the same bounded run found no
failure through step 23, where the failure had shown in step 17. It has not been analysed, because the
solver's trace could not be converted to a waveform, and the reduced sizes
of that job are not used by ``make formal`` for that reason. It may be a
fault of the harness at that size or a real refetch of a slot near the end
of a window. The record checker bound into the top-level tests watches the
same property at the design sizes.

6 Simulation assertions
=======================

Each property is also written as concurrent assertions, bound into the real
units. The simulation helpers compile these files into every top-level
build, so the assertions run in every top-level test of both builds on
Verilator and in the top-level cases of ``make test-four-state``. Their
forms use no ``or``, ``within`` or ``[->N]``, which Verilator does not check.

.. table:: Simulation checkers

   ============================ ========================= ===============================================================
   File                         Bound into                Assertions
   ============================ ========================= ===============================================================
   ``gmb_fv_bind_buffer.sv``    ``gmb_sample_buffer``     ``a_read_served``, ``a_read_written``, ``a_read_owned``,
                                                          ``a_read_in_window``
   ``gmb_fv_sum_slice.sv``      ``gmb_slice_acc``         ``a_partial_expected``, ``a_partial_exact``
   ``gmb_fv_sum_node.sv``       ``gmb_cascade_node``      ``a_token_expected``, ``a_token_in_order``,
                                                          ``a_partial_present``, ``a_sum_exact``
   ``gmb_fv_bind_record.sv``    ``gmb_top``               ``a_bind_held``, ``a_armed_record_held``,
                                                          ``a_armed_not_refetched``, ``a_record_bound``,
                                                          ``a_flight_not_refetched``, ``a_flight_slot``,
                                                          ``a_flight_record``
   ============================ ========================= ===============================================================

The summation property is checked in two parts that together give it. The
slice checker keeps its own running sum of the issued contributions of each
sample and requires every partial that leaves the accumulator to equal it,
under the tag of its sample. The node checker keeps the tokens that enter a
body node, or creates the tokens of each window in order at the head, and
requires every token that leaves to carry the same tag and the entering
value plus the line's partial of its sample where the slice owns the
sample, with each partial used for all lines of its sample and then
dropped. The bind files hold only the ``bind`` statements (``gmb_fv_bind_sum.sv``)
where the checker is a module of its own.

The buffer checker skips the word checks of a request that breaks rule V9
or V10, because such a request is a window fault by design. The buffer and
record checkers read internal signals of their units (the bank ports of the
sample buffer and the binding signals of ``gmb_top``), which must keep their
names.

With a cascade node that adds the partial of the last line twice, the node
checker's ``a_sum_exact`` failed in the cascade unit test. In one ``make
test`` of the merged design before the power tests joined (165 tests, both
builds) no bound checker failed. On the four-state simulator, one case of
each build ran with the checkers from a random start state. The cocotb
cases passed, but the line engines' own ``a_output_held`` failed in both, so
those runs are listed as expected failures until that is resolved.
