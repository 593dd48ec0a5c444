.. ============================================================================
.. output.rst  Cascade, corrector and output DMA
.. ============================================================================

===========================================
Output Path: Cascade, Corrector and DMA
===========================================

1 Design
========

The output path starts at the slice accumulators and ends at the host ring.
One ``gmb_cascade_node`` per slice adds its slice's partial sums to a chain
of group tokens, each holding the tag, the group index and the running sums
of four lines. The last node feeds ``gmb_corrector``, which applies the
per-line depth gain, or in overlap mode combines each line with the stored
line of the previous transmit, and hands one corrected sample per cycle to
``gmb_output_dma``. The DMA packs each line into 16-byte beats, stages them
in a line FIFO and writes line records into the host ring through the AXI4
write channels. Arithmetic, ring layout and header fields are those of the
design and interface specifications. This document gives the structure,
the interfaces between the three units and the choices that the
specifications leave open.

.. table:: Modules

   ========================== ================================================
   Module                     Contents
   ========================== ================================================
   ``gmb_cascade_node``       partial queue, token generator (head), adder
   ``gmb_artifact_corrector`` ``gmb_corrector`` and ``gmb_line_store`` side by side
   ``gmb_corrector``          input FIFO, entry order, header fields, window done, wide clock
   ``gmb_corrector_plan``     deadline queue, window plans, stored-line and group fields
   ``gmb_corrector_cache``    gain and depth-weight table cache, table and upper gain ports
   ``gmb_corrector_lane``     five-stage gain, overlap and compounding pipeline of one lane
   ``gmb_line_store``         compounding store RAM, word assembly, orphan flush, gate of the store's wide clock
   ``gmb_output_dma``         submodules, line FIFO, idle flag
   ``gmb_dma_allocator``      slots and contexts of both lanes, fit limits
   ``gmb_dma_input``          one lane's record state, rounding, packing stage
   ``gmb_dma_contexts``       record contexts, header beats, producer, events
   ``gmb_dma_packer``         one line's sample-to-beat packer
   ``gmb_dma_line_fifo``      line FIFO banks, regions and their context lists
   ``gmb_dma_planner``        burst and header planning, issue order
   ``gmb_dma_writer``         AW and W slices, job and response queues, W FIFO
   ========================== ================================================

The line store is a module of its own beside the corrector's logic.
``gmb_artifact_corrector`` places the two side by side and joins them by
ports, with no change of function or latency, and is laid out as one unit,
so every path across that border is timed in its layout (Layout of the
Units).

2 Cascade node
==============

2.1 Operation
-------------

A node keeps a queue of two group tokens from its slice, each with the tag,
the group index and four partials. ``o_acc_stop`` is the queue's full flag.
A chain token whose sample the slice owns waits until the queue head carries
the same tag and group, adds the head's four partials to its four values in
one cycle and pops the head. A token whose sample the slice does not own
passes unchanged. The owned range starts at the wake sample latched for
window ``i_window_id`` at ``i_wake_valid``. A wake sample of ``NEVER_WAKE``
owns no sample. On ``i_abandon`` the node drops its queued group tokens and
sets the wake sample of window ``i_abandon_id`` to ``NEVER_WAKE``, so the
remaining tokens of that window pass unchanged. The value register loads
for every offered token while the output is free, to keep the tag compare
off its enable. Each queue entry keeps its own ownership in a register,
judged by the wake samples of the next cycle, and the add is selected by
the head's ownership and the tag compare alone. The assertion
``a_head_owned`` ties that register to the wake samples.

The head node creates the tokens. At ``i_record_valid`` without ``i_skip`` it
takes ``G`` from ``i_line_mode`` (1, 2 or 4 for four, eight and sixteen
lines) and produces ``G W`` group tokens in the order of sample, then group,
at most one per cycle and those of sample ``n`` no earlier than the tick of
period ``n + L + 2`` (Design Specification, Cascade pacing). The period is
counted from the record pulse, which comes in period 240. A window behind a
later record pulse is no longer paced. A window that starts while the
previous one still has tokens to create waits in a pending register, which
holds one window with its own ``G``. The last flag is set on every group of
sample ``W - 1``.

Every other node takes the token straight from the output register of the
node before it, so each node adds one cycle of latency. A token that the
node cannot take in its cycle is parked in a one-entry skid register, and
``o_chain_stop`` is the registered flag of that register, so no stop travels
combinationally along the chain.

The corrector of this tree still takes line tokens. ``gmb_top`` therefore
offers each group token of a four-line bank to it as lines 0 to 3 in
consecutive cycles, line 0 in the cycle in which the token arrives, and
holds the last node's output until line 3 is taken. The corrector sees the
lines of a sample in the cycles of the released chain. Only four-line banks
reach the slices and the head in this tree (``i_line_mode`` is tied to
four lines in ``gmb_top``), and the assertion ``a_adapter_four_line`` checks
that every token at the adapter is group 0.

2.2 Tag mismatch
----------------

A mismatch is an owned token that meets a queue head with another tag or
group. The node raises ``o_tag_error_event`` with ``o_tag_error_window``
(the token's window) for the window control, and the assertion
``a_tag_match`` fails. To keep the chain moving, a head from another window,
or whose sample and group come at or before the token's in the order of
sample, then group, is discarded. A later head lets the token pass
unchanged.

.. table:: Cascade node ports beyond the slice and chain handshakes

   ======================== ===== ============ ================================
   Port                     Dir   Width        Description
   ======================== ===== ============ ================================
   ``i_window_id``          in    2            window of the record deadline
   ``i_record_valid``       in    1            pulse at the record deadline
   ``i_skip``               in    1            window is skipped, no tokens
   ``i_line_mode``          in    2            ``LINE_MODE`` of the window's bank, read by the head at the record pulse
   ``i_length``             in    15           ``W``
   ``i_wake_sample``        in    15           first owned sample
   ``i_wake_valid``         in    1            loads ``i_wake_sample`` for window ``i_window_id``
   ``i_abandon``            in    1            the slice abandons window ``i_abandon_id``
   ``i_abandon_id``         in    2            window of the abandonment
   ``i_tick``               in    1            period tick
   ``o_tag_error_event``    out   1            mismatch pulse
   ``o_tag_error_window``   out   2            window of the mismatch
   ======================== ===== ============ ================================

3 Corrector
===========

3.1 Gain cache
--------------

Tokens enter a 16-entry FIFO. A token is taken when the cache holds the
points ``k`` and ``k + 1`` of its window's gain tables. At the first token
of a window the cache loads both points of all four lines, eight reads of
the table port, which takes ten cycles. An overlap window has one
``DEPTH_WEIGHT`` table for all lines, so its cache reads each point once and
fills every line with it (two reads per load, one per prefetch). While one segment of 256 samples is
used, the point ``k + 2`` is prefetched, so a segment change does not stall.
The last token of a window empties the cache. The FIFO absorbs the load at
the start of a window, and ``o_chain_stop`` is its full flag, which stays low
when the chain delivers at its specified rate.

The cascade head creates at most four tokens per period, whether or not a
slice owns the sample. A flush takes two entry cycles per period, so tokens
and flush together need six of the nine cycles of a period, and a backlog
drains. The deepest queue comes at the start of a window whose early samples
no slice owns: its tokens can arrive from the record deadline on, eight back
to back across a period boundary, while the table load takes ten cycles and
the window's tokens wait for the first flush sample. A token that must wait
for the flush to read a store word waits for at most one word, because the
flush then runs without its period pace. ``paced_flush_unowned`` drives
exactly this case and measured a deepest queue of 8 of the 16 entries, with
the chain never stopped (``make test``).

.. table:: Table read port (to the registers)

   ================== ===== ======= ==============================================
   Port               Dir   Width   Description
   ================== ===== ======= ==============================================
   ``o_table_req``    out   1       read request
   ``o_table_bank``   out   1       bank of the window (``descriptor.bank``)
   ``o_table_addr``   out   9       ``65 l + k`` for ``GAIN[l][k]``
   ``i_table_data``   in    17      data, one cycle after the request
   ================== ===== ======= ==============================================

3.2 Pipeline
------------

Every sample passes the same five stages whatever the mode: table step and
entry, step times fraction, interpolated weight with the product operands,
the split products, and their rounded sum, followed by saturation to 24
bits in the output register. In gain mode the operands are ``V`` cut at bit
14 and the gain. The low product is formed in two parts, on the weight bits
below and above bit 9, and the addend of overlap mode is added to the high
product in the same stage. The result equals the formula of the design
specification, because the low product is added before the 14-bit shift. The multiplier
operands and the step product are held for samples that need no weight, so
the multipliers do not toggle for them.

3.3 Overlap mode
----------------

At the record deadline of every accepted window, skipped or not, the window
control pulses ``i_record_valid`` with ``i_window_id`` and ``i_skip``. The
corrector queues these events and turns each into a plan for the window once
the previous window has left the corrector and no flush is running. The plan
applies the partner rule of the design specification to the descriptor and
record of the window and to the fields kept with the store (transmit, frame,
``FORMAT``, length, line sines 2 and 3 and status). The stored lines count only
once the window that wrote them has left, so a plan always sees its
predecessor's store. A skipped window never has its own lines, so it flushes
whatever is stored.

The table cache loads ``DEPTH_WEIGHT`` (table addresses 260 to 324) instead
of the gains for an overlap window. Each sample of the window is then handled
as in the next table.

.. table:: Samples of an overlap window

   ========================= ================================================ ===========================
   Line                      Output                                           Status added
   ========================= ================================================ ===========================
   0, 1 with a partner       ``sat_24((v A + (32768 - v) B + 16384) >>> 15)`` stored status, ``COMBINED``
   0, 1 without a partner    ``sat_24(V)``                                    ``NO_PARTNER``
   2, 3 of the last transmit ``sat_24(V)``                                    ``NO_PARTNER``
   2, 3 otherwise            written to the store, no output                  none
   ========================= ================================================ ===========================

The combined line is computed as ``B + ((v (A - B) + 16384) >>> 15)``, which
is exact because ``32768 B`` is a multiple of ``2^15``. The 25-bit difference
is cut at bit 15, so both partial products stay within 17 by 15 bits and 18
by 13 bits. The header carries ``mode[0] = 1`` and direction ``2 t + line``.

The store is one ``gmb_ram_1rw`` of 4,096 words of 192 bits. Word ``n >> 2``
holds depth ``n mod 4`` of stored line 2 in bits ``48 (n mod 4) + 23 : 48 (n
mod 4)`` and of line 3 in the next 24 bits. All accesses of a window's
samples are made from the first pipeline stage, so they never meet in one
cycle:

* the line 0 sample of depth ``4 g`` of a window with a partner reads word
  ``g``, and the RAM holds its read data for the next four depths;
* lines 2 and 3 of a storing window are gathered in a register, and the line
  3 sample of depth ``4 g + 3`` writes word ``g``, after its read in the same
  window.

The RAM is enabled only for these accesses and for the flush reads, so a
window in gain mode leaves it idle unless it flushes. Per window of ``W``
samples a partner window reads ``W / 4`` words, a storing window writes
``W / 4`` words, and a flush reads ``W / 4`` words.

3.4 Orphan flush
----------------

A plan whose window finds stored lines that are not its partner starts the
flush. The flush reads one word every four samples, whenever the first
stage makes no access, and emits sample ``m`` of stored line 2 and then of
line 3 once ``m`` periods of nine cycles have passed since the plan. Flush
samples enter the pipeline ahead of tokens, as pass-through entries, and go
out as records 4 (line 2) and 5 (line 3) with the header fields and status
kept with the store and ``NO_PARTNER``. Three rules order the flush against
the window's own tokens:

* no token of the window enters the pipeline before sample 0 of both stored
  lines, so the orphans take their ring slots first, line 2 before line 3;
* the token that would write store word ``g`` waits until the flush has read
  the old word ``g``;
* while such a token waits, the flush emits without waiting for its period
  pace, so the wait lasts at most one word.

With tokens at the rate of the cascade, which start 34 periods after the
record deadline, neither wait occurs.

A plan that stores lines 2 and 3 also keeps, beside the fields of section
3.3, ``IQ_ENABLE``, ``DECIMATION`` and ``IQ_PHASE_INC`` of the window's bank
and ``i_bank_gen``, which at the plan is the window's generation. Flushed
samples carry these settings with the kept ``FORMAT`` and the bank of the
flushing window, whose ``IQ_COEFF`` table a flushed IQ line reads. A bank
rewritten after its window has left therefore changes no stored line.

The stored lines are dropped instead of flushed when either of two rules
holds at the plan of the flushing window:

* the stored length differs from the window's length;
* the kept ``IQ_ENABLE`` is set and the kept generation differs from
  ``i_bank_gen``, because the coefficients of the stored window's bank may
  have been rewritten.

A stored RF line is flushed whatever the generation. A drop reads nothing
and emits one sample (value 0, index 0) per stored line, flagged first and
last, with ``DROPPED`` added, at the start of the flush and so before any
token of the window. The DMA takes such a sample as a record without data
and with the stored length (section 4.1).

A flush runs ``W`` periods from the record deadline and is therefore over
before the window's timeline ends. A window can carry six records: four of
its own in gain mode or as the last transmit, and two orphans.

The corrector takes the window control signals in the next table.

.. table:: Window control ports of the corrector

   ===================== === ================ ==============================================================
   Port                  Dir Width            Description
   ===================== === ================ ==============================================================
   ``i_record_valid``    in  1                record deadline of the newest window
   ``i_window_id``       in  2                its window identifier
   ``i_skip``            in  1                the window forms no lines
   ``i_desc[w]``         in  ``descriptor_t`` descriptor of window ``w``
   ``i_record[w]``       in  ``record_t``     record of window ``w``
   ``i_status[w]``       in  8                status of window ``w``, read at a line's last sample
   ``i_format[b]``       in  1                ``FORMAT`` of bank ``b``
   ``i_tx_per_frame[b]`` in  13               ``TX_PER_FRAME`` of bank ``b``
   ``i_iq_bank[b]``      in  ``iq_bank_t``    ``IQ_ENABLE``, ``DECIMATION`` and ``IQ_PHASE_INC`` of bank ``b``
   ``i_bank_gen``        in  16               ``BANK_GEN``, the count of bank swaps
   ===================== === ================ ==============================================================

3.5 Readings of the specification
---------------------------------

Where the specifications leave a choice, the corrector takes the reading in
the next table.

.. table:: Readings in overlap mode

   ======================================================== ==============================================================================
   Question                                                 Reading
   ======================================================== ==============================================================================
   status kept with the store                               the stored window's ``MISSING_SAMPLE``, ``WINDOW_FAULT`` and ``TAG_ERROR`` when its last token leaves
   transmit ``t - 1`` for ``t = 0``                         none, the transmit index does not wrap
   transmit after the frame's last, no frame start          no partner, the frame's last stored nothing
   order of ring slots                                      orphans before the window's own lines, line 2 before line 3
   frame, length and ``FORMAT`` of an orphan record         those of the stored window, ``FORMAT`` taken when the window's plan stores its lines
   generation of a window                                   ``i_bank_gen`` at the window's plan
   sample index of a dropped orphan                         0
   orphan dropped on a length or generation mismatch        counts in ``CNT_LINE_DROP`` and raises ``LINE_DROP``
   ``DEPTH_WEIGHT`` above 32,768                            enters the formula as stored (17 bits)
   skipped window                                           flushes the store, has no done pulse
   ======================================================== ==============================================================================

The stored status is taken when the window's last token leaves, which is
after the window stops recording, because the cascade creates the tokens of
sample ``W - 1`` no earlier than period ``W + L + 1``. Tag mismatches of the
window are reported before its last token reaches the corrector.

3.6 Interface to the DMA
------------------------

The corrector delivers at most one sample per cycle and the DMA never
stops it. The sample index and the settings are valid with every sample,
and the other header fields with the first and the last sample of a line.
The settings of a window's own lines are read from the window's bank as
each sample leaves, which the bank lock keeps stable, and those of flushed
lines are the copy kept with the store (section 3.4). The status of a
line's last sample holds its window's status at that time. Because line 0
of the last sample leaves before a tag mismatch on line 3 of that sample
can be reported, a record of one of the window's own lines (records 0 to 3)
takes the window status again, through
``i_window_status`` and ``line_window``, in the cycle after the window
control sets ``i_window_final`` for its window, and its header is not issued
before that. The context copies the status once, when it sees the flag
rise, and never reads ``i_window_status`` again. The flag stays set until the identifier is reused, which
happens only after the window's last token has left and four triggers later,
so the record cannot miss it, and a later window's status cannot reach it
however long the header waits for memory. Orphan records keep the status
that the corrector stored with them and do not wait.

.. table:: Corrector to DMA

   ====================== ======= ================================================================
   Signal                 Width   Meaning
   ====================== ======= ================================================================
   ``line_valid``         1       one sample
   ``line_record``        3       line 0 to 3, or 4 and 5 for stored lines 2 and 3
   ``line_first``         1       sample 0 of the line
   ``line_last``          1       sample ``W - 1`` of the line
   ``line_sample``        15      sample index ``n``, or ``m`` of a flushed line
   ``line_value``         24      ``out_l(n)``
   ``line_settings``      21      settings ``iq``, ``decim``, ``phase_inc``, ``format16``, ``bank``
   ``line_format16``      1       ``format16`` of ``line_settings``, 1 for 16-bit samples
   ``line_window``        2       window of the line, for records 0 to 3
   ``line_frame``         16      frame number
   ``line_tx_index``      12      transmit index
   ``line_number``        2       line of the transmit
   ``line_overlap``       1       header ``mode[0]``
   ``line_direction``     16      header direction
   ``line_angle``         16      sine of the line
   ``line_length``        15      ``W``
   ``line_status``        8       status of the line, valid with the last sample
   ====================== ======= ================================================================

``o_window_done`` pulses with ``o_window_done_id`` when the line 3 token of
the window's last sample leaves the corrector. A skipped window has no done
pulse.

3.7 Lanes and compounding
-------------------------

The chain delivers group tokens, which wait in the 16-entry input FIFO.
Its storage sits on the gated clock ``input_clk``, enabled by a push or a
pop, because a group token is 128 bits wide. An entry counter splits the
head token. In a four-line bank it hands lines 0 to 3 to lane 0 one per
cycle, under the same waits as the released line tokens, and pops the FIFO
with line 3. In 8- and 16-line banks it hands two line pairs to both lanes
and pops with the second. The cache gives each lane its own line's points,
lines 0 to 3 from the released registers and lines 4 to 15 from registers
loaded through the upper gain port.

Each lane is one ``gmb_corrector_lane``. Lane 0 is the released pipeline
with the compounding add, and lane 1 (parameter ``COMBINE = 0``) has no
overlap weighting. A gain sample of a window that reads the store carries
the partial in its addend register from the second stage on, and the last
stage adds it only when the sample continues the group. A flushed partial
leaves with the same sample in place of the own line, from that register.

The store is four ``gmb_ram_1rw`` instances of 4,096 x 192, ``g_part[p]``,
and overlap lines use ``g_part[0]`` with the released addresses. Group
words are read from lane 0's first stage, the partial of each lane is
taken from the read data in the second stage, and the saturated results
of both lanes are gathered from the last stage into six slots. The last
pair moves the word into the write register, which writes it in the first
cycle that has no read, the next or the one after.

Lane 1, the output register of lane 1, the upper cache registers, the word
registers and the plan and group fields of 8- and 16-line windows run on
``wide_clk`` from ``u_wide_gate``. Its enable is the plan of such a window,
that window while it is open, and any valid of lane 1, the write register
or the dropped partials.

The plan decides at each deadline what the window does with the store, as
the specification gives: continue, flush, drop or discard a stored group,
or discard stored overlap lines. It keeps the group's fields and replaces
them when the storing window leaves, so a flushing window still reads the
stale group's fields for its records. A plan waits for the orphan flush,
the dropped partials and the write register as well as for the previous
window.

4 Output DMA
============

4.1 Records and slots
---------------------

The DMA takes one token per cycle from the IQ demodulator and never stops
it. A record starts with its open token, which takes the next slot and a
record context and carries the record's header fields, format and IQ
settings. An RF record opens with its first sample. An IQ record opens with a
token that carries no sample, and its ``M`` outputs follow as data tokens
with ``I`` and ``Q``. The DMA takes the header fields and settings from the
open token only and the status from the last token. The line input is
listed in the next table.

.. table:: Line input of the DMA

   ====================== ===== ======= ==================================================
   Port                   Dir   Width   Description
   ====================== ===== ======= ==================================================
   ``i_line_valid``       in    1       one token
   ``i_line_record``      in    3       record 0 to 5
   ``i_line_open``        in    1       first token of the record, allocates its slot
   ``i_line_data``        in    1       the token carries a sample
   ``i_line_last``        in    1       last token of the record
   ``i_line_value``       in    24      RF sample or ``I``
   ``i_line_value_q``     in    24      ``Q``, zero in RF records
   ``i_line_saturated``   in    1       ``I`` or ``Q`` of this output saturated
   ``i_line_format16``    in    1       16-bit samples, with ``i_line_open``
   ``i_line_iq``          in    1       IQ record, with ``i_line_open``
   ``i_line_decim``       in    2       decimation code ``c``, with ``i_line_open``
   ``i_line_window``      in    2       window of the line, with ``i_line_open``
   ``i_line_frame``       in    16      frame number, with ``i_line_open``
   ``i_line_tx_index``    in    12      transmit index, with ``i_line_open``
   ``i_line_number``      in    4       line of the transmit, with ``i_line_open``
   ``i_line_overlap``     in    1       header ``mode[0]``, with ``i_line_open``
   ``i_line_direction``   in    16      header direction, with ``i_line_open``
   ``i_line_angle``       in    16      sine of the line, with ``i_line_open``
   ``i_line_length``      in    15      ``W``, with ``i_line_open``
   ``i_line_status``      in    8       status of the record, with ``i_line_last``
   ``i_line_fields``      in    13      ``lane_fields_t``, with ``i_line_open``,
                                        ``incomplete`` with ``i_line_last``
   ====================== ===== ======= ==================================================

Every input in the table is an array of two, element ``k`` for lane ``k``
(Design Specification, Back-end lanes). In a four-line bank only lane 0
carries tokens.

``gmb_dma_allocator`` keeps 32 contexts as a ring and counts those in use.
A record of a four-line bank (``lines = 0``) finds the released limit when
eight are in use, and a record of an 8- or 16-line bank when all 32 are.
When both lanes open a record in one cycle, lane 0 takes the next slot and
context and lane 1 the ones after. The next three slots and their page
offsets are kept in registers, so two allocations need no add in series.
A line that finds no free slot, or the context limit of its mode, is dropped
whole. Nothing is written and ``o_line_drop_event`` pulses. Contexts are
allocated and published in order, so a context also holds the slot's
completion bit. A record whose header and data do not fit its slot gets a
context with ``NO_FIT`` and no data, and it also counts as a dropped line.
The fit is judged on the data bytes of the record's own format, so an IQ
record is judged at its IQ size. The data bytes must be at most
``2^RING_SLOT_SHIFT - 32``. The DMA keeps this limit as the longest ``W`` of
each of the four formats at ``D = 1``, taken into registers with the ring
geometry, and shifts the IQ limits left by ``c``, which is exact because
``W`` is a multiple of 8. The allocation therefore compares ``W`` with one
of these limits and needs no multiply. A record that arrives as a single open token with
``last`` and ``DROPPED`` takes a slot and a context but writes no data. Its
header carries ``samples = 0`` and it counts as a dropped line. The
corrector sends such records for stored lines dropped at the flush.

4.2 Packing and line FIFO
-------------------------

Each lane record has a packer and a region of 42 beats in the line FIFO,
1,024 rows of 128 bits in four ``gmb_ram_1rw`` of 256 x 128. Region ``r``
belongs to record ``r mod 8`` of lane ``r >> 3`` and covers rows
``512 (r >> 3) + 42 (r mod 8)`` to 41 rows after that, so a four-line bank
uses rows 0 to 251 of bank 0 (``u_line_fifo``) alone, and lane 1 writes only
banks 2 and 3 (``g_wide_bank``). Each lane has its own write and carry
registers, and a read takes its bank in a cycle without a write to it.
Lane 1's input stage, packers and write stage run on ``lane1_clk``, the
packers of records 6 and 7 of lane 0 on gates of their own, and the
contexts in four groups of eight on ``group_clk``, each enabled only in a
cycle with an event of its own. The input stage rounds the values of a 16-bit
record and hands the packer the bytes of one sample in memory order, 3, 2, 6
or 4 bytes in RF24, RF16, IQ24 and IQ16. The packer places them after the
bytes already in its beat and carries any bytes past the beat into the next
one. A completed beat is written to its region in the next cycle. Writes
take the RAM port first, and reads use the free cycles.

The last output of an IQ24 record with ``M mod 8`` equal to 3 or 6 runs two
or four bytes past its beat, so its token completes two beats. The second
one, the carry beat, takes the next row of the region at once and waits in a
carry register for a cycle in which no other beat is written. The two
outputs before such a last token complete no beat, and the IQ demodulator
hands the tail outputs of a record on in consecutive cycles, so the carry
register is empty whenever a carry beat arrives. The assertion
``a_carry_register_free`` checks this rule.

A line is dropped when a beat completes and its region already holds 42
beats, or when a carry beat finds 41. The context takes ``DROPPED``, later
tokens are discarded, the beats already in the region are still written,
and the header carries ``samples = 0``. A region can hold beats of a record
and of the next record of the same index, so a region is a linked list of
contexts.

Tokens of one record can arrive in consecutive cycles. The tail of an IQ
record gives up to five in a row. Every piece of per-record state is
therefore read and written in the same cycle, or forwarded, as the next
table shows.

.. table:: Per-record state under back-to-back tokens

   ============================= ============= ==========================================================
   State                         Stage         Handling
   ============================= ============= ==========================================================
   record flags, format, context input         read and written in one cycle
   discard flag                  packing       an overflow discards the next token of its record at once,
                                               and the open of the next record of that index wins over it
   beat, phase and close flags   packing       read and written in one cycle
   region count and pointer      packing       one or two rows reserved in one cycle
   context counters, status      packing       read and written in one cycle
   ============================= ============= ==========================================================

4.3 Header
----------

The context keeps the header fields of the open token together with ``iq``
and the decimation code. It keeps ``SATURATED`` beside its eight status
bits, set by every data token of the record whose ``i_line_saturated`` is
high, also after a drop. The header carries ``samples = W >> c`` for an IQ
record, ``W`` for an RF record and 0 with ``DROPPED`` or ``NO_FIT``. The
decimation code in the ``iq`` byte is zero for an RF record.

4.4 Bursts
----------

A planner computes, for the oldest context of every region, the next burst:
up to 16 beats, ending at the next 4 KB boundary, and shorter only at the
end of the record. A region issues when it holds the whole burst. A header
is issued once every data burst of its record has its response. Headers go
first, then regions in order of their index. Every burst is INCR on
``awid = 0``. Write data follows the address order through a four-beat W
FIFO. Up to 16 bursts can wait for a response.

The address and data channels each end in a register slice
(``gmb_skid_slice``), an output register with one skid entry. The planner
sees a ready taken from the skid flag alone, and the W FIFO is read while
the skid entry is empty, so ``awready`` and ``wready`` steer only their own
slice and reach no queue, planner or context. A burst
address or data beat leaves one cycle after it enters the slice when the
port is ready. A write response is registered at the port and pops the
response queue in the next cycle, which needs no skid because ``bready``
is never low out of reset.

4.5 Completion and publication
------------------------------

Responses arrive in order. A data response with ``SLVERR`` or ``DECERR``
sets ``BUS_ERROR`` in the context. A header response completes the context,
and an error response on it pulses ``o_header_error`` with the slot. Both
errors pulse ``o_bus_error_event``. The producer index advances over
complete contexts from the oldest one, one slot per cycle, with a
``o_record_done`` pulse per slot.

.. table:: Ring and status ports of the DMA

   ========================== ===== ======= ===========================================
   Port                       Dir   Width   Description
   ========================== ===== ======= ===========================================
   ``i_ring_base``            in    40      ``RING_BASE``, bits 11:0 ignored
   ``i_ring_slots``           in    16      ``RING_SLOTS``
   ``i_ring_slot_shift``      in    5       ``RING_SLOT_SHIFT``, 12 to 16
   ``i_ring_consumer``        in    16      ``RING_CONSUMER``
   ``i_ring_clear``           in    1       geometry written, clears both indexes
   ``i_window_status[w]``     in    8       status of window ``w``
   ``i_window_final``         in    4       bit ``w``: status of window ``w`` is final
   ``o_ring_producer``        out   16      ``RING_PRODUCER``
   ``o_dma_idle``             out   1       no record open, nothing outstanding
   ``o_record_done``          out   1       one pulse per published slot
   ``o_line_drop_event``      out   1       one pulse per dropped line
   ``o_bus_error_event``      out   1       one pulse per error response
   ``o_header_error``         out   1       header write failed
   ``o_header_error_slot``    out   16      its slot
   ========================== ===== ======= ===========================================

``o_axi_bready`` follows ``i_rst_n`` directly, so it is low in reset and high
from the first cycle after it. ``i_ring_clear`` must only be asserted while
``o_dma_idle`` is high. The DMA takes the ring base, the slot size and the
fit limit into registers in reset and on ``i_ring_clear``, and follows the
page of the next slot with one add per allocation, so no port path reaches
the context registers. The registers accept a geometry write only while no
window is in flight, so the ports do not change between those two events.

5 Verification
==============

Four unit test files run under ``make test``. Their expected values come
from Python models written from the specifications, never from the RTL.

.. table:: Unit tests

   ==================================================== =====================================================
   Test                                                 What it checks
   ==================================================== =====================================================
   ``test_output_dma`` records_exact                    both formats, odd beat counts, 4 KB crossings,
                                                        random AW, W and B backpressure, every byte,
                                                        line FIFO enabled twice per data beat, never idle
   ``test_output_dma`` ring_wrap                        five-slot ring wrapping with a host consumer
   ``test_output_dma`` held_over_four_triggers          W = 256, responses of window A held about 19,000
                                                        cycles while B to E are accepted, E reusing A's
                                                        identifier with a missing beat, A's headers with
                                                        A's status, B dropped on overflow
   ``test_output_dma`` format_fixed_at_first_sample     ``FORMAT`` rewritten while records are open and
                                                        draining, format and length kept from the first
                                                        sample
   ``test_output_dma`` geometry_change                  new base, slot size and slot count taken with the
                                                        clear pulse, records from slot 0 at the new base
   ``test_output_dma`` ring_full_drops                  lines without a free slot are written nowhere
   ``test_output_dma`` no_fit                           ``NO_FIT`` headers and no data
   ``test_output_dma`` bus_errors                       ``BUS_ERROR`` flag, header error slot, progress
   ``test_output_dma`` overflow_drops                   W stall of 4,000 cycles drops whole lines
   ``test_output_dma`` reset_mid                        reset in mid-window, ``bready`` after reset
   ``test_output_dma`` late_window_status               window status set after the lines' last samples,
                                                        headers held until the status is final, taken by
                                                        every header, the status of another window not taken
   ``test_output_dma`` stall_spans_window_reuse         write responses held over six windows, identifiers
                                                        of the first two reused with other statuses while
                                                        their headers wait, each header with its own status
   ``test_cascade_corrector``                           three nodes and the corrector, three windows,
                                                        a skipped window, gain and saturation
   ``test_cascade_corrector`` partials_ahead_of_chain   later nodes offer partials every cycle, ahead of
                                                        the head's tokens, so their queues fill
   ``test_cascade_corrector`` wake_of_own_window        the next window publishes while the first one's
                                                        tail is in the chain, node 2 waking past every
                                                        sample of the first, which still takes node 2's
                                                        partials, no tag error
   ``test_cascade_corrector`` wake_and_pace             wake samples 37 and 130, a window no node owns,
                                                        tokens at four per period and never before their
                                                        pace, no corrector stop
   ``test_cascade_corrector`` overlap_flush_pace        late-waking nodes in an overlap window, an unowned
                                                        overlap window and a skipped window that flush,
                                                        a gain window, every value, input fill below 16
   ``test_corrector_overlap`` overlap_sequence          14 windows over five frames: partners through a
                                                        frame, the last transmit, a skipped transmit that
                                                        flushes, a gain-mode transmit that flushes, a
                                                        length-mismatch drop, a sine mismatch and a frame
                                                        start that break the pair, status OR, every
                                                        sample and header, store RAM accesses per window
   ``test_corrector_overlap`` orphan_format             ``FORMAT`` of the stored lines' bank rewritten after
                                                        their window has left, orphans keep the old value
   ``test_corrector_overlap`` reset_mid_flush           reset during a flush, a record deadline in the
                                                        first cycle after it, an empty store after it
   ``test_corrector_overlap`` paced_flush_unowned       flush while unowned early samples arrive at four
                                                        tokens per period from the record deadline, eight
                                                        back to back, a stored window and its partner, queue
                                                        never full, chain never stopped, every record exact
   ``test_corrector_overlap`` last_transmit_breaks_pair ``TX_PER_FRAME = 4``, transmits 2, 3, 4, 4095, 0
                                                        without a frame start, no partner after the
                                                        frame's last nor across 4095 to 0
   ``test_corrector_overlap`` bank_swap_flush           stored lines of frame 7 (24-bit bank) flushed after
                                                        a swap to a 16-bit bank with ``FORMAT`` rewritten,
                                                        kept header fields and format, slot order, a
                                                        skipped window of another length dropping stored
                                                        lines right after its record deadline
   ``test_corrector_overlap`` dma_overlap_records       one-sample ``DROPPED`` records through the DMA,
                                                        headers, ring slots and drop events
   ``test_output_dma_lanes`` sixteen_lines_rf           16 RF24 and 16 RF16 lines on both lanes, line pairs
                                                        in one cycle, slots in line order, every byte,
                                                        all four FIFO banks enabled
   ``test_output_dma_lanes`` sixteen_lines_iq           16 IQ24 lines at D = 2 and 8 IQ16 lines at D = 1,
                                                        ``contrib``, ``lines``, mode bits, ``INCOMPLETE``
   ``test_output_dma_lanes`` record_limit_of_each_mode  write responses held: a ninth four-line record
                                                        dropped, wide records taken up to 32 contexts,
                                                        two drops in one cycle counted as two events,
                                                        no edge of ``lane1_clk`` in the four-line part
   ``test_output_dma_lanes`` sixteen_line_stall         W stall of 4,000 cycles in a 16-line window, every
                                                        line exact or dropped whole with its header
   ==================================================== =====================================================

Two windows of ``overlap_sequence`` deliver four tokens every eight cycles
from the record deadline on, faster than the flush pace, and the test
requires that both flush waits of section 3.4 occurred. The model of the
overlap test follows the design specification only, and the test fails on a
missing, extra or reordered record.

The cascade test does not inject a tag mismatch, because the mismatch is an
assertion failure, and it holds ``abandon`` low, so the abandonment in the
node is checked by the top-level power tests only. The released limit of eight record contexts is reached only by
``stall_spans_window_reuse``, and tokens faster than four per period, which
the cascade pacing excludes, are not tested. The overlap tests drive the
corrector alone and do not run at the top level.
