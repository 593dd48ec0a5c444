.. ============================================================================
.. control.rst  Registers, window control, sequencer and top level
.. ============================================================================

================================================
Control: Registers, Window Control and Sequencer
================================================

1 Design
========

The control units bind every receive window to one register bank and one
frame-table record. ``gmb_regs`` holds the two configuration banks and the
global registers behind the AXI4-Lite port. ``gmb_window_ctrl`` accepts
triggers, runs the window timeline, keeps one descriptor, record and status
per window identifier and releases a window when the corrector reports it
done. ``gmb_sequencer`` fetches records through the AXI4 read channels into
four slots, validates them with ``gmb_record_check`` and hands the bound
record to the window control at the record deadline. ``gmb_top`` connects
these units to the ingress front, the slices, the cascade, the corrector and
the output DMA. ``gmb_bf64`` and ``gmb_bf128`` are wrappers that fix
``NUM_STREAMS``.

.. table:: Modules

   =========================== ========================================================
   Module                      Contents
   =========================== ========================================================
   ``gmb_regs``                AXI4-Lite write channel, address decode, control and commit
   ``gmb_regs_pkg``            register offsets, decode types, byte merge
   ``gmb_regs_read``           AXI4-Lite read channel and read multiplexer
   ``gmb_regs_ring``           ring geometry registers, range and space checks
   ``gmb_regs_banks``          banked scalars, channel words and IQ coefficients of both banks
   ``gmb_regs_events``         event stage, counters, IQ counts, interrupt causes, moderation, sticky errors
   ``gmb_regs_split_counter``  wide event counter with a late carry into the upper half
   ``gmb_regs_table``          gain and depth-weight RAMs of both banks, arbitration
   ``gmb_window_ctrl``         trigger acceptance, timeline, per-window tables
   ``gmb_sequencer``           AXI4 read master, four record slots, binding
   ``gmb_record_check``        validation rules V1 to V10 and V21, step sequence
   ``gmb_record_check_wide``   validation of 8- and 16-line records, step sequence, fixed check time
   ``gmb_record_line_unit``    per-line products and extremes of the wide check
   ``gmb_record_wide_fields``  field, steering and source rules of the wide check
   ``gmb_record_multiplier``   digit-serial multiply-add and compare of both checks
   ``gmb_top``                 all units, issued-operation adder tree
   ``gmb_bf64``                ``NUM_STREAMS = 4``
   ``gmb_bf128``               ``NUM_STREAMS = 8``
   =========================== ========================================================

2 Registers
===========

2.1 Register port
-----------------

The address, data and strobes of a write and the address of a read are
taken into registers at the port, and every decode and read multiplexer
starts from those registers. A write is performed in the cycle after the
later of its address and data is accepted, and its response is valid from
the next cycle. Until the response has been taken, neither ``awready`` nor
``wready`` is high. A ``CHANNEL`` word is written one cycle later again,
from a registered decode, index, data and strobes, so that the decode does
not also drive the write enables of every channel word of the large build.
The lock and the response are decided in the cycle in which the write is
performed. No other write, a ``COMMIT`` included, can be performed before
the word is written, and a swap needs the pending flag. The word therefore
lands in the bank that was the unlocked shadow bank when the write was
performed.

A read is performed in the cycle after its address is accepted, when no
read response is pending, and its data is valid in the next cycle. A table
read (``GAIN`` or ``DEPTH_WEIGHT``) takes one more cycle, and longer while
the corrector reads the same bank. A read waits while a ``CHANNEL`` word is
pending, and while a write accepted before it is still held by the table,
so that it returns every earlier write. The wait is decided from these two
conditions alone, so a read of any address waits. A read accepted together
with a write sees the state from before the write, and a table write waits
a cycle for a table read accepted with it, because both need the RAM port.
The interface specification gives the cycles (Access rules).

Every ready and valid output is gated by ``i_rst_n``, so each is low in
reset and high in the first cycle after it when its channel is free. A
reset discards a write address or data word that is held without its
partner, so the host must be reset with the block.

Byte strobes apply to every writable field. A write to a counter clears it
whatever the strobes are. ``COMMIT``, ``IRQ_STATUS`` and ``STICKY_ERR`` look
only at bits whose strobe is set. Writes to read-only registers return
``OKAY`` and change nothing.

2.2 Banks
---------

Bank fields other than the tables are flops, and both banks are visible to
the other units. The table of outputs below lists what each unit receives.

.. table:: Bank outputs

   =============================== =============== =====================================
   Output                          Bank            Used by
   =============================== =============== =====================================
   ``o_window_len[b]``             both            window control, sequencer
   ``o_tx_per_frame[b]``           both            sequencer, corrector
   ``o_frame_table[b]``            both            sequencer
   ``o_pitch[b]``                  both            sequencer, slices (active bank)
   ``o_format[b]``                 both            output DMA
   ``o_dead[b]``                   both            sequencer, slices (active bank)
   ``o_iq_bank[b]``                both            corrector, IQ demodulator
   ``o_iq_coeff[b]``               both            IQ demodulator
   ``o_remap[g]``, ``o_offset[g]`` active          slices
   table read port                 requested       corrector
   =============================== =============== =====================================

The gain and depth-weight tables of a bank sit in one ``gmb_ram_1rw`` of 325
words of 17 bits: word ``65 l + k`` holds ``GAIN[l][k]`` and word
``260 + k`` holds ``DEPTH_WEIGHT[k]``. After reset both RAMs are loaded with
the reset values in 325 cycles. A host access to a table waits until the
load has finished, and the corrector must not read in that time. A read
held by the load keeps its index in the table block and a write stays in
the port registers. When the load ends the held read goes first, unless it
was accepted after the write, in which case it waits for the write. The
corrector reads with ``i_table_req``, ``i_table_bank`` and ``i_table_addr``
and gets the word on ``o_table_data`` in the next cycle, held until its next
read. It has priority on its bank. The corrector only reads a bank to which a
window in flight is bound, and such a bank is never the unlocked shadow bank,
so a corrector read can only meet a host read, which then waits. A host write
that sets only some bytes of a table entry reads the entry first and writes
it in a later cycle, because the RAM has no write mask.

``o_iq_bank[b]`` carries ``IQ_ENABLE``, ``DECIMATION`` and ``IQ_PHASE_INC``
of bank ``b`` as an ``iq_bank_t``. The 64 ``IQ_COEFF`` entries of each bank
are 18-bit flops, driven out whole on ``o_iq_coeff[b]`` as an
``iq_table_t``, because the IQ demodulator reads up to eight of them per
sample. They are not tables in the sense of the access rules: a write is
performed in the cycle after its acceptance like any register write, and no
access waits for the table load after reset. Each entry takes the strobed
bytes of a write into its own value (byte 2 holds bits 17:16), so a write
needs no read of the entry. The write enables are decoded from the port
registers and the lock alone, without the table arbitration, because a
coefficient write never waits for it. The read port keeps, beside the read
address, a one-hot select of the entry, decoded from the held read address
in the cycle after the read is accepted and zero for any other address. The
read is therefore performed one cycle later than other register reads, and
an ``IQ_COEFF`` or ``CHANNEL`` write accepted with it waits that cycle, so
the read is performed first. In the cycle in which
the read is performed the select picks the entry of both banks by an AND-OR
and then the shadow bank, and the word returns bit 17 repeated in bits 31:18.
A select by address bits and then the bank in that cycle left too little
margin in the read path of the large build. The read still sees every write
performed before it and none accepted after it.

The entries sit at ``0x1B00 + 4 i``. The offset ``0x1A00`` would place
``IQ_COEFF[0]`` on ``DEPTH_WEIGHT[64]``, which is ``0x1900 + 4 x 64``.

2.3 Commit, swap and lock
-------------------------

``COMMIT`` sets the pending flag. The window control asserts ``o_swap`` in
the cycle of an accepted trigger that carries a frame start while the flag
is set. In that cycle the active bank toggles, ``BANK_GEN`` increments and
the flag clears, and a ``COMMIT`` write of the same cycle sets it again. The
shadow bank is locked while the flag is set or while
``i_bank_busy[shadow]`` is high. The top level forms ``i_bank_busy[b]`` as
the window control's ``o_bank_busy[b]``, high while a window bound to bank
``b`` is in flight, ORed with the IQ demodulator's ``o_bank_hold[b]``, high
while the demodulator holds a record of bank ``b``. The same input forms
``STATUS.IDLE`` (section 2.5), so ``IDLE`` also stays clear while the
demodulator holds a record.

2.4 Interrupts and counters
---------------------------

Every event is registered at the port of the registers, so its cause sets in
the next cycle and is visible from the cycle after that. ``RECORD_DONE`` sets in the cycle of the record that makes the
unsignalled count reach ``IRQ_MOD_COUNT``, or ``IRQ_MOD_HOLDOFF`` cycles after
the cycle of the first unsignalled record. ``o_irq`` is high while a
cause is both set and enabled, and it is formed from registers alone.

The table below lists the events that drive the counters.

.. table:: Counter sources

   ======================== ================================================ ========
   Counter                  Source                                           Per cycle
   ======================== ================================================ ========
   ``CNT_TRIG_OVERRUN``     window control, trigger while recording          0 or 1
   ``CNT_REC_REJECT``       window control at the deadline                   0 or 1
   ``CNT_REC_LATE``         window control at the deadline                   0 or 1
   ``CNT_REC_BUS_ERR``      window control at the deadline                   0 or 1
   ``CNT_LINE_DROP``        output DMA                                       0 or 1
   ``CNT_BUS_ERR``          output DMA, data and header errors               0 or 1
   ``CNT_WIN_FAULT``        slices, summed over slices                       0 to 16
   ``CNT_TRANSMITS``        accepted triggers                                0 or 1
   ``CNT_RECORDS``          output DMA, published slots                      0 or 1
   ``CNT_MISSING[s]``       ingress front                                    0 or 1
   ``CNT_EXTRA[s]``         ingress front                                    0 to 15
   ``CNT_IQ_SAT``           IQ demodulator, saturated I and Q values         0 to 10
   ======================== ================================================ ========

The issued-operation counter is 48 bits. It is kept as a 32-bit low part and
a 16-bit high part whose carry is added one cycle later, so that no add is
wider than 32 bits. A read of ``ISSUED_LO`` latches the high part including
that carry. The counter wraps at 2^48 instead of saturating.

The IQ operation count (``IQ_OPS_LO``, ``IQ_OPS_HI``) is built the same way
from two 32-bit halves and wraps at 2^64. It takes 0 to 8 per cycle from
``i_iq_ops_increment``. ``CNT_IQ_SAT`` takes 0 to 10 per cycle from
``i_iq_sat_increment``. Both increments pass the event stage like every
other event, so they reach their counts one cycle after their cycle at the
port. ``CNT_IQ_SAT`` sits after the stream counters in the counter array.

2.5 Ring registers
------------------

A write to ``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_SLOTS`` or
``RING_SLOT_SHIFT`` succeeds only while ``ENABLE`` is clear, ``STATUS.IDLE``
is set and the merged value lies in its range. The registers form ``IDLE``
from inputs they already have:

``IDLE = !i_recording && i_bank_busy == 0 && i_dma_idle``

``i_bank_busy`` covers every window from the cycle after its trigger until
the corrector's done pulse (or its deadline when skipped), ``i_recording``
covers a skipped window until its timeline ends, which is after the flush
that it carries, and ``i_dma_idle`` covers the records from their first
sample to their publication. Between the corrector and the DMA a record is
covered by the IQ demodulator's hold, which the top level ORs into
``i_bank_busy``. The done pulse leaves the corrector with or after the
window's last line sample, so when ``i_bank_busy`` falls the DMA holds the
window's records or has dropped them. No cycle is left uncovered as long as
``o_bank_hold[b]`` is high from the cycle after the demodulator captures a
record's first token up to and including the cycle in which its last token
is on ``o_out_valid``. With ``ENABLE`` clear no trigger is accepted, so ``IDLE`` does not
fall again once set. A successful write clears the consumer index in the cycle of the write and
pulses ``o_ring_clear`` from a register in the next cycle, so that no path
runs from the register port into the DMA. The DMA clears ``RING_PRODUCER``
on the pulse, and a read of ``RING_PRODUCER`` returns 0 in the pulse cycle,
so the cleared index is visible from the cycle after the write as before.
``RING_ERR_SLOT`` is loaded by ``i_header_error``.

2.6 Multi-line registers
------------------------

``LINE_MODE`` is a banked field in ``gmb_regs_banks`` at bank index 8, so
the bank index of the port widens to four bits. Both banks drive
``o_line_mode[b]``.

The gains of lines 4 to 15 sit in a second ``gmb_ram_1rw`` per bank inside
``gmb_regs_table``, 195 words of 64 bits, each word the four gains of one
line group at one point. The address decode gives these entries their own
kind, ``K_UPPER``, so the decode of the released tables keeps its 9-bit
index. The table takes the entry number ``i`` from bits 11:2 of the held
address and finds the line by eleven compares with multiples of 65, so the
word is ``i - 65 (3 h + j)`` with one subtract and no divider. Every upper
write that touches byte 0 or 1 goes through the read-modify-write of a
partial write, because the word holds three other entries. The upper RAM
is loaded with 1.0 in all four lanes in the first 195 cycles of the
released 325-cycle load, and the load flag of the released tables holds
every host table access, so no access sees a difference. The corrector has
its own upper read port, and its reads of either RAM of the shadow bank
make a host table read wait.

``CNT_LOST_COMP`` is the last counter of the counter array, after
``CNT_IQ_SAT``, and takes ``i_lost_comp_count`` through the event stage.
The cause vectors are eight bits and ``STICKY_ERR`` three, sized from the
register package rather than from ``NUM_CAUSES``. ``i_iq_ops_increment``
and ``i_iq_sat_increment`` are five bits, for the sum of two back-end lanes.

3 Window control
================

3.1 Timeline
------------

The period index moves in slot 8, so in the tick cycle that starts period
``p`` it already reads ``p``. The table below gives the cycle of each event
for a trigger accepted in cycle ``c``.

.. table:: Window timeline

   ============================= ======================================================
   Event                         Cycle
   ============================= ======================================================
   ``o_recording`` rises         ``c + 1``
   ``o_window_start``            first tick after ``c``, period 0
   deadline evaluated            tick of period 240
   ``o_record_valid``, skip      cycle after the tick of period 240
   ``o_recording`` falls         in the tick of period ``W + 272``
   next trigger accepted         from the tick of period ``W + 272``
   ============================= ======================================================

``o_recording`` is low in the tick cycle of period ``W + 272``, so the beat
captured there is not counted and a trigger in that cycle is accepted.
``o_window_id`` and ``o_length`` change at the accepted trigger.
``o_record``, ``o_skip`` and ``o_record_valid`` change one cycle after the
deadline tick.

3.2 Deadline
------------

At the tick of period 240 the window control samples the sequencer's bound
slot. A record is armed by the deadline when its slot reads armed in the
cycle of that tick, that is when its check ended in an earlier cycle. A window without an armed record, with a record
read with an error response or with a rejected record is skipped, and one
of ``CNT_REC_LATE``, ``CNT_REC_BUS_ERR`` or ``CNT_REC_REJECT`` increments for
it. Each skipped transmit is therefore counted once, under one reason.

3.3 Per-window tables
---------------------

Each of the four window identifiers has a descriptor, a record and a status.
The descriptor is written at the accepted trigger with ``skip`` set, and
its ``slot`` and ``skip`` are written at the deadline. The record is copied
from the slot at the deadline, so it stays valid for the corrector after the
slot is released. The status is cleared at the trigger. A missing beat or a
window fault sets ``MISSING_SAMPLE`` or ``WINDOW_FAULT`` of the window that
records. A tag mismatch sets ``TAG_ERROR`` of the window that the cascade
node reports, and an abandonment sets ``WINDOW_FAULT`` of the window named
by ``abandon_id``, which no longer records by then. A window is in flight from its trigger until the corrector's
``o_window_done`` for it, or until its deadline when it is skipped.
``o_bank_busy[b]`` is high while a window in flight is bound to bank ``b``.

Bit ``w`` of ``o_status_final`` sets once window ``w`` has had its done
pulse and no longer records, and clears when identifier ``w`` is taken by
the next accepted trigger. Every event that sets a status bit of the window
comes before that: missing beats and window faults while it records, and
tag mismatches in the cascade before its last token reaches the corrector.
The status of window ``w`` therefore does not change while the bit is set.
The output DMA takes the status of a window's own records at that point,
because the identifier is reused four triggers later and a header can be
held back by memory for longer than that.

4 Transmit sequencer
====================

4.1 Slots and binding
---------------------

A slot is free, fetching, checking or armed, and it carries the transmit
index and bank generation it was fetched for. One cycle after an accepted
trigger for transmit ``t`` the sequencer reads the active bank, the
generation and the commit flag, which by then include the trigger's swap,
and registers the tags of ``t``, ``t + 1`` and ``t + 2`` modulo
``TX_PER_FRAME`` of the active bank. A wanted record past the end of the
frame uses the shadow bank and ``gen + 1`` when a commit is pending, and the
active bank otherwise. In the next cycle, two cycles after the trigger, the
sequencer binds a slot that holds ``(t, gen)`` and is not bound to an
earlier window, and wants the two following records. Unbound slots that hold
neither wanted record are discarded. A slot that is still fetching when it
is discarded becomes free after its last beat. No fetch starts in these two
cycles, and no trigger or deadline may fall in them.

Wanted records that no slot holds are fetched as soon as a slot is free,
the demand record first. A demand fetch binds its slot at once. Each fetch is
one INCR burst of four beats with ``arid`` equal to the slot, and bursts of
different slots can be outstanding together. A bound slot is released by
the window control when the corrector reports its window done, and at the
deadline when its window is skipped. A slot released at the deadline while
its burst is outstanding is kept like a discarded one until the last beat,
and the data of the burst is dropped, so its ``arid`` is never reused while
that burst is in flight.

Each slot counts the beats of its burst in a one-hot register, set to beat
0 when the slot is allocated. The bit of the current beat enables the
128-bit lane of the raw record directly, so ``i_axi_rid`` passes only the
slot compare before the record registers and no lane compare follows it.
Each beat is stored on the edge that ends its handshake cycle, so a slot
can join the check queue in the cycle after its last beat (design
specification, Check schedule). The reserved bytes 34 to 63 are not stored.

4.2 Validation
--------------

A slot is checked after its last beat, a bound slot first. The check applies
rules V1 to V10 and V21 of the design specification to the bank that the
slot's generation names. The products are computed by one bit-serial multiplier
(``gmb_record_multiplier``) into a carry-save accumulator that rotates by
one 32-bit chunk per pass. The adder always takes the low bits, and every
carry is resolved in 32-bit steps, so no add is wider than 32 bits. ``Xm``
is found by a scan over the channel pairs ``(N / 2 - 1 - p, N / 2 + p)``
with adds only.

Rule V21 takes no pass of the multiplier, so it adds no cycle to the check.
Its operands are registered in the single-cycle steps at the start of the
check, and its result is taken once at the end of ``ST_PITCH_F``, which
every check passes. It joins the other rules in the pass result at the
finish, whether or not the record has an aperture. The next table gives its
registers.

.. table:: Registers of rule V21

   ===================== ===== ================ ===============================================
   Register              Width Written in       Value
   ===================== ===== ================ ===============================================
   ``fnumber_square_r``  16    ``ST_EXTREMES``  ``F^2``, an 8 x 8 product
   ``dtx_r``             16    ``ST_SPREAD``    ``Dtx``, the larger of ``sine_max - sine_tx``
                                                and ``sine_tx - sine_min`` (17-bit differences)
   ``offset_ok_r``       1     ``ST_PITCH_F``   ``25 Dtx <= 256 F^2`` in 24 bits, with ``25 Dtx``
                                                formed as ``16 Dtx + 8 Dtx + Dtx``
   ===================== ===== ================ ===============================================

The check takes one record at a time, in the order and for the cycle
counts of the design specification (Check schedule). A check that starts
in cycle ``s`` raises ``o_done`` of ``gmb_record_check`` in cycle
``s + C - 1``. The sequencer arms the slot on the edge that ends that
cycle, and ``o_busy`` is low again in cycle ``s + C``, when the next check
can start. A bound slot waits for at most the check that is running, so
one multiplier is enough. The latest last beat that still arms a record by
its deadline is given in the interface specification (Latest record read).

4.3 Records of 8- and 16-line banks
-----------------------------------

Each slot keeps the line mode of the bank it was allocated for. A slot of
a wide bank counts eight beats in its one-hot register and stores beats 4
to 7 above bytes 0 to 33, 784 bits in all. A record whose bank has
``LINE_MODE`` 3, more lines than ``MAX_LINES`` or bit 6 of the base set in
a wide bank is allocated as usual but issues no read, and its slot is
armed rejected in the next cycle.

The sequencer hands the released ``record_t`` of lines 0 to 3 on
``o_bind_record`` and the remaining fields as a ``record_extension_t`` on
``o_bind_extension``, both formed from the slot's bytes with unused fields
given their fixed values. The window control keeps both per window and
joins them with ``extend_record`` into ``o_wide_record`` and
``o_wide_record_table``, so no field is held twice and the released
outputs stay as they are.

4.4 Check of wide records
-------------------------

``gmb_record_check_wide`` checks records of 8- and 16-line banks beside
the released ``gmb_record_check``, and the sequencer starts the one that
matches the slot's line mode. Only one runs at a time, and both report on
the same ``busy``, ``done`` and ``pass`` timing.

The wide check has a line unit (``gmb_record_line_unit``) and a
digit-serial multiplier, and its field, steering and source rules are
combinational in ``gmb_record_wide_fields``. The line unit forms one signed
17 x 33 product per cycle over the lines in two stages. The operands are
registered, the second as the radix-4 digits of its low 16 and its high 17
bits. The first stage adds the rows of the first operand that these digits
select into two registered partial products, and the second adds those into
the registered product. Its first pass gives
``sigma^2 + gamma^2`` and ``sigma Xv + gamma Zv`` of every line, with the
line sine extremes of each group, and its second pass, after the aperture
scan, gives ``Xm |sigma| + sigma Xv + gamma Zv`` for the deficit bound.
These sums and their compares with the held extremes are split at bit 25.
The low halves are formed beside the product from the two partial products
of ``gamma Zv``, and the high halves take their carries in the next cycle.
The check registers the group spread ``dA`` in two halves at bit 25, and
the first V20 step of a group, which lasts at least seven cycles, reads it
from its second cycle on. The line unit's direction flag is low when any
line's ``|sigma|`` exceeds the bound of V17 (23,170) or, in a diverging
record, any line has ``A_l < 0`` (V16). The serial steps run on ``gmb_record_multiplier`` with ``DIGIT_WIDTH = 8``,
which adds eight partial products per cycle into the carry-save pair, so a
product of a ``b``-bit operand takes ``ceil(b / 8) + 5`` cycles. The
released check keeps its one-bit instance and its cycle counts. A timer set
at the start ends every wide check in cycle ``s + C - 1`` with
``C = 472 + N/2``, and an assertion checks that the steps have finished
before it. Steps of rules V19 and V20 are passed over without an aperture,
and the deficit steps for a focused record.

The operands of the deficit square are clamped at 2^40. The clamp changes
no result, because a record with ``Q > 2^38`` breaks V18, and below that
the clamped square still exceeds ``2^30 Q``.

5 Top level
===========

``gmb_top`` has one parameter, ``NUM_STREAMS``. Slice ``k`` takes stream
``k / 2`` and channels ``8 k`` to ``8 k + 7`` of the active bank. Node 0 of
the cascade is the head and the last node feeds the corrector. The power
controller drives the clock enables, wake samples, resume points and
abandonments of every slice and node (Power Controller and Slice Clocking).
The issued counts of the slices are summed by a registered adder
tree, one level per register, so ``ISSUED_LO`` trails the slices by
``1 + log2(NUM_SLICES)`` cycles. Read channels come from the sequencer and
write channels from the output DMA.

6 Verification
==============

Seven unit tests run under ``make test``. Their expected values come from
Python models written from the interface and design specifications.

.. table:: Unit tests

   ============================= ===============================================================
   Test                          Checks
   ============================= ===============================================================
   ``test_regs.py``              reset values, unlisted addresses, byte strobes, commit, swap
                                 and lock with a ``COMMIT`` performed in the swap cycle, W1C of
                                 ``IRQ_STATUS`` and ``STICKY_ERR`` with a bit set in the
                                 clearing cycle, counter clear with an increment in the same
                                 cycle, moderation by count and holdoff, ring geometry rules,
                                 ``IDLE`` and the refusal of ring writes while a window is in
                                 flight, recording or in the DMA, each range bound of the ring
                                 geometry with byte strobes, a read and a write in one cycle,
                                 reads one to three cycles behind a ``CHANNEL`` word or a
                                 partial table write with the response cycles of each,
                                 channel writes directly followed by a commit and a swap, the
                                 table port, table accesses in the first cycles after reset
                                 against the load, the carry into the high half of the issued
                                 count and the latched half after a clear, reset in
                                 mid-traffic with a write address held, reset values of the
                                 IQ registers, every IQ field and all 64 coefficients of both
                                 banks with byte strobes and sign extension against values
                                 written out from the register map, ``SLVERR`` on the IQ
                                 registers of a locked shadow bank (pending commit, hold on
                                 the shadow bank) and ``OKAY`` with a hold on the active bank
                                 alone, ``o_iq_bank`` and ``o_iq_coeff`` of both banks over
                                 commits and swaps, ``CNT_IQ_SAT`` with 10 in one cycle, its
                                 clear and saturation, ``IQ_OPS`` with a read of
                                 ``IQ_OPS_LO`` in each cycle around a carry across bit 32, its
                                 clear and wrap at 2^64, IQ accesses in the first cycles
                                 after reset, the IQ offsets of the register header,
                                 ``LINE_MODE`` with strobes, lock and swap, the upper gains
                                 with their reset values, strobes, read-modify-write timing
                                 and neighbours, the upper port's lanes and the wait of a
                                 host table read behind it, upper accesses after reset,
                                 ``CNT_LOST_COMP`` with its clear, saturation, sticky bit and
                                 cause, and the multi-line offsets of the register header
   ``test_record_check.py``      rules V1 to V10 on both builds, with each field rule broken
                                 alone and both sides of every accept-to-reject edge found
                                 along the pitch and along the line-sine difference, the
                                 check time of every case against ``C`` with each row of its
                                 table reached, and the count of rejections by the first rule
                                 broken (C12)
   ``test_sequencer.py``         demand fetch and prefetch order, binding across a commit and
                                 a swap, refetch after a commit that follows a prefetch,
                                 rejected, failed and late records, slot release, a trigger
                                 that skips a transmit, a late or discarded read still
                                 outstanding when the next prefetch starts
   ``test_window_ctrl.py``       trigger acceptance, overrun, held frame start, swap, frame
                                 count, period index, deadline and descriptors over random
                                 triggers for 45,000 cycles, against a cycle model, the
                                 final status flag against done pulses, recording and reuse,
                                 and the wide record of every window against the record and
                                 extension taken at its deadline, armed and skipped
   ``test_record_check_wide.py`` rules V1 to V8 and V11 to V20 on both builds against their
                                 own Python implementation, each field rule broken alone,
                                 compounding bounds and the store capacity, every source
                                 rule, used and unused zones, both sides of the steering
                                 edges, edges along the pitch, the group spread with the
                                 transmit terms at 13 samples and just beyond, the fixed
                                 check time, and resets in mid-check
   ``test_sequencer_wide.py``    eight-beat reads at a 128-byte stride and every field of
                                 the bound extension, a prefetch across a frame start into an
                                 8-line bank, line mode 3, bit 6 of a wide base, and more
                                 lines than ``MAX_LINES`` (a build with ``MAX_LINES = 8``),
                                 each rejected without a read
   ``test_record_line_unit.py``  both passes of the wide check's line unit for 8 and 16 lines,
                                 focused and diverging, with the cycle of ``o_done`` of each
                                 pass against the step table of Check time, every result
                                 output against the formulas of rules V4, V16, V17, V19 and
                                 V20 on edge and random records, lines 8 to 15 ignored in an
                                 8-line record, and resets in mid-pass
   ============================= ===============================================================

The following are not covered by these tests: saturation at 0xFFFFFFFF of
every counter but ``CNT_IQ_SAT``, the window status set by an abandonment
and the slot release from the window control. The carry of the issued count
and of ``IQ_OPS``, the wrap of ``IQ_OPS`` and the saturation of
``CNT_IQ_SAT`` are reached by loading the count close to them through the
simulator, not by counting. The bank hold of the IQ demodulator is driven
on ``i_bank_busy`` directly, since the top level forms the OR.
The abandonment status is checked by the top-level power tests only. The
upper gain port, the loss count and the wide records are not driven or read
at the top level until the corrector and the units of multi-line banks take
them, so no top-level test covers them. A host table read that meets
corrector reads of both tables in one cycle is not tested. The line unit's
``o_deficit_valid`` is compared only after the second pass, and the results
of line groups beyond ``G`` are not compared.
Planted faults were applied to a copy of each module, outside the
repository: four in ``gmb_regs``, three in ``gmb_sequencer`` and two in
``gmb_window_ctrl``, and each was caught by these tests. Eight more in the
IQ registers of ``gmb_regs`` (sign extension, bank of a coefficient write,
lock of a coefficient write, carry in the ``IQ_OPS`` latch, the clear of its
high half, the width of the ``CNT_IQ_SAT`` increment, the upper byte of
``IQ_PHASE_INC`` and the clear of the one-hot read select) were applied the
same way, and each was caught by the IQ cases of ``test_regs.py``. They are
not rows of the mutant table.
