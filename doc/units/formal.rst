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

Every job except ``cascade_abandon`` is an unbounded proof by k-induction
with the Yices solver, or with Bitwuzla in the two buffer jobs,
``record_binding`` and ``iq_sum``. Helper
assertions in each harness (named ``inv_*``) hold the induction to reachable
states and are proved together with the property, so they weaken nothing.
The depth of each of these jobs is the number of steps that its induction
needs with these helpers, not a bound on the behaviour covered.
``cascade_sum`` ties the abandonment of the cascade nodes low.
``cascade_abandon`` proves the same property with the abandonment free, as
a bounded run whose depth is the bound (section 4.3). The helpers of
``iq_sum`` are concurrent assertions of its simulation checker, with a few
more that exist only in the proof (section 8.4).

.. table:: Proof jobs

   ================================== ============================ ================================================ ==========
   Job                                Harness                      Units under proof                                Depth
   ================================== ============================ ================================================ ==========
   ``formal/buffer_reads``            ``gmb_fv_buffer_reads``      ``gmb_sample_buffer``, ``gmb_read_scheduler``    10
   ``formal/buffer_faults``           ``gmb_fv_buffer_reads``      ``gmb_sample_buffer``, ``gmb_read_scheduler``    10
   ``formal/cascade_sum``             ``gmb_fv_cascade_sum``       two ``gmb_slice_acc``, two ``gmb_cascade_node``  4
   ``formal/cascade_abandon``         ``gmb_fv_cascade_abandon``   two ``gmb_slice_acc``, two ``gmb_cascade_node``  16
   ``formal/record_binding``          ``gmb_fv_record_binding``    ``gmb_window_ctrl``, ``gmb_sequencer``           2
   ``formal/iq_sum``                  ``gmb_fv_iq_sum``            ``gmb_iq_demod``                                 2
   ================================== ============================ ================================================ ==========

A job may read the package with some sizes reduced. ``make formal`` writes
that copy of ``rtl/gmb_pkg.sv`` to ``build/formal/packages/<job>/`` from the
values in ``formal/reduced_sizes.tsv``, and the units are read unchanged
against it. A width that no property depends on is cut, and a length or
count is cut to the smallest value that still gives every case of the
property. The reductions are listed below with the reason for each.

.. table:: Reduced package sizes

   ===================== ========================== ======== ========= ==================================================================
   Job                   Parameter                  Design   Proof     Reason
   ===================== ========================== ======== ========= ==================================================================
   ``buffer_reads``      ``SAMPLE_INDEX_WIDTH``     15       11        holds windows of 1,024 samples
   ``buffer_reads``      ``MAX_WINDOW``             16,384   1,024     more than twice the 528 samples of a channel's ring
   ``buffer_faults``     ``SAMPLE_INDEX_WIDTH``     15       11        as ``buffer_reads``
   ``buffer_faults``     ``MAX_WINDOW``             16,384   1,024     as ``buffer_reads``
   ``cascade_sum``       ``SAMPLE_INDEX_WIDTH``     15       3         windows of the harness are at most 4 samples long
   ``cascade_sum``       ``CONTRIB_WIDTH``          19       2         issued contributions are 0 or 1, others are not added
   ``cascade_sum``       ``PARTIAL_WIDTH``          22       2         a correct partial is 0 or 1, and a doubled one (2) differs from 1
   ``cascade_sum``       ``SUM_WIDTH``              27       2         as above for a line value
   ``cascade_sum``       ``WINDOW_ID_WIDTH``        2        1         at most two windows are in the chain
   ``cascade_sum``       ``CHANNELS_PER_SLICE``     8        2         the accumulator order does not depend on the count
   ``cascade_sum``       ``CHANNEL_INDEX_WIDTH``    3        1         follows ``CHANNELS_PER_SLICE``
   ``cascade_sum``       ``NUM_LINES``              4        2         every line takes the same path through the chain
   ``cascade_sum``       ``LINE_WIDTH``             2        1         follows ``NUM_LINES``
   ``cascade_abandon``   ``SAMPLE_INDEX_WIDTH``     15       3         as ``cascade_sum``
   ``cascade_abandon``   ``CONTRIB_WIDTH``          19       2         as ``cascade_sum``
   ``cascade_abandon``   ``PARTIAL_WIDTH``          22       2         as ``cascade_sum``
   ``cascade_abandon``   ``SUM_WIDTH``              27       2         as ``cascade_sum``
   ``cascade_abandon``   ``WINDOW_ID_WIDTH``        2        1         as ``cascade_sum``
   ``cascade_abandon``   ``CHANNELS_PER_SLICE``     8        2         as ``cascade_sum``
   ``cascade_abandon``   ``CHANNEL_INDEX_WIDTH``    3        1         as ``cascade_sum``
   ``cascade_abandon``   ``NUM_LINES``              4        2         as ``cascade_sum``
   ``cascade_abandon``   ``LINE_WIDTH``             2        1         as ``cascade_sum``
   ``record_binding``    ``READ_LAG``               272      8         periods can be stretched (section 5.2), 8 keeps the end last
   ``record_binding``    ``RECORD_DEADLINE``        240      4         as above
   ``record_binding``    ``SAMPLE_INDEX_WIDTH``     15       4         window lengths 0 and 8, which end at periods 8 and 16
   ``record_binding``    ``PERIOD_WIDTH``           16       5         holds the last period, 16
   ``record_binding``    ``TX_INDEX_WIDTH``         12       3         the index only decides which slots match, 8 exceed the 7 live tags
   ``record_binding``    ``FRAME_WIDTH``            16       1         the frame count is not read by the units under proof
   ===================== ========================== ======== ========= ==================================================================

``make formal`` runs every job under ``formal/`` side by side, writes each
log to ``build/formal/<job>.log`` and fails when any job does not end with
a pass. Every job has a wall-clock limit of 600 s and a budget of five
minutes of processor time. A failed, undecided or timed-out proof is
therefore a failure.

2 Buffer reads
==============

2.1 Property
------------

No line reads a buffer word before it is written or after it is
overwritten. A bank read in slot ``c`` of period ``P`` belongs to channel
``c`` and to its weighted request for sample ``P - 271``, accepted in its own
slot one period earlier. A read with no such request is a failure. Unless
that request is faulted, the word found at the address read must have been
written in the current window, must belong to channel ``c`` and must be one
of the words ``b`` to ``b + 2`` of that request, with ``b`` computed in the
harness from the lowest delay as in the Design Specification, section
Sample buffer. A word left from before a pause or from an earlier window
therefore passes only with the fault flag. The flag checked is the one that
the scheduler stores in the issue metadata (``meta_fault`` of
``gmb_read_scheduler``) in the cycle before the read. Its path through the
issue backlog to ``o_eng_fault`` is not part of the proof.

So that a scheduler that faults every read cannot pass, a second assertion
(``a_lawful_not_faulted``) requires that a weighted request taken in its
slot is not faulted when the resume point of its window is 0 or
``w - 264``. Every weighted request of the harness obeys rules V9 and V10
and lies at or after the wake sample ``w``. The job ``buffer_faults`` proves
this assertion on the same harness, compiled with ``GMB_FV_BUFFER_FAULTS``,
and ``buffer_reads`` proves the read assertions. Both prove every helper
assertion. The two were split because one job with both took 284 s of the
earlier 300 s limit on the loaded machine.

2.2 Harness
-----------

The harness runs the time base, writes one word per period in slot 8 in the
order of the ingress lane, and presents delay requests in sample and channel
order with free timing, so requests can be early, on time or late. Each
window takes a free wake sample ``w`` below its length and a free resume
point ``R``, which is 0 or lies from 243 to the last recorded period
``W + 271``. Both are chosen at the trigger and hold for the window. The
lane writes nothing in periods 242 to ``R + 6`` when ``R`` is nonzero, as in
the Design Specification, section Recording schedule, and the read
scheduler gets the same ``R`` at the wake. ``R`` is not tied to ``w``, so a
lane that resumes after the reads need its words is covered, as is the case
``R = w - 264``. The wake port carries free values outside the wake
cycle, because the scheduler may read it only there. The resume port holds
``R`` from period 242 on, as the published resume point does, and is free
before it. Two channels, picked by the solver, carry weights and all
others carry zero.
The watched address is a free bank, channel and row, and the harness keeps
the identity of the last word written there. The banks are cut out, so read
data is free and only addresses are checked. The read scheduler is read
with the three modules that it instantiates.

The rules in the next table limit the free choices of the harness.

.. list-table:: Rules assumed by the buffer harness
   :header-rows: 1
   :widths: 67 33

   * - Rule
     - Source
   * - every delay lies within ``n - 248`` to ``n + 248``
     - validation rule V9
   * - the four delays lie within 13 samples
     - validation rule V10
   * - one request per channel and sample, in order, from the wake
       sample ``w``
     - delay generator interface
   * - windows of up to 1,024 samples, the next one from period
       ``W + 272``
     - window timeline
   * - ``w`` below ``W``, wake at the tick of period ``w + 242``
     - wake schedule
   * - ``R`` zero or from 243 to ``W + 271``
     - recording schedule
   * - recording clock stopped in periods 242 to ``R - 1`` when ``R`` is
       nonzero, running at every other cycle of recording, free outside it
     - recording schedule
   * - ``resume`` high exactly in the tick cycle of period ``R`` when ``R``
       is nonzero
     - recording schedule
   * - ``resume_sample`` holds ``R`` from period 242 on
     - power controller interface

The step of at most one sample per sample is not assumed, so the proof
also covers a base that jumps. The read engine stop is held low in the
harness, so the backlog path is not part of this proof. Windows follow one
another with their own wake samples and resume points, so a word of an
earlier window that the current one did not overwrite can be read.

The recording clock of the buffer comes from the clock-gate wrapper
(``gmb_clock_gate``) with a stand-in for the clock-gate cell
(``formal/gmb_fv_clock_cell.sv``). The proof steps every register on one
clock and accepts no derived clock, so before the proof every flop on the
recording clock is moved to the harness clock as an enable flop whose
enable is that of the gate (``formal/gmb_fv_clock_enable.tcl``). These
flops hold their value in a cycle where the enable is low, as behind the
real gate. The write pointer therefore stops after its step in slot 8 of
period 241 and is placed by the ``resume`` pulse, and its placement is part
of this proof. Every window of the harness wakes, so the stop of a slice
that never wakes is not covered.
The compute clock of the buffer is the harness clock, and the memory
clocks of the banks come through the same stand-in cell without the enable
model, so the gating of the compute and memory clocks is not part of this
proof. The ingress lane is modelled by the harness writes and is not part
of the proof.

2.3 Induction invariants
------------------------

Helper assertions tie the scheduler period, the write pointer and the
watched word to the harness period: the write bank and row equal a ring
counter of the harness while the recording clock runs, and a held request
obeys the rules above. From the
ring counter the harness forms the newest word of the watched channel at
the watched address up to the current period. When the lane has written
that word (it lies before period 242 or from ``R`` on, and within the
recording), the watched address holds exactly that word. The scheduler's
latched resume point equals the window's ``R`` once the slice is awake, and
every request lies at or after ``w``. The depth of 10 covers the nine
register stages from an accepted request to its bank read, so the stages
need no helpers of their own. With
the read engine stop held low, the issue backlog and the run of lost
transfers stay empty, which the helper ``inv_backlog_idle`` states. The
harness ties the abandonment input low, so neither buffer job covers it, and
``cascade_sum`` ties it low on both nodes as well. Only ``cascade_abandon``
(section 4) leaves it free.

While the recording clock is stopped, and in slots 0 to 2 of period ``R``,
the write pointer holds the phase, bank and row of period 242
(``inv_pause_place``). From slot 3 of period ``R`` on it equals the ring
counter again. The two stages of the resume word split are valid exactly
in slots 1 and 2 of period ``R``. Their values have no helper of their own
and follow within the induction depth, so the placement is compared only
with the ring counter of the harness and never with the package functions
(``word_digits``, ``word_place`` and ``wrap_row``) that the pointer and the
read scheduler both use.

At the design sizes (windows of up to 16,384 samples) both jobs of the
present harness also passed, each in one run of its own outside ``make
formal``, from a copy of its ``.sby`` file that reads ``rtl/gmb_pkg.sv``
unchanged and has a limit of 1,500 s. ``buffer_faults`` took 64 s of
processor time, but ``buffer_reads`` took 301 s, which is over the
five-minute budget of a job. ``make formal`` therefore runs both jobs at
the reduced window. Windows longer than 1,024 samples
are not covered by the proof of ``make formal``. They only add turns of the
ring, whose bank and row counters restart at every trigger and wrap every 66
words, so a window of 1,024 samples already overwrites every word of a
channel more than once. The delay widths are not reduced, because the bank
split of the read scheduler needs its full digit width.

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
each slice hand over every channel of the slice for each sample from the
slice's wake sample to the end of the window, with free valid timing and
free stops at the tail. The window control is modelled: a record may arrive
while the last window still has tokens in the chain, but at most one window
waits at the head and window identifiers are not reused while in the chain.
The wake samples are published with the record, and the pacing tick of the
head is a free input. Partials of a window start only after the previous
window has left the chain, as the 272-period lag guarantees. Windows are up
to four samples long. The abandonment inputs of both nodes are tied low, so
no window of this job is abandoned.

3.3 Induction invariants
------------------------

Every partial and token in flight is tied to its tag. A partial of slice
``k`` (in the accumulator, its queue or the node queue) holds 1 on a line
exactly when its tag is the watched sample, ``k`` is the watched slice and
the watched contribution has been handed over on that line, and 0
otherwise. A token at the output of node ``k`` holds the same with the
slice at or below ``k``. The other helpers state the order:

* the tokens in the output and skid registers and the token source follow
  one another in sample, line and window order, and the older window
  comes first;
* the partials of slice ``k`` run in order from the first owned sample
  whose token has not passed node ``k``, and their number equals the
  samples handed over by the slice minus those consumed;
* the line count of a node equals the line of its next token when the
  sample is owned, and the partial of that sample is still queued after
  its first line;
* an engine waits while the older window is in the chain, and starts from
  its wake sample;
* the watched contribution has been handed over exactly when its engine
  has passed it, and a line of the watched sample has left the chain
  exactly when the oldest token is past it.

4 Contributions with abandoned windows
======================================

4.1 Property
------------

The job ``cascade_abandon`` proves the property of section 3 with the
abandonment of both nodes free. Each output sample of a window that is not
abandoned holds exactly one contribution from every issued channel-line. The
solver picks a window, a slice, a channel and a sample. The issued
contribution of that channel-line is one and every other issued contribution
is zero, while contributions that are not issued carry any value. Every line
value of the window that leaves the last node must then be one exactly where
the watched channel-line was issued and zero elsewhere, and every line value
of any other window must be zero. The assertions are listed in the next
table.

.. table:: Assertions of ``cascade_abandon``

   ============================== ==================================================================
   Assertion                      Requirement
   ============================== ==================================================================
   ``a_sum_exact``                a token of the watched window, unless the watched slice abandoned
                                  it, carries exactly the watched contribution of its line
   ``a_abandoned_at_most_once``   a token of the watched window that the watched slice abandoned
                                  carries zero or the watched contribution
   ``a_no_later_partial``         a token of an abandoned window other than the watched one
                                  carries zero, so it holds no partial of a later window
   ``a_other_window_zero``        a token of any other window carries zero
   ``a_token_once``               each line of the watched sample leaves once
   ``a_contribution_first``       a watched token leaves only after the watched contribution was
                                  handed over, where the slice owns the sample and kept the window
   ``a_every_line_out``           every line of the watched sample has left when its window ends
   ``a_no_tag_error``             no node reports a tag error
   ``a_body_passes_abandoned``    a token of a window that the body node abandoned, offered with
                                  the node's input register empty and its output free, leaves in
                                  the next cycle
   ``a_head_sends_abandoned``     from the cycle after the next record pulse, the head sends a
                                  token of the window it abandoned in every cycle in which its
                                  output is free, up to the last one
   ============================== ==================================================================

A window that only the other slice abandoned is still checked with
``a_sum_exact``, because the watched slice handed over all of its partials.
The last two assertions are the rule of the Design Specification, section
Summation cascade, that no token of an abandoned window waits for a partial
that will not come. Without them a node that kept owning an abandoned
window would only hang, which no value check sees.

4.2 Harness
-----------

Two slice accumulators feed a head node and a body node. Unlike the harness
of ``cascade_sum``, this one binds to the ports of the nodes only and reads
none of their internal signals, so it runs unchanged on any node with the
same ports and behaviour. The engines of each slice hand over every channel
of the slice for each sample from the slice's wake sample to the end of the
window, with free valid timing and free stops at the tail. The pacing tick
of the head is a free input. Windows are up to four samples long.

The window control is modelled. A record may arrive while the last window
still has tokens in the chain, but at most one window waits at the head and
window identifiers are not reused while in the chain. The record and the
wake samples of a window are published in the same cycle, one cycle after
the publish is decided. A slice's partials may start in the cycle after the
publish, so a newer window's partials can queue behind an older window's
tokens, as they can after a long stop.

A slice is open from the publish of its window until its accumulator has
handed over the partial of the window's last sample. The abandonment
follows the rule of the Design Specification, section Wake schedule. A
slice that is open in the cycle in which a publish is decided abandons its
window there, which is the cycle before ``wake_valid``. Its abandonment
pulse goes to its own node with the identifier of its open window, and the
engines and the accumulator of the slice are cleared as by a reset in the
same cycle. Because the publish time is free, an abandonment can fall at
any point of a window, with the slice's partials anywhere between the
engines and the node queue. It never falls while the slice holds a partial
of the newer window, because that window is not yet published. The
identifier is free in cycles without an abandonment.

4.3 Bound
---------

The job is a bounded run of 16 steps from reset with the bounded model
checker of ABC and CaDiCaL. Every assertion of section 4.1 holds in every
trace of that length. The run took 39 s of processor time
(``make formal``, section 6), and each further step costs about twice as
much as the one before.

The harness reads no internal signal of the nodes, so it has no helpers on
their queues, wake samples, token source or skid register. Without them
k-induction of depth 8 with Yices, run from a copy of the job file on the
present sources, passed its base case and failed its induction step at
``a_sum_exact`` (68 s of processor time). An unbounded run with ABC's
property-directed reachability, outside ``make formal``, proved
``a_body_passes_abandoned``, ``a_every_line_out`` and ``a_token_once`` but
had decided none of the other seven assertions when it was stopped at a
limit of 60 minutes of wall-clock time. The bound is therefore the result of
this job (known issue K68). The run with property-directed reachability was
made on the node before its queue entries carried their own ownership and
was not repeated on the present node.

The covers of the harness show that the bound holds the whole abandonment
case. They are reached by the ``reach`` task of the job in the steps listed
in the next table. An abandonment never meets a queued partial of the newer
window, because the slice holds nothing of that window before its publish.
The two ``c_abandon_later_queued`` covers therefore take the later cycle in
which a token of the abandoned window passes a node that already holds a
partial of the newer window.

.. table:: Covers of ``cascade_abandon`` (``reach`` task)

   ================================= ========================================================== ======
   Cover                             State reached                                              Step
   ================================= ========================================================== ======
   ``c_abandon_head``                the head node abandons a window                            3
   ``c_abandon_body``                the body node abandons a window                            3
   ``c_watched_body``                the watched contribution of the body slice leaves          7
   ``c_watched_head``                the watched contribution of the head slice leaves          8
   ``c_abandon_later_queued_head``   a token of the abandoned window passes the head node       9
                                     after a partial of the newer window has entered it
   ``c_abandon_later_queued_body``   the same at the body node                                  9
   ``c_watched_after_abandon``       the watched contribution of the newer window leaves        10
                                     after the older window was abandoned
   ================================= ========================================================== ======

The cover run is not part of ``make formal``. On the present sources it took
14 s of processor time and reached every cover in the step listed. It runs,
once ``make formal`` has written the reduced package, as

``GMB_FORMAL_PACKAGES=$PWD/build/formal/packages sby -f -d build/formal/cascade_abandon_reach formal/cascade_abandon.sby reach``

4.4 Deliberate test bugs
------------------------

The test bugs below are deliberate and are applied to copies of
``gmb_cascade_node.sv`` in the build folder, never to the product. Each
copy of the present node was run in place of the node with the bounded task
of the job, and every one fails it. The wake faults leave the abandoned
window's wake sample unchanged both in ``wake_r`` and in the next-cycle
value from which the queue entries take their ownership. The results are
listed in the next table.

.. table:: Deliberate test bugs in copies of the cascade node

   ================================================== ============================== ======
   Fault                                              First failing assertion        Step
   ================================================== ============================== ======
   abandonment does not drop the queued partials      ``a_no_tag_error``             12
   abandonment does not set the window's wake sample  ``a_head_sends_abandoned``     6
   to ``NEVER_WAKE``
   the partial of line 0 is added to every line       ``a_abandoned_at_most_once``   9
   wake sample not set, and the queue head compared   ``a_head_sends_abandoned``     6
   by sample only
   ================================================== ============================== ======

The value assertions alone do not catch the wake fault. With a copy of the
harness in which ``a_no_tag_error`` and the two progress assertions are
covers, that node passes the bound, because its tokens of the abandoned
window wait for partials that never come and the chain hangs. With the same
harness copy, the node with both faults fails ``a_no_later_partial`` in
step 10, where a token of the abandoned window takes the newer window's
partial of the same sample.

5 One record per transmit
=========================

5.1 Property
------------

Every line of a transmit uses a single parameter record. The solver picks a
window at its trigger. From the cycle in which the sequencer binds a slot
to it until its deadline, the bound slot does not change and, once armed,
its record does not change and its slot is not fetched again. At the
deadline the window control copies exactly that record and slot. From then
until the window is done, the descriptor slot and the stored record do not
change, the slot is not fetched again and is not released for another
window. No address is issued for a slot that still has a burst open.

The proof compares the watched record in its wide form, the four-line
record with its extension (line mode and the fields of lines 4 to 15), as
the window control stores it (``o_wide_record`` and
``o_wide_record_table``).

5.2 Harness
-----------

The harness models the commit, swap and bank generation of the registers,
the corrector's window-done reports and a memory that answers every burst
with the beats of its burst length (four, or eight for a wide record),
interleaved across identifiers. Both record check units are cut out. The
unit that the sequencer starts is replaced by a free finish time and result
that follow its start, busy and done protocol, and the other unit is held
idle.

The line modes of both banks are free in every cycle, so four-, eight- and
sixteen-line records are fetched, and mode 3 is rejected without a read.
The frame table address of each bank is 0 or 64, free in every cycle, so
a wide record whose burst would cross 4 KB is rejected without a read.

The units read only the tick and slot 8 of the time base. While a window
records, the slot follows slot 8 with the tick and gives the tick at no
other time, as the ingress front counts it. Slots 1 to 7 may last any
number of cycles, so a period is two cycles or longer, and outside
recording the slot is free because the front may realign it. These slot
sequences contain the real one of nine cycles per period, and every period
can be stretched on its own.

Because every period can be stretched, only the order of the trigger, the
deadline and the window end matters to the units, not the number of
periods between them. The job therefore reads the package with the
timeline and the index widths cut as in section 1. The read lag stays
above the deadline, so the deadline still comes before the end of every
window, as period 240 comes before period ``W + 272``.

Every beat carries free data, so two fetches of one slot, or a record
taken from a wrong slot or beat, can differ in any field. The units branch
on record data only where the diverging and compounding bits of a wide
record select its source and group fields, because the check units are
cut out.

The job hands the memories of the units to the solver as registers
(``smtbmc --nomem``). Kept as arrays, the stored records of the slots and
the record tables of the window control, with many write ports each, held
the induction step past the limit of the job.

5.3 Induction invariants
------------------------

Helper assertions hold the harness to reachable states:

* the window timeline (recording, start pending, period bounds, the period
  at the deadline and at the end, the identifier of the recording window,
  and the record pulse in the cycle after the deadline tick);
* the binding steps of the sequencer against the timeline, so that the
  newest window is bound, armed and released in order;
* every open burst and every address waiting for ``arready`` belong to a
  slot in the fetch state whose line mode gives the burst length, and a
  running check belongs to a slot in the check state and to the check unit
  of its line mode;
* the one-hot beat count of a slot marks the next beat of an open burst,
  is 1 in a slot that waits for its address, and otherwise is 1 or, after
  a four-beat read, beat 4, because the sequencer sets it back to 1 only
  when it allocates the slot again (an eight-beat read brings it round to
  1);
* every formed window holds its own bound and armed slot, distinct from
  every other formed window, from the slot being bound and from a slot
  being released;
* the watched window is the newest while it is being bound and formed
  while in flight.

5.4 Result
----------

The job passes by k-induction at depth 2 (``make formal
FORMAL_JOBS=record_binding FORMAL_AT_ONCE=1``, 17 s of wall clock and of
processor time). The ``reach`` task of the job runs the covers of the
harness with the same package and the same memory model. It is run by hand
with ``GMB_FORMAL_PACKAGES=$PWD/build/formal/packages sby -f -d
build/formal/record_binding_reach formal/record_binding.sby reach`` after
``make formal`` has written the package, and reached every cover in the
step given in the next table (17 s).

.. table:: Covers of ``record_binding`` (``reach`` task)

   ========================== ====================================================================== ======
   Cover                      State reached                                                          Step
   ========================== ====================================================================== ======
   ``c_crossing_rejected``    wide record rejected without a read, its burst crossing 4 KB           4
   ``c_eight_beat_read``      last beat of an eight-beat burst                                       13
   ``c_watch_flight``         watched window in flight                                               15
   ``c_watch_released``       slot of the watched window released after it is done                   16
   ``c_released_refetched``   address issued for a slot that was released before                     18
   ``c_watch_eight_lines``    watched window in flight with an eight-line record                     19
   ``c_watch_sixteen_lines``  watched window in flight with a sixteen-line record, its free bit in   19
                              a line of the second half of the burst
   ``c_watch_compound``       watched window in flight with a diverging, compounded wide record, a   19
                              nonzero source depth and position
   ========================== ====================================================================== ======

The test bugs below are deliberate and are applied to copies of the units
in the build folder, never to the product. Each copy was run with a copy of
the job file that names it, the proof task as the job runs it and, where
the proof fails, a bounded run from reset of 24 steps. Every fault but the
slot leak fails the proof, each in its induction step, which the base case
of depth 2 cannot reach. The leak keeps every record bound to its window
and so passes the proof, but leaves ``c_released_refetched`` unreached and
fails the ``reach`` task. A bound slot that can match a new trigger, and a
slot released early, need two windows in flight and give no trace from
reset within 24 steps.

.. table:: Deliberate test bugs in copies of the sequencer and the window control

   ====================================================== ===================================== =========================
   Fault                                                  Proof, first failing assertion        Bounded run from reset
   ====================================================== ===================================== =========================
   lines 4 to 15 of the bound record taken from the       ``a_armed_record_held``               ``a_armed_record_held``,
   slot under check                                                                             step 19
   four-line cosines of the bound record taken from the   ``a_armed_record_held``               ``a_armed_record_held``,
   slot under check                                                                             step 15
   a bound slot can match a new trigger                   ``inv_formed_bound``                  no failure in 24 steps
   beat count not set back on allocation                  ``inv_beat_closed``                   ``inv_beat_closed``,
                                                                                                step 13
   a read beat written into the record of every slot      ``a_armed_record_held``               ``a_armed_record_held``,
                                                                                                step 14
   window control stores the record of the window one     ``a_flight_record``                   ``a_flight_record``,
   identifier back                                                                              step 15
   release clears the slot state but leaves it bound      passes, ``reach`` task fails          not run
   slot released at the next window's deadline            ``inv_formed_slot``                   no failure in 24 steps
   ====================================================== ===================================== =========================

5.5 Failure at a short read lag
-------------------------------

An earlier form of the harness, in which the slot was free at all times,
failed ``a_bind_held`` and ``a_armed_record_held`` near the window end in a
bounded run at a read lag of 8 or 12 periods. The trace
was read from the ABC witness with the arrays of the model mapped to
registers (the converter fails on arrays indexed from 1). In it the slot
stayed at 8 for several cycles, so the period counted on without a tick,
the tick of period 4 never came, and the window had no deadline. The window
then ended, the next trigger was accepted while the first window was still
bound, and the sequencer bound the new window. The ingress front gives a
tick after every slot 8 while a window records, so this slot sequence
cannot occur and the failure was a fault of the harness, not of the
design. The slot rule of section 5.2 removes it.

6 Results
=========

The table below lists the run of ``make formal`` in ``.ci/run`` on a clean
clone of release 1.0, on 8 cores, with the five jobs side by side
and the tests running beside them (Ganges-MLA Verification Plan, section CI
step times). A job's wall-clock time is about twice its processor time, and
the processor time is the measure of one core.

.. table:: Proof results of release 1.0 (``make formal`` in CI)

   ======================= ================= ================ ================= ===========
   Job                     Result            Wall clock (s)   Processor (s)     Limit (s)
   ======================= ================= ================ ================= ===========
   ``buffer_reads``        passed            194              96                600
   ``buffer_faults``       passed            89               42                600
   ``cascade_sum``         passed            91               42                600
   ``cascade_abandon``     passed, 16 steps  113              53                600
   ``record_binding``      passed            152              67                600
   ======================= ================= ================ ================= ===========

In ``.ci/run`` on a clean clone of release 1.1, on 8 cores with other
work beside it, every job passed: ``iq_sum`` in 43 s,
``buffer_faults`` in 64 s, ``cascade_sum`` in 66 s, ``cascade_abandon`` in
89 s, ``buffer_reads`` in 155 s and ``record_binding`` in 163 s of processor
time, each under its wall-clock limit of 600 s (the longest took 262 s).
On the present sources ``record_binding`` passes (section 5.4).

The runs below were made while the harnesses were changed, on earlier
sources or with part of the jobs. An earlier run of the three jobs of that
time took 93 s (``buffer_reads``), 39 s (``cascade_sum``) and 84 s
(``record_binding``) of processor time against a limit of 300 s.
A later run with the same harnesses and units, at a load average of 28 to 35,
passed all three jobs in 242 s, with ``buffer_reads`` at 240 s (114 s of
processor time), so on a machine this loaded the wall-clock margin to the
limit is small. Both runs predate the free wake sample and resume point of
the buffer harness.

The buffer jobs with the recording clock gate and the resume of section
2.2 were run on the present sources with ``make formal
FORMAL_JOBS="buffer_reads buffer_faults" FORMAL_AT_ONCE=2``, side by side,
at a load average of about 23. Both are unbounded proofs by k-induction at
depth 10 and the reduced sizes of section 1.

.. table:: Buffer proof results (``make formal``, buffer jobs only)

   ======================= ========== ================ ================= ===========
   Job                     Result     Wall clock (s)   Processor (s)     Limit (s)
   ======================= ========== ================ ================= ===========
   ``buffer_reads``        passed     150              117               300
   ``buffer_faults``       passed     87               55                300
   ======================= ========== ================ ================= ===========

The table below lists deliberate test bugs. Each was applied to a copy of
the unit under ``build/``, never to the product, and the job was run from
a copy of its ``.sby`` file that names the copied unit.

.. table:: Deliberate test bugs in copies of the buffer units

   ====================== =============================================== ===================================================
   Copy of                Change                                          Result of ``buffer_reads``
   ====================== =============================================== ===================================================
   ``gmb_sample_buffer``  resume word ``i_resume_sample >> GROUP_WIDTH``  fails the induction at ``inv_write_bank`` in slot 3
                          taken one higher (``+ 1'b1``), so the           of period ``R`` (``R = 266``, pointer at bank 1,
                          pointer is placed one word off                  row 11, ring counter at bank 0, row 11)
   ====================== =============================================== ===================================================

A resume lies at least 243 periods (over 2,000 proof steps) after the
trigger, so the base case of depth 10 reaches no resume and this fault gives
no trace from reset. For the same reason no cover run of the buffer harness
reaches a resume.

A whole ``make formal`` with ``FORMAL_AT_ONCE=2`` on the same sources
passed all four jobs, beside a run of ``buffer_reads`` at the design sizes
and at a load average of about 22. There ``buffer_reads`` took 268 s of
wall clock (103 s of processor time). The limit of a job counts wall-clock
time, so on a loaded machine this job comes close to it (known issue K66).

A copy of the read scheduler without the resume compare fails the induction
of the buffer job at ``a_read_written``. That run used the harness before the
split into two jobs, and its base case of depth 10 does not reach a read, so
it gives no trace from reset.

Once the read scheduler kept runs of lost transfers, a run
of ``buffer_reads`` alone without ``inv_backlog_idle``, beside a simulator
build, reached the limit in its induction step. With the helper,
``make formal FORMAL_JOBS=buffer_reads FORMAL_AT_ONCE=1`` passed in 233 s
(159 s of processor time).

The two cascade jobs were run on the present sources with ``make formal
FORMAL_JOBS="cascade_sum cascade_abandon" FORMAL_AT_ONCE=2``, side by side,
at a load average of about 15 to 20. ``cascade_sum`` is the unbounded proof
by k-induction at depth 4 with the abandonment tied low, and
``cascade_abandon`` the bounded run of 16 steps with the abandonment free.

.. table:: Cascade proof results (``make formal``, cascade jobs only)

   ======================= ================= ================ ================= ===========
   Job                     Result            Wall clock (s)   Processor (s)     Limit (s)
   ======================= ================= ================ ================= ===========
   ``cascade_sum``         passed            28               27                600
   ``cascade_abandon``     passed, 16 steps  41               39                600
   ======================= ================= ================ ================= ===========

The buffer and cascade results of the two tables above were taken on
earlier sources while the harnesses were changed. The first table of this
section repeats every job on the sources that ship.

Every helper assertion is proved, so each job by k-induction shows its
property for all reachable states of its harness at the reduced sizes of
section 1. A copy of the present cascade node that adds the partial of
line 0 to every line fails the induction of ``cascade_sum``
(``inv_token_value``), so that job does not pass for that fault. The base
case at depth 4 does not reach that trace. The test bugs of
``record_binding`` are listed in section 5.4 and those of
``cascade_abandon`` in section 4.4.

Separate cover runs (``mode cover`` with the same harnesses, not part of
``make formal``) show that the watched objects reach the states that the
properties check. The harness of ``cascade_sum``
reached a token that carries the watched contribution of the body slice in
step 8 and of the head slice in step 9. The covers of ``cascade_abandon``
are given in section 4.3 and those of the record harness in section 5.4.

7 Simulation assertions
=======================

Each property is also written as concurrent assertions, bound into the real
units. The simulation helpers compile these files into every top-level
build, so the assertions run in every top-level test of both builds on
Verilator and in the top-level cases of ``make test-four-state``. Their
forms use no ``or``, ``within`` or ``[->N]``, which Verilator does not check.

.. table:: Simulation checkers

   =============================== ========================= ===============================================================
   File                            Bound into                Assertions
   =============================== ========================= ===============================================================
   ``gmb_fv_bind_buffer.sv``       ``gmb_sample_buffer``     ``a_read_served``, ``a_read_written``, ``a_read_owned``,
                                                             ``a_read_in_window``, ``a_lawful_not_faulted``
   ``gmb_fv_sum_slice.sv``         ``gmb_slice_acc``         ``a_partial_expected``, ``a_partial_exact``
   ``gmb_fv_sum_node.sv``          ``gmb_cascade_node``      ``a_token_expected``, ``a_token_in_order``,
                                                             ``a_partial_present``, ``a_sum_exact``
   ``gmb_fv_abandon_progress.sv``  ``gmb_cascade_node``      ``a_body_passes_abandoned``, ``a_body_releases_abandoned``,
                                                             ``a_head_sends_abandoned``
   ``gmb_fv_bind_record.sv``       ``gmb_top``               ``a_bind_held``, ``a_armed_record_held``,
                                                             ``a_armed_not_refetched``, ``a_record_bound``,
                                                             ``a_flight_not_refetched``, ``a_flight_slot``,
                                                             ``a_flight_record``
   =============================== ========================= ===============================================================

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

The progress checker (``gmb_fv_abandon_progress.sv``) is the simulation
form of the two progress assertions of ``cascade_abandon``. It holds the
bound of the Design Specification, section Wake schedule, for a slice that
abandons a window in cycle ``a``. The checker notes the window at the node
from cycle ``a + 1`` until the window's last token (line 3 of its last
sample) leaves the node, and requires the following:

* ``a_body_passes_abandoned``: a body node that takes a token of the window
  at its input while its output is free presents that token at its output
  in the next cycle.
* ``a_body_releases_abandoned``: a body node that holds a token of the
  window at its input (stop high) while its output is free presents that
  token in the next cycle and lowers its stop.
* ``a_head_sends_abandoned``: from cycle ``a + 2`` on, the head presents a
  token in the cycle after every cycle in which its output is free, except
  after the cycle in which the window's last token leaves.

The head's rule takes the window one cycle later than the body's, as the
proof does, because in the proof harness the newer record pulse comes with
``wake_valid``, one cycle after the abandonment. In the block the record
pulse comes in period 240, before the publish. The checker watches only the
node of the slice that abandons, because another node may still own tokens
of the window. A bind statement in ``gmb_fv_bind_sum.sv`` places it in
every cascade node of every top-level build.

Deliberate test bugs show that the passing rule and the head rule can fail.
Each bug is applied to a copy of ``rtl/``, ``dv/``, ``formal/`` and
``doc/`` under ``build/``, never to the product, and the top-level test is
run in the copy with ``python3 -m pytest`` and ``PYTHONPATH=dv``, as the
mutant runner runs a row. The results are listed in the next table.

.. table:: Deliberate test bugs in copies of the cascade node, top-level runs

   ================================================== ================================== ===================================== =========
   Fault                                              Case                               First failing assertion               Time (ns)
   ================================================== ================================== ===================================== =========
   abandonment does not set the window's wake sample  ``test_power_abandon``             ``a_body_passes_abandoned``, node 4   26,899
   to ``NEVER_WAKE`` (``wake_r`` and its next value)
   the same in the head node only                     ``test_power_abandon``             ``a_head_sends_abandoned``, node 0    26,905
   the same in the head node only                     ``test_power_stop_over_windows``   ``a_head_sends_abandoned``, node 0    22,491
   ================================================== ================================== ===================================== =========

No test bug was made that fails ``a_body_releases_abandoned`` first. A copy
of the checker in which that assertion fails whenever its condition holds
fails in ``test_power_abandon`` (node 2, 26,897 ns) and
``test_power_stop_over_windows`` (node 3, 20,485 ns), so its condition is
reached there, and passes in ``test_resume_back_to_back`` and
``test_resume_reset_abandon``, which therefore do not reach it.

With the product node, ``test_power_abandon``, ``test_power_stop_over_windows``,
``test_power_short_stop``, ``test_resume_back_to_back`` and
``test_resume_reset_abandon`` pass with the checker bound.

The buffer checker skips the word checks of a request whose fault flag the
scheduler has set, and takes that flag from the issue metadata in the cycle
before the read, as the proof does. It takes the wake sample and the resume
point at ``i_wake`` and requires, as ``a_lawful_not_faulted``, that a
weighted request within rules V9 and V10, taken in its slot at or after the
wake, is not faulted while the resume point is 0 or ``w - 264``. It is also
bound into the sample buffer unit test, whose fault cases exercise the
escape. The buffer and record checkers read internal signals of their units
(the bank ports and the scheduler's ``meta_valid``, ``meta_channel`` and
``meta_fault`` in the sample buffer, and the binding signals of
``gmb_top``), which must keep their names.

With a cascade node that adds the partial of the last line twice, the node
checker's ``a_sum_exact`` failed in the cascade unit test. In one ``make
test`` of the merged design before the power tests joined (165 tests, both
builds) no bound checker failed. On the four-state simulator, ``make
test-four-state`` runs one case of each build with the checkers from a
random start state, and both passed in the CI run of the Verification
Plan, section CI step times, which was made on an earlier tree. The same
target also runs ``stop_over_windows`` of the small build with the
checkers, and it passed in a later run of ``make test-four-state``.

8 IQ output sums
================

8.1 Property
------------

Every output of an IQ record holds exactly one contribution from every
sample of its span and none from another record. The span of output ``m``
is samples ``m D - 4 D + 1`` to ``m D + 4 D`` that lie within 0 to
``W - 1`` (Design Specification, section IQ demodulation). The solver
picks one IQ record, one sample index and a term ``t`` of 256, -256 or -1.
Every term of the watched sample is ``t`` for I and ``-t`` for Q, and every
other term is 0. Every output of that record must then read ``(t + 128)
>>> 8`` for I, and the same of ``-t`` for Q, saturated to the output width,
exactly
where the sample lies in its span, and every output of every record must
read 0 elsewhere. With ``t`` of 256 or -256, a lost, repeated or misplaced
term, a term added to the other record and a slot that keeps an old sum
all change some output. With ``t = -1`` the low half of the accumulator
carries into the high half, and the high half takes the sign of the term,
so the carry and the sign extension are part of the proof.

The harness also counts the outputs of each record from its first token
and requires that every output index is below ``M``, that ``last`` is set
exactly on output ``M - 1`` and that the last token of a record brings the
count to ``M``. The assertions are on the entries that stage 8 pushes into
the queue (``a_output_sum``, ``a_output_count``, ``a_all_emitted``).

8.2 Harness
-----------

``formal/gmb_fv_iq_sum.sv`` instantiates ``gmb_iq_demod`` with its filter
and queue unchanged. The rules in the next table limit its inputs.

.. list-table:: Rules assumed by the IQ harness
   :header-rows: 1
   :widths: 67 33

   * - Rule
     - Source
   * - the tokens of a record carry samples 0 to ``W - 1`` in order, with
       ``first`` on sample 0 and ``last`` on sample ``W - 1``
     - corrector interface
   * - the two records interleave freely, with gaps of any length, and a
       record may take a token in every cycle
     - corrector interface
   * - a record opens again only after its last token has left stage 8
     - bank hold and record release
   * - ``W`` is ``4 D`` or ``5 D``, with ``D`` of 1 or 2, in IQ and RF
       records alike
     - reduced size
   * - no record is dropped
     - not covered

The specification releases a record only when its last entry leaves the
output register, which is later than the harness release, so the harness
allows every order that the unit can see and some more. RF records take
part in the interleaving with zero samples.

The mixer, the coefficient fetch and the term multipliers are not part of
the proof. The term registers of stage 6 (``s6_term_i_r`` and
``s6_term_q_r``) are cut points. Where ``s6_write_r`` is set, the harness
assumes that they hold the terms of the token in stage 6 as above, and 0
elsewhere, as the zero coefficient of a branch outside ``0 <= m < M``
gives. The harness follows the watched token to stage 6 in its own delay
line. Because the reduced sample index does not fit the 14-bit phase of the
mixer, the job reads a mixer stand-in (``formal/gmb_fv_iq_mixer.sv``),
whose outputs are removed with the multipliers. The write and replace
masks, the slot base, the emit count, both halves of every accumulator,
their carries, the record selects and the emission are the unit's own
logic. The gated clock is handled as in section 2.2, with the
flops on ``iq_clk`` moved to the harness clock as enable flops of the
gate's enable. The accumulators have no reset and start from any value.

The job also reads the simulation checker ``formal/gmb_fv_bind_iq.sv``,
which is bound into ``gmb_iq_demod`` as in simulation, so its helper
assertions (section 8.4) are proved on the same unit. The job compiles it
with ``GMB_FV_IQ_PROOF`` defined, which leaves out the stored mixed samples
and the output sums of section 8.5, because they hold a whole window per
record. The assertions that tie the harness to the checker are in
``formal/gmb_fv_iq_sum_invariants.sv``, bound into the harness.

The queue and the output register are not part of the proof. The
simulation checker of section 8.5 checks the same sums at the output
ports.

8.3 Reduced sizes
-----------------

The job reads the package with the sizes of the next table. The filter
keeps its fixed splits (bit 12 of a sample, bit 9 of a coefficient, bit 20
of an accumulator), so the data widths are cut only to the narrowest values
that these splits allow. The branch count is halved with the lead and the
tail, which keeps the slot ring, the replace on the last branch and the
tail emission of the unit. The span of an output is then ``4 D`` samples,
from ``m D - 2 D + 1`` to ``m D + 2 D``, and the harness takes it from
``IQ_LEAD``.

.. table:: Reduced package sizes of ``iq_sum``

   ======================= ======== ======= =================================================================
   Parameter               Design   Proof   Reason
   ======================= ======== ======= =================================================================
   ``LINE_RECORDS``        6        2       the watched record and one other
   ``SAMPLE_INDEX_WIDTH``  15       5       records of at most 10 samples
   ``OUT_WIDTH``           24       14      two bits above the sample split of the filter
   ``IQ_ACC_WIDTH``        40       24      a high half of 4 bits, as wide as the high bits of a term,
                                            which holds every sum of the harness
   ``IQ_BRANCH_TAPS``      8        4       four slots per record, so a slot is used twice at ``M = 5``
   ``IQ_LEAD``             4        2       half of the branch count, as in the design
   ``IQ_TAIL``             4        2       as ``IQ_LEAD``
   ======================= ======== ======= =================================================================

8.4 Induction invariants
------------------------

The job is an unbounded proof by k-induction at depth 2 with the Bitwuzla
solver. Its helper assertions are proved together with the property, so
they weaken nothing, and the proof holds for records of every length the
harness allows (up to 10 samples at ``D = 2``), for every interleaving of
the two records and for a record number that opens again, whose slots
still hold the sums of the earlier record.

The checker follows every token through its own copy of the nine stages,
with the sample index that the unit does not carry, and keeps a table of
the mode, decimation, length and next sample of every record, taken from
the line inputs. For every slot of every record it keeps a reference sum
at the full accumulator width (40 bits, 24 in the proof), which takes the
terms of stage 6 with write and replace masks of its own. These masks come
from the span of each output and not from the unit's slot arithmetic. A
slot of a record holds output ``m`` once sample ``n`` of the record is in
the low half when ``n`` lies in the span of ``m`` (or ``n`` is the last
sample of the previous output of the slot). The helpers in the next table
are concurrent assertions of the checker and run in every simulation of
the unit.

.. table:: Helper assertions of ``gmb_fv_bind_iq``

   ========================== ======================================================================
   Assertion                  Property
   ========================== ======================================================================
   ``inv_iq_token``           each stage of the checker holds the unit's token (``token_r``)
   ``inv_iq_token_order``     a token of a record that is not dropped carries the sample after those
                              of its record's tokens ahead of it, with ``first`` on sample 0, ``last``
                              on sample ``W - 1`` and the record's mode
   ``inv_iq_record_progress`` an open record has taken 1 to ``W - 1`` samples, a closed one with
                              tokens in the stages all ``W``
   ``inv_iq_record_table``    the unit's record table holds the mode, ``D`` and ``W`` of an open record
   ``inv_iq_record_length``   ``W`` of an IQ record is a multiple of ``D``
   ``inv_iq_entry``           the input register holds the sample index, ``D`` and ``W`` of its token
   ``inv_iq_stage1`` to       stages 1 to 3 hold ``u = ceil(n / D)``, ``M``, ``r``, the branches in
   ``inv_iq_stage3``          range, the regular output, the slot base and the opening residue of
                              their token
   ``inv_iq_stage_slots``     stages 4 to 7 hold the write and replace masks, the emit count and the
                              slot base of their token
   ``inv_iq_stage8_count``    stage 8 holds the emit count of its token
   ``inv_iq_slot_low``        the low half of a slot that holds an output equals the low 20 bits of
                              its reference
   ``inv_iq_slot_high``       the high half equals the high bits of the reference, once the carry and
                              high term of the record's token in stage 7 are added
   ``inv_iq_slot_sum``        the reference of a slot written by the token in stage 7 equals 128 and
                              the model terms of the output's samples up to that token (simulation
                              only)
   ========================== ======================================================================

``inv_iq_slot_sum`` forms the model terms from the stored mixed samples
and the record's coefficients, so it is left out of the proof with them.
Its place in the proof is taken by ``inv_iq_slot_watched`` below. The
helpers read these registers of ``gmb_iq_filter``, which must keep their
names and meaning: the stage registers ``s1_*`` to ``s3_*``, the masks,
counts and bases ``s4_write_r`` to ``s7_write_r``, ``s4_replace_r`` to
``s7_replace_r``, ``s4_count_r`` to ``s8_count_r`` and ``s4_base_r`` to
``s7_base_r``, the terms ``s6_term_i_r`` and ``s6_term_q_r``, the carries
and high terms of stage 7, and the four accumulator arrays.

The helpers in the next table tie the free choices of the harness to the
checker. They name harness registers, so they exist only in the proof
(``formal/gmb_fv_iq_sum_invariants.sv``).

.. table:: Helper assertions of the proof only

   ============================ ====================================================================
   Assertion                    Property
   ============================ ====================================================================
   ``inv_iq_harness_record``    the harness's open, held, next sample, ``W`` and ``D`` of a record
                                equal the checker's, and ``W`` is ``4 D`` or ``5 D``
   ``inv_iq_harness_emitted``   the harness's output count of a record equals the number of its
                                outputs whose last sample has left stage 8
   ``inv_iq_watch_record``      a watched record is an IQ record in the stages, with the harness's
                                ``D`` and ``W``
   ``inv_iq_watched_stage``     the harness's delay line marks exactly the stages that hold the
                                watched sample
   ``inv_iq_slot_watched``      the reference of a slot that holds output ``m`` is ``128 + t`` for I
                                and ``128 - t`` for Q when the watched sample lies in the span of
                                ``m`` and is in the low half, and 128 otherwise
   ============================ ====================================================================

The proof front end samples a clocked assertion at the clock edge and
checks it in the next step, so each helper binds the induction one step
later than an immediate assertion would. Depth 2 is the least depth at
which the induction closes, and it fails at depth 1. It also closed at
depths 3 and 4 in 46 s and 45 s of processor time, run by hand side by
side at a load average of about 4. The Yices solver, used by the other
jobs, did not finish the induction step at depth 2 within 300 s. With an
earlier form of these helpers it did not finish at depth 4 within 9
minutes, nor did ABC's PDR engine within 600 s.

The job was run alone with ``make formal FORMAL_JOBS=iq_sum
FORMAL_AT_ONCE=1`` at a load average of about 3, with the result in
the next table.

.. table:: Result of ``iq_sum`` (``make formal``, this job only)

   ============ ======================== ================ ================= ===========
   Job          Result                   Wall clock (s)   Processor (s)     Limit (s)
   ============ ======================== ================ ================= ===========
   ``iq_sum``   passed, induction at 2   32               33                600
   ============ ======================== ================ ================= ===========

The covers of the next table show that the harness reaches the cases of
the property. They are reached by the ``reach`` task of the job, a cover
run of 26 steps from reset, in the steps listed.

.. table:: Covers of ``iq_sum`` (``reach`` task)

   ================================ ========================================================== ======
   Cover                            State reached                                              Step
   ================================ ========================================================== ======
   ``c_records_alternate``          tokens of the two records follow one another through the   9
                                    accumulator stages while a record is watched
   ``c_same_record_back_to_back``   tokens of one record in consecutive cycles in the          9
                                    accumulator stages while a record is watched
   ``c_watched_output``             an output that holds the watched contribution is emitted   12
   ``c_watched_tail``               such an output is emitted by the last token                13
   ``c_watched_reused_slot``        such an output is output 4, in the slot used by output 0   14
   ``c_watched_decimated``          such an output is emitted at ``D = 2``                     14
   ``c_watched_decimated_tail``     such an output is emitted by the last token at ``D = 2``   17
   ``c_watched_longest``            such an output is emitted by the last token of a record    19
                                    of 10 samples at ``D = 2``
   ``c_watched_reopened``           such an output is emitted from a record number that was    25
                                    released before
   ================================ ========================================================== ======

The cover run is not part of ``make formal``. It took 22 s of processor
time and runs, once ``make formal`` has written the reduced package, as

``GMB_FORMAL_PACKAGES=$PWD/build/formal/packages sby -f -d build/formal/iq_sum_reach formal/iq_sum.sby reach``

The test bugs below are deliberate and are applied to copies of
``gmb_iq_filter.sv`` under ``build/``, never to the product. Each copy was
run with the proof task and with the bounded task (18 steps from reset with
the bounded model checker of ABC) from a copy of ``formal/iq_sum.sby``
placed beside it that names the copied filter, as in

``GMB_FORMAL_PACKAGES=$PWD/build/formal/packages sby -f -d build/fvtry/fault/run build/fvtry/fault/iq_sum.sby bounded``

In every case the proof task ended undecided, with its induction step
failing, which fails ``make formal``, and the bounded task found a trace
from reset. The table gives the assertions that the trace fails first.

.. table:: Deliberate test bugs in copies of the IQ filter

   ===================================================== ============================== ======
   Fault                                                 First failing assertions       Step
   ===================================================== ============================== ======
   the low half reads every slot as it was one cycle     ``inv_iq_slot_low`` and        11
   earlier, so a token misses the term of its record's   ``inv_iq_slot_high``
   token just ahead (``low_read_i``, ``low_read_q``)
   the I term is added twice to the low half             ``inv_iq_slot_low`` and        10
   (``low_sum_i``)                                       ``inv_iq_slot_high``
   the slot of each branch is one off (``slot_branch``   ``inv_iq_stage_slots``,        7
   plus one)                                             stage 4
   the carry of the I low half is not added to the       ``inv_iq_slot_high``           11
   high half (``high_sum_i``)
   ===================================================== ============================== ======

With the stale slot read, the bounded task of the earlier harness, which
had no helpers, failed ``a_output_sum`` at step 12, so the property itself
fails as well. The dropped carry passed the bound with an earlier form of
the harness whose terms were only 256 and -256, because one such term in a
slot that starts from 128 never carries. The term -1 was added for this
reason.

8.5 Simulation checker
----------------------

``formal/gmb_fv_bind_iq.sv`` is bound into every ``gmb_iq_demod`` and is
compiled into every top-level build. It stores the mixed value of every IQ
sample under its record and index when its token is in stage 4, takes the
record's coefficients with its first token, and forms each output from the
filter sum of the specification, with every term rounded down by 8 bits
and the result rounded and saturated to 24 bits. Its assertions are listed
in the next table.

.. table:: Assertions of ``gmb_fv_bind_iq``

   ============================ ================================================================
   Assertion                    Property
   ============================ ================================================================
   ``a_iq_mixed_in_stage``      its own token in stage 4 is an IQ token exactly when the unit's is
   ``a_iq_output_index``        every IQ output index is below ``M``, ``last`` on ``M - 1``
   ``a_iq_output_sum``          ``yi`` and ``yq`` equal the filter sum of the record's own samples
   ``a_iq_output_saturated``    ``saturated`` is set exactly when ``yi`` or ``yq`` saturated
   ============================ ================================================================

The checker also carries the helper assertions of section 8.4. It reads
the mixer output and the stage valids of the unit (``mixed_i``,
``mixed_q`` and ``iq_active``), the record table, input register and token
stages (``settings_r``, ``header_r``, ``sample_r``, ``settings_in_r``,
``length_r`` and ``token_r``) and the filter registers listed in section
8.4, which must keep their names. The mixer is checked only through the
tests that compare the records with the model.

With the present checker bound, the ten tests of the unit's own file
(``dv/unit/test_iq_demod.py``, part of ``make test``) passed, run with
``pytest -n 2`` on the simulator. The top-level IQ tests and the
four-state runs were not repeated with it. Two copies of the tree under
``build/`` carried deliberate test bugs in the filter and ran the cases
``one_record_back_to_back`` and ``random_interleaved``. With the stale
slot read of section 8.4, both failed ``inv_iq_slot_low`` at 945 ns. With
terms that leave out the low partial product (``term_sum``), both failed
``inv_iq_slot_sum`` at 935 ns, before the output that the fault changes.
An earlier form of the checker, without the helpers, was run in a scratch
testbench outside the project (six records, ``D`` from 1 to 8) on the
simulator and on the four-state simulator, where it checked 1,164 and
1,008 outputs without a failure.
