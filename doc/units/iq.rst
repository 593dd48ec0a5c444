.. ============================================================================
.. iq.rst  IQ demodulator
.. ============================================================================

=================
IQ Demodulator
=================

1 Design
========

``gmb_iq_demod`` sits between the corrector and the output DMA. It takes at
most one line sample per cycle, passes RF records through, and mixes, filters
and decimates IQ records as the Design Specification, section IQ
demodulation, defines. Every token, whatever its record's mode, takes the
same number of cycles from the input register to the output queue, so the
order of the queue entries is the order of the input tokens. The queue
leaves through one output register at one entry per cycle. The unit never
stops the corrector.

The unit is split into the modules of the next table.

.. table:: Modules

   ===================== ==========================================================
   Module                Contents
   ===================== ==========================================================
   ``gmb_iq_demod``      input register, record table, token pipeline, clock gate,
                         queue entries, bank hold, event counts
   ``gmb_iq_mixer``      phase product, table phase, table lookup, mixer products
                         and their rounding
   ``gmb_iq_table``      quarter-wave table ``T[0..256]``, generated
   ``gmb_iq_filter``     output index, coefficient fetch, term multipliers,
                         accumulators, emission and saturation
   ``gmb_iq_queue``      32-entry queue and output register
   ``gmb_iq_events``     bank hold and counts of both lanes for the registers
   ===================== ==========================================================

The block has two lanes (Design Specification, Back-end lanes), each an
instance of ``gmb_iq_demod`` with eight records (``NUM_RECORDS =
LANE_RECORDS``): ``u_iq_demod`` takes lane 0 and ``u_iq_demod_lane1``
(``LANE_GATE = 1``) lane 1. ``gmb_iq_events`` ORs their bank holds and adds
their operation and saturation counts. The default ``NUM_RECORDS`` is the
six of ``LINE_RECORDS``, which the single-lane unit test and the proof
harness use.

``gmb_iq_table.sv`` is written by ``rtl/gen/gen_iq_table.py``, which is
committed with it. Run with ``--check``, the generator compares the
committed table with a fresh output and fails when they differ.

2 Pipeline
==========

2.1 Stages
----------

A token is captured in the input register (stage 0) and moves one stage per
cycle. Stage 8 forms its queue entries, which are written at the end of
that cycle. The next table gives what the registers of each stage hold for
an IQ token, formed by the logic in front of them. The multiplies (in
front of stages 1, 3 and 5) each have a cycle of their own, and every wide
add is in a cycle without a multiply. The mixer and term products are formed
as partial products (sections 3 and 4.2), so that no multiplier ends in a
carry chain of the full product width.

.. table:: Register contents of the stages

   ======= ============================================== ==============================================
   Stage   Mixer                                          Filter
   ======= ============================================== ==============================================
   0       token, ``n``, ``z``, settings and ``W``        same register
   1       ``theta = n P mod 2^16`` (14 x 16 multiply)    ``u``, ``r``, ``M``
   2       ``T[a]`` and ``T[256 - a]`` in the order of    branch range mask, regular flag, base slot,
           the quadrant, ``z`` or ``-z`` per product      replace flag for ``r = D - 1``
   3       four partial products each of ``z cos`` and    ``h[j D + r]`` per branch from the record's
           ``z (-sin)``                                   bank
   4       ``x`` rounded to 24 bits                       coefficients in slot order, write and
                                                          replace masks, emit count
   5                                                      four partial products per term, 16 terms
   6                                                      16 terms of 34 bits
   7                                                      low 20 bits of the accumulators written,
                                                          carries, emitted low sums
   8                                                      high 20 bits written, emitted sums, then
                                                          saturation and queue entries in front of
                                                          the queue
   ======= ============================================== ==============================================

2.2 Latency
-----------

Every token reaches the queue 9 cycles after its capture edge (package
constant ``IQ_LATENCY``), within the bound of 10 of the specification. With
an empty queue its first entry is in the output register 10 cycles after the
capture edge, 11 cycles after the corrector presented it.

RF tokens, open tokens and the tokens of dropped records carry no
arithmetic. Their stage bits travel on the free clock, and the RF sample
waits in a ring of eight entries addressed by a free-running count. An entry
is written by the token in stage 0 and read back 8 cycles later by the same
token in stage 8, when the count has returned to it.

3 Mixer
=======

The table phase ``p``, its quadrant and the angle ``a = p mod 256`` are
formed from ``theta`` in front of stage 2. ``gmb_iq_table`` returns both
``T[a]`` and ``T[256 - a]`` from ``a``, so the lookup needs no subtract in
front of it. The quadrant table of the specification is applied to ``z``
rather than to the table value. The two magnitudes are exchanged for odd
quadrants, and ``z`` or ``-z`` (25 bits) is chosen for each product, so the
multipliers take an unsigned table operand and no negation follows them.
The 25-bit operand is split at bit 12 and the table value at bit 9, and
stage 3 holds the four partial products, none wider than 13 by 10 bits. The
logic in front of stage 4 adds them with the rounding constant ``2^16``,
and stage 4 keeps bits 40:17 of the sum, which is ``(z T + 2^16) >>> 17``
because ``|z T| < 2^40``.

4 Filter
========

4.1 Slots and coefficients
--------------------------

Output ``m`` lives in slot ``m mod 8`` of its record, so the eight branches
of a sample always fall in eight different slots. Branch ``j`` goes to slot
``(base + j) mod 8`` with ``base = (u - 4) mod 8``. Stage 3 holds
``h[j D + r]`` per branch from the record's bank (a 15-way choice per branch
after the bank select), and stage 4 holds the coefficients in slot order. A
branch outside ``0 <= m < M`` gets a zero coefficient and writes nothing.
Stage 4 holds each coefficient four times, once for each sample piece of
the I and the Q term (section 4.2), and synthesis keeps the copies apart,
so that no coefficient bit drives more than one multiplier.
The branches in range are counted in stage 3, which is the IQ operation
count of the sample.

4.2 Accumulators
----------------

A sample ``x`` is split into its signed bits 23:12 (``xh``) and unsigned bits
11:0 (``xl``), a coefficient into its signed bits 17:9 (``hh``) and unsigned
bits 8:0 (``hl``). Stage 5 holds the four partial products of every term,
none wider than 13 by 10 bits, and stage 6 their sum

``t = 8192 xh hh + 16 xh hl + 2 xl hh + ((xl hl) >>> 8)``

which equals ``(x h) >>> 8`` exactly, because the first three products of
``x h`` are multiples of 256.

Each record has eight I and eight Q accumulators of 40 bits, held as a low
and a high half of 20 bits on the gated clock. Stage 7 reads the low halves
of the token's record, adds the low 20 bits of the terms and writes the
result back in the same cycle, and it passes the carries on. Stage 8 does
the same for the high halves with the sign-extended upper term bits and the
carries.

Because each half is read, added and written back in one cycle, a record
whose next token follows in the next cycle reads the updated half, so no
forwarding path is needed and a record may return in every cycle. The
record select is a six-way AND-OR of the table entries.

The first term of an output replaces its slot (every term of sample 0, and
branch 7 of a sample with ``r = D - 1``). A replaced low half starts from
128 instead of 0, so ``acc + 128`` is already in the sum and
``(acc + 128) >>> 8`` is the bit slice 39:8 of the accumulator. No
accumulator has a reset.

4.3 Emission
------------

A token emits ``count`` outputs, branches 0 to ``count - 1``, where
``count`` is 1 for a regular output (``r = 0`` and ``u >= 4``) plus 4 at the
last token. These are the regular output ``u - 4`` first and then the tail
in order, which at the last token is ``M - 4`` to ``M - 1``, with ``M - 5``
ahead of them at ``D = 1``. Stage 7 keeps bits 19:8 of the emitted low sums
and stage 8 adds their high halves, so stage 8 holds bits 39:8 of up to five
I and Q sums. They are saturated to 24 bits there, and each saturated value
counts once in the saturation count of that cycle (0 to 10).

5 Queue and output register
===========================

The queue holds 32 entries in flops and takes up to five writes per cycle at
consecutive places from the write index. Its entry holds the record, the
open, data and last flags, the saturated flag and the two 24-bit values. The
entries of a token are written in the order in the next table.

.. table:: Queue entries of a token in stage 8

   ================================== ======= ======================================================
   Token                              Entries Contents
   ================================== ======= ======================================================
   first token of an IQ record        1       open, no data
   first token of an RF record        1       open, data, the RF sample
   other RF token                     1       data, the RF sample, last at ``n = W - 1``
   dropped record (first, last,       1       open and last, no data
   ``DROPPED``)
   other IQ token                     0 to 5  data, ``yi`` and ``yq``, last on output ``M - 1``
   ================================== ======= ======================================================

The queue pops its head into the output register in every cycle in which
it is not empty. When the head is an open entry, the header fields and the
settings of its record are read from the record table into the output
register at that pop. The table entry of a record is written only at its
first token, and a record is not reopened while it is held (section 6), so
the table still holds the record's fields when its open entry leaves. The
output fields ``o_out_format16``, ``o_out_iq``, ``o_out_decim`` and the
header fields are valid with ``o_out_open`` and keep their value otherwise.

6 Clocks, reset and bank hold
=============================

The input register, the record table, the token pipeline, the RF ring, the
queue and the output register run on the free clock ``i_clk``. The mixer
and filter registers, accumulators included, run on ``iq_clk`` from
``u_gate`` (``gmb_clock_gate``). Its enable is high while an IQ token is in
any of stages 0 to 8, and the wrapper forces it on while reset is asserted.
An RF-only window, a dropped record and the time between windows give
``iq_clk`` no edge, and an isolated IQ token gives it nine edges. Every
register of a stage loads only when a token enters it. The emit count and
the two event counts leave the gated registers qualified by the stage
valids of the free clock, so they are zero while the gate is closed.

A reset clears the open and held flags, the stage valids, the queue indexes,
the output valid and the two counts. Tokens presented while ``i_rst_n`` is
low are not captured. Settings, header fields, stage data and accumulators
have no reset.

A record is held from its capture edge until the cycle after its last entry
was presented in the output register. ``o_bank_hold[b]`` is the OR over the
held records whose ``bank`` setting is ``b``. It is formed from registers, so
it rises in the cycle after the first token was presented at the input. The
window of that token is in flight then, so its bank is already locked.

With ``LANE_GATE = 1`` every register of the lane that runs on the free
clock above runs on ``lane_clk`` instead, from ``u_lane_gate``. Its enable
is the token valid at the input, or any held record, stage valid, queue
entry, output valid or nonzero count, so the gate passes the edge that
captures a first token and stays open until the lane is empty. Lane 1 takes
no edge in a four-line transmit. The accumulators of records 6 and 7 run on
``g_upper_clock.upper_clk`` of ``gmb_iq_filter``, gated from ``iq_clk`` and
enabled while the low or high half stage holds a token of those records, so
the accumulators of a four-line bank (records 0 to 5) are clocked as in
release 1.1. Each record's accumulators sit in a block of their own
(``g_record_acc``), and ``acc_low_i`` to ``acc_high_q`` are the views of all
records that the record select and the bound checker read.

7 Assertions
============

The modules carry the concurrent assertions in the next table. They are
disabled in reset.

.. table:: Assertions

   ================================= ================= ==============================================
   Assertion                         Module            Property
   ================================= ================= ==============================================
   ``a_record_in_range``             ``gmb_iq_demod``  record 0 to 5
   ``a_first_finds_record_closed``   ``gmb_iq_demod``  a first token finds its record closed
   ``a_not_reopened_while_held``     ``gmb_iq_demod``  no first token for a record still in the unit
   ``a_token_of_open_record``        ``gmb_iq_demod``  any other token finds its record open
   ``a_first_at_sample_zero``        ``gmb_iq_demod``  a first token carries sample 0, unless dropped
   ``a_dropped_alone``               ``gmb_iq_demod``  ``DROPPED`` only on a first and last token
   ``a_sample_in_window``            ``gmb_iq_demod``  ``n < W``
   ``a_last_at_window_end``          ``gmb_iq_demod``  last exactly at ``n = W - 1``
   ``a_iq_length_divisible``         ``gmb_iq_demod``  ``W`` a multiple of ``D`` in an IQ record
   ``a_fixed_latency``               ``gmb_iq_demod``  a token in stage 0 is in stage 8 eight cycles
                                                       later with the same record
   ``a_iq_first_emits_open_only``    ``gmb_iq_demod``  the first IQ token emits no output
   ``a_tail_at_last_token``          ``gmb_iq_demod``  four or five outputs exactly at the last token
   ``a_output_of_held_record``       ``gmb_iq_demod``  every output belongs to a held record
   ``a_output_open_first``           ``gmb_iq_demod``  an open entry carries data only in RF
   ``a_sample_below_phase_range``    ``gmb_iq_mixer``  ``n < 16384``
   ``a_product_in_range``            ``gmb_iq_mixer``  mixer products below ``2^40``
   ``a_phase_held``                  ``gmb_iq_mixer``  stage 1 unchanged after a cycle without a
                                                       token in stage 0
   ``a_lookup_held``                 ``gmb_iq_mixer``  stage 2 unchanged after a cycle without a
                                                       token in stage 1
   ``a_parts_held``                  ``gmb_iq_mixer``  stage 3 unchanged after a cycle without a
                                                       token in stage 2
   ``a_mixed_held``                  ``gmb_iq_mixer``  stage 4 unchanged after a cycle without a
                                                       token in stage 3
   ``a_records_in_range``            ``gmb_iq_filter`` records of the accumulator stages 0 to 5
   ``a_first_emits_nothing``         ``gmb_iq_filter`` emit count 0 at a first token
   ``a_emitted_in_range``            ``gmb_iq_filter`` every emitted branch has ``0 <= m < M``
   ``a_added_to_started_output``     ``gmb_iq_filter`` a term that does not replace adds to a slot
                                                       started in the same record
   ``a_emitted_output_started``      ``gmb_iq_filter`` an emitted slot was started
   ``a_replaced_output_not_started`` ``gmb_iq_filter`` a replacing term finds its slot free
   ``a_coeff_held``                  ``gmb_iq_filter`` coefficient copies of stage 4 unchanged after
                                                       a cycle without a token in stage 3
   ``a_parts_held``                  ``gmb_iq_filter`` partial products of stage 5 unchanged after a
                                                       cycle without a token in stage 4
   ``a_push_count_bound``            ``gmb_iq_queue``  at most five entries per cycle
   ``a_never_overflows``             ``gmb_iq_queue``  at most 32 entries
   ``a_count_matches_indexes``       ``gmb_iq_queue``  count equals write index minus read index
   ``a_wait_bound``                  ``gmb_iq_queue``  an entry leaves at most 32 cycles after it was
                                                       written
   ``a_head_record_in_range``        ``gmb_iq_queue``  popped record 0 to 5
   ``a_open_carries_no_output``      ``gmb_iq_queue``  an open RF entry has no Q value or saturation
   ``a_lane_ops_in_range``           ``gmb_iq_events`` at most eight operations per lane and cycle
   ``a_lane_sat_in_range``           ``gmb_iq_events`` at most ten saturated values per lane and cycle
   ================================= ================= ==============================================

Together ``a_fixed_latency`` and ``a_wait_bound`` give the bound of the
specification: every entry is in the output register within 41 cycles of
its token's capture edge.

8 Timing
========

The unit alone was synthesized at the slow corner against the block's
constraints with ``make synth SYNTH_TOP=gmb_iq_demod
SYNTH_LIST=rtl/gmb_bf64.f``. The next table gives the result on the sources
of this document.

.. table:: Synthesis of the unit at 2,778 ps

   ========= ============= ================ ===================================================
   Cells     Worst slack   Placed estimate  Worst path
   ========= ============= ================ ===================================================
   56,759    360.5 ps      216 ps           stage bit ``token_r[6]`` through the low
                                            accumulator add to ``s7_emit_low_q_r``
   ========= ============= ================ ===================================================

These figures are of the released sources with one lane of six records.
The lanes of eight records with their lane and accumulator gates have not
been synthesized.

No path of the unit misses the clock, and no port path is among the five
worst endpoints. The unit has 10,406 registers, of which 432 are the extra
coefficient copies of stage 4. Inside the builds the unit is not among the
five worst endpoints of either build (Timing at 360 MHz, section IQ
demodulator).

With one register per coefficient, the register drove the recoding of the
four multipliers of its I and Q terms, and the small build missed the
clock by 55.1 ps on that fan-out. An earlier version with each product
formed whole (24 by 18 and 25 by 18 bits) missed the clock by up to 136 ps
on the multipliers, which is why every product is split into partial
products.

9 Readings of the specification
===============================

Where the specification leaves a choice, the unit takes the reading in the
next table.

.. table:: Readings

   ============================================== ==================================================================
   Question                                       Reading
   ============================================== ==================================================================
   settings and ``W`` of a later token            those kept from the record's first token, the token's own ignored
   a dropped record                               a token with ``first``, ``last`` and ``DROPPED``, any ``iq``
   header fields of an open entry                 read from the record table when the entry leaves the queue
   value of an open entry                         0, and ``value_q`` 0 for every RF entry
   header outputs between open entries            hold the last open entry's fields
   cycle of the operation count                   stage 3 of the token, registered, so 4 cycles after capture
   cycle of the saturation count                  stage 8 of the token, registered, so 9 cycles after capture
   phase of samples at or above 16,384            not reached, ``n`` is taken as 14 bits
   ============================================== ==================================================================
