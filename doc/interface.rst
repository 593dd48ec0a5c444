.. ============================================================================
.. interface.rst  Ports, registers, records and ring of the block
.. ============================================================================

==================================
Ganges-MLA Interface Specification
==================================

1 Overview
==========

Ganges-MLA is a digital receive beamformer that forms four receive lines per
transmit from the AFE sample streams of a cardiac phased array. The block runs
on one 360 MHz clock ``i_clk`` with one synchronous active-low reset
``i_rst_n``. Every port, the AFE streams included, is synchronous to
``i_clk``. Nine cycles make one 40 MSPS sample period.

Two builds are delivered. Both are thin wrappers around ``gmb_top`` and differ
only in the parameters below.

.. table:: Build parameters

   ============== ============= ============ ========== ============
   Build          Module        NUM_STREAMS  Channels   Slices
   ============== ============= ============ ========== ============
   Large          ``gmb_bf128`` 8            128        16
   Small          ``gmb_bf64``  4            64         8
   ============== ============= ============ ========== ============

Stream ``s`` carries channels ``16 s`` to ``16 s + 15`` and feeds slices
``2 s`` and ``2 s + 1``. Slice ``k`` holds channels ``8 k`` to ``8 k + 7``.
``N`` below is the channel count of the build.

2 Ports
=======

The top level has the ports listed in the table below. Vectors indexed by
stream are unpacked arrays of ``NUM_STREAMS`` entries.

.. table:: Top-level ports

   ============================== ===== ======= ===================================================
   Port                           Dir   Width   Description
   ============================== ===== ======= ===================================================
   ``i_clk``                      in    1       core clock, 360 MHz
   ``i_rst_n``                    in    1       synchronous reset, active low
   ``i_afe_tvalid[s]``            in    1       AXI4-Stream beat valid, one per stream
   ``i_afe_tdata[s]``             in    256     16 lanes, lane ``r`` in bits ``16 r + 15 : 16 r``
   ``o_afe_tready[s]``            out   1       high except while ``i_rst_n`` is low
   ``i_trig_valid``               in    1       one-cycle transmit trigger
   ``i_trig_tx_index``            in    12      transmit index of the trigger
   ``i_trig_frame_start``         in    1       trigger starts a frame
   ``i_axil_aw*``, ``o_axil_aw*`` -     -       AXI4-Lite write address, 16-bit address
   ``i_axil_w*``, ``o_axil_w*``   -     -       AXI4-Lite write data, 32 bits, 4 strobes
   ``o_axil_b*``, ``i_axil_b*``   -     -       AXI4-Lite write response
   ``i_axil_ar*``, ``o_axil_ar*`` -     -       AXI4-Lite read address
   ``o_axil_r*``, ``i_axil_r*``   -     -       AXI4-Lite read data and response
   ``o_axi_*``, ``i_axi_*``       -     -       AXI4 master, 128-bit data, 40-bit address, 4-bit ID
   ``o_irq``                      out   1       level interrupt, OR of enabled causes
   ============================== ===== ======= ===================================================

The AXI4-Lite signals are ``awvalid``, ``awready``, ``awaddr[15:0]``,
``awprot[2:0]``, ``wvalid``, ``wready``, ``wdata[31:0]``, ``wstrb[3:0]``,
``bvalid``, ``bready``, ``bresp[1:0]``, ``arvalid``, ``arready``,
``araddr[15:0]``, ``arprot[2:0]``, ``rvalid``, ``rready``, ``rdata[31:0]`` and
``rresp[1:0]``, each carrying ``i_axil_`` or ``o_axil_`` as its direction
requires. The AXI4 master carries the full AXI4 signal set with ``o_axi_`` or
``i_axi_``: ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
``awlock``, ``awcache``, ``awprot``, ``awvalid``, ``awready``, ``wdata``,
``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``,
``bready``, ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``,
``arlock``, ``arcache``, ``arprot``, ``arvalid``, ``arready``, ``rid``,
``rdata``, ``rresp``, ``rlast``, ``rvalid`` and ``rready``. There are no
QoS, region or user signals.

2.1 AFE streams
---------------

Each stream delivers one beat per sample period. A lane holds a 14-bit two's
complement sample in bits 13:0 of its 16-bit container. Bits 15:14 are
ignored. The streams cannot be stalled, so ``o_afe_tready`` is high in every
cycle after reset. Beats of one sample instant may arrive on different streams
up to four cycles apart (stream skew). Section 5 gives the capture rule.

2.2 Trigger
-----------

A trigger is a single cycle with ``i_trig_valid`` high. It is accepted when
``ENABLE`` is set and no window is recording. A trigger that arrives while a
window records is a trigger overrun: it is counted, raises ``TRIG_OVERRUN``
and is otherwise ignored, except that its frame-start flag is held and applied
at the next accepted trigger. A trigger while ``ENABLE`` is clear is ignored,
also while a window records, so it is not counted and holds no flag.

2.3 AXI4 master
---------------

The read channels fetch frame-table records only. A record is one INCR burst of
four 16-byte beats (``arlen = 3``, ``arsize = 4``) in a four-line bank and of
eight beats (``arlen = 7``) in an 8- or 16-line bank, with ``arid`` equal to
the record slot. A bank whose records are all rejected by the line-mode rule
of section 4 issues no read. The write channels carry line records only, on ``awid = 0``, as
INCR bursts of 1 to 16 beats (``awsize = 4``) that never cross a 4 KB
boundary, with every strobe set. ``awcache`` and ``arcache`` are ``0011``,
``awprot`` and ``arprot`` are ``000``, and ``awlock`` and ``arlock`` are 0.
Write data of a burst may be presented before its address. ``bready`` and
``rready`` are high in every cycle after reset.

2.4 Reset
---------

The block has one clock domain, so ``i_rst_n`` resets all of it. While
``i_rst_n`` is low no port accepts a transfer: ``o_afe_tready``,
``o_axil_awready``, ``o_axil_wready``, ``o_axil_arready``, ``o_axi_bready`` and
``o_axi_rready`` are low, and every valid output and ``o_irq`` are low
from the first clock edge of the reset on. Because the reset is
synchronous, a valid output that leaves a register can be unknown before
that edge, so reset must be held for at least one clock edge. Every
register returns to its reset value, every window in flight is
abandoned, and the frame counter, ring indexes and error counters are cleared.
In the first cycle after ``i_rst_n`` rises every port accepts a transfer.
A register access to ``GAIN`` or ``DEPTH_WEIGHT`` accepted then waits for
the table load, which ends after 325 cycles, and so does a read of any
address accepted after a write that the load holds (Access rules). The
memory system behind the AXI4 master must be reset with the block, because
responses to transactions issued before the reset are not expected. The host
of the register port must also be reset with the block, because a write
address or data word taken before the reset is discarded and the write is
never answered.

3 Register map
==============

The register port decodes a 16-bit byte address. Registers are 32 bits wide
and word aligned. Bytes whose strobe is low are not written. An access to an
address not listed below returns ``SLVERR`` and has no effect. A write to an
RO register gets ``OKAY`` and has no effect. A read of a write-only bit
returns 0.

3.1 Access rules
----------------

The slave accepts one write and one read at a time. ``awvalid`` and ``wvalid``
may arrive in either order, and a write is accepted in the cycle in which the
later of the two is taken. Every address, data word and strobe is registered
at the port. Out of reset ``awready`` is low from its handshake up to and
including the cycle in which the write response is taken, and high in every
other cycle. The same holds for ``wready`` from its own handshake. ``arready``
is low from its handshake up to and including the cycle in which the read
data are taken, and high in every other cycle out of reset.

The table below gives the cycle in which an access accepted in cycle ``a`` is
performed and the first cycle of its response when it does not wait.

.. table:: Register access timing

   ========================================= ================= ===================
   Access                                    Performed         Response from
   ========================================= ================= ===================
   Write                                     ``a + 1``         ``a + 2``
   Partial write of a table entry            ``a + 3``         ``a + 4``
   Write of a ``GAIN`` entry of lines 4 to   ``a + 3``         ``a + 4``
   15 that selects byte 0 or 1
   Read of an ``IQ_COEFF`` entry             ``a + 2``         ``a + 3``
   Read of a ``GAIN`` or ``DEPTH_WEIGHT``    ``a + 1``         ``a + 3``
   Read of any other address                 ``a + 1``         ``a + 2``
   ========================================= ================= ===================

A write takes effect at the end of the cycle in which it is performed. A
``CHANNEL`` word is written one cycle later, at the end of ``a + 2``, but its
lock and response are decided in ``a + 1``. A write to a table entry is
partial when its strobes select some but not all of the entry's bytes, which
are bytes 0 and 1 of a ``GAIN`` and bytes 0 to 2 of a ``DEPTH_WEIGHT``.
Strobes of the other bytes are ignored, and a table write that selects none
of the entry's bytes is performed in ``a + 1`` in every case and changes
nothing. The table load does not hold it, and it waits for no read.

The gain entries of lines 4 to 15 at ``0x2000`` are table entries like
``GAIN`` and ``DEPTH_WEIGHT``, and all three share one port, so every rule
and wait below that names a table applies between any two of them. An entry
of lines 4 to 15 shares its RAM word with three others, so every write to it
that selects byte 0 or 1 counts as a partial write, whatever its strobes. One
that selects neither is performed in ``a + 1`` in every case and changes
nothing. The table load does not hold it, and it waits for no read.

An access waits in the cases of the next table, which gives the cycles that
it adds to the timing above or the cycle in which it is performed. A read waits in these cases whatever its
address, but an ``IQ_COEFF`` read adds one cycle less than the table gives,
and none where it gives 1, because the extra cycle of its own timing
overlaps the wait.

.. table:: Register access waits

   ==================================================================== ====================
   Access                                                               Cycles added
   ==================================================================== ====================
   Read accepted in ``a + 1`` after a ``CHANNEL`` write in ``a``        1
   Read accepted in ``a + 1`` after a partial table write in ``a``      2
   Read accepted in ``a + 2`` after a partial table write in ``a``      1
   Table write accepted together with a table read                      1
   ``IQ_COEFF`` or ``CHANNEL`` write accepted with an ``IQ_COEFF`` read 1
   Table read while the corrector reads either table of the same bank   1 per cycle with such a read
   Read accepted after a write that the table load holds                performed in the cycle after that write is performed
   ==================================================================== ====================

A write that gets ``SLVERR`` adds no wait. A write that waits is checked
for ``SLVERR`` again in the cycle in which it is performed, and gets it if
its bank is locked then. A read accepted in the same cycle as a write never
waits for it and returns the value from before the write. A read therefore
returns the value of every write accepted in an earlier cycle and of none
accepted later. A table write waits for a table read accepted with it, and
an ``IQ_COEFF`` or ``CHANNEL`` write for an ``IQ_COEFF`` read accepted with
it, so the read is performed first. Every other write keeps its timing when
accepted together with an ``IQ_COEFF`` read.

After reset the gain and depth-weight tables are loaded with their reset
values in cycles 1 to 325, and the gains of lines 4 to 15 in cycles 1 to
195, where cycle 1 is the first cycle in which ``i_rst_n`` is high. A table access accepted before cycle 326 is held
until the load has finished. The held accesses are then performed one per
cycle from cycle 326, in the order in which they were accepted, and a read
accepted in the same cycle as a write is performed before it. A table read
and a table write accepted together in cycle 1 are therefore answered in cycle
328, and a write accepted in cycle 1 with a read in cycle 2 in cycles 327 and
329. A held write that counts as partial reads its entry in the first cycle
in which it is let through and is performed two cycles later.

Counters are cleared by a write of any value. An increment in the cycle in
which the clearing write is performed is kept, so the counter then holds that
cycle's increment. A bit of ``IRQ_STATUS`` or ``STICKY_ERR`` that sets in the
cycle in which a write of 1 to it is performed stays set.

3.2 Event timing
----------------

An event at the ports changes its registers at the end of a fixed cycle,
listed in the next table for an event in cycle ``t``. A register changed in
cycle ``c`` holds its new value from cycle ``c + 1``, so a read performed in
``c`` returns the earlier value and a read performed in ``c + 1`` the new
one. A host write performed in that cycle meets the event as the rules above
state, so a clearing write accepted one cycle before it or earlier leaves
the event counted or its cause set, and one accepted later removes it.

.. table:: Event timing

   ============================================ ================================================= ==============
   Event in cycle ``t``                         Registers                                         Changed in
   ============================================ ================================================= ==============
   accepted trigger on ``i_trig_valid``         ``LAST_TX``                                       ``t``
   accepted trigger on ``i_trig_valid``         ``CNT_TRANSMITS``                                 ``t + 1``
   accepted frame start with a commit pending   the banks, ``BANK_GEN``, ``COMMIT_PENDING``,      ``t``
                                                ``ACTIVE_BANK``
   overrun trigger on ``i_trig_valid``          ``CNT_TRIG_OVERRUN``, ``TRIG_OVERRUN``            ``t + 1``
   tick with a missing or discarded beat        ``CNT_MISSING[s]``, ``CNT_EXTRA[s]``,             ``t + 2``
                                                ``STREAM_ERROR``
   error response on ``i_axi_b*``               ``CNT_BUS_ERR``, ``BUS_ERROR``                    ``t + 4``
   error response to a header write             ``RING_ERR_SLOT``                                 ``t + 3``
   header response of the record at the         ``RING_PRODUCER``                                 ``t + 3``
   producer index                               ``CNT_RECORDS``, ``RECORD_DONE``                  ``t + 5``
   ============================================ ================================================= ==============

The tick is the capture cycle of section 5. A write response is in the
cycle of its handshake (``bvalid`` with ``bready`` high). A header response
of any status completes its record. When the producer index stands at that
record's slot in cycle ``t + 3``, it passes the slot in that cycle and every
further complete slot in one more cycle each, and each slot passed adds to
``CNT_RECORDS`` two cycles after it passes. ``RECORD_DONE`` then changes in the cycle of the
count that reaches ``IRQ_MOD_COUNT``. The remaining sources (record
rejection, lateness and read errors at the record deadline, window faults,
tag mismatches, line drops, lines lost to compounding and the moderation timer) come from the block's
own schedule, and their order against a host write is not specified.

3.3 Global registers
--------------------

The registers in the next table are not banked.

.. table:: Global registers

   ======= ==================== ====== ============ ==============================================
   Offset  Name                 Access Reset        Fields
   ======= ==================== ====== ============ ==============================================
   0x0000  ``ID``               RO     0x474D4231   block identifier
   0x0004  ``BUILD``            RO     build        [7:0] channels, [11:8] streams, [16:12] slices
   0x0008  ``CTRL``             RW     0            [0] ``ENABLE``
   0x000C  ``COMMIT``           W1S    0            [0] ``COMMIT``, reads the pending flag
   0x0010  ``STATUS``           RO     see text     see table below
   0x0014  ``BANK_GEN``         RO     0            [15:0] bank generation, count of swaps
   0x0018  ``LAST_TX``          RO     0            [11:0] transmit index of the last accepted trigger
   0x001C  ``FRAME``            RO     0xFFFF       [15:0] frame number, incremented at each accepted trigger with a
                                                     frame start, its own or a held one
   0x0020  ``IRQ_STATUS``       W1C    0            one bit per cause
   0x0024  ``IRQ_ENABLE``       RW     0            one bit per cause
   0x0028  ``IRQ_MOD_COUNT``    RW     1            [15:0] records per ``RECORD_DONE``, 0 acts as 1
   0x002C  ``IRQ_MOD_HOLDOFF``  RW     0            [23:0] holdoff in cycles, 0 disables the timer
   0x0030  ``RING_BASE_LO``     RW\*   0            [31:0] ring base, bits 11:0 must be 0
   0x0034  ``RING_BASE_HI``     RW\*   0            [7:0] ring base bits 39:32
   0x0038  ``RING_SLOTS``       RW\*   0            [15:0] slots in the ring, 2 to 65,535
   0x003C  ``RING_SLOT_SHIFT``  RW\*   16           [4:0] slot size is 2^n bytes, n from 12 to 17
   0x0040  ``RING_PRODUCER``    RO     0            [15:0] producer index
   0x0044  ``RING_CONSUMER``    RW     0            [15:0] consumer index
   0x0048  ``RING_ERR_SLOT``    RO     0            [15:0] slot of the last failed header, [31] valid
   0x0050  ``CNT_TRIG_OVERRUN`` RC     0            overrun triggers
   0x0054  ``CNT_REC_REJECT``   RC     0            records rejected by validation
   0x0058  ``CNT_REC_LATE``     RC     0            records not armed by the deadline
   0x005C  ``CNT_REC_BUS_ERR``  RC     0            record reads with an error response
   0x0060  ``CNT_LINE_DROP``    RC     0            line records dropped
   0x0064  ``CNT_BUS_ERR``      RC     0            write bursts with an error response
   0x0068  ``CNT_WIN_FAULT``    RC     0            channel samples with a window fault
   0x006C  ``CNT_TRANSMITS``    RC     0            accepted triggers
   0x0070  ``CNT_RECORDS``      RC     0            line records published
   0x0074  ``STICKY_ERR``       W1C    0            [0] window fault, [1] tag mismatch, [2] lines lost to compounding
   0x0078  ``ISSUED_LO``        RO     0            issued operations [31:0], a read latches the high half
   0x007C  ``ISSUED_HI``        RC     0            issued operations [47:32] as latched, a write clears all 48 bits
   0x0080  ``CNT_MISSING[s]``   RC     0            missing beats of stream s, at 0x0080 + 4 s
   0x00A0  ``CNT_EXTRA[s]``     RC     0            discarded extra beats of stream s, at 0x00A0 + 4 s
   0x00C0  ``CNT_IQ_SAT``       RC     0            saturated IQ output values, I and Q counted apart
   0x00C4  ``IQ_OPS_LO``        RO     0            IQ operations [31:0], a read latches the high half
   0x00C8  ``IQ_OPS_HI``        RC     0            IQ operations [63:32] as latched, a write clears all 64 bits
   0x00CC  ``CNT_LOST_COMP``    RC     0            lines lost to compounding, discarded without a record
   ======= ==================== ====== ============ ==============================================

RW\* registers can be written only while ``ENABLE`` is clear and
``STATUS.IDLE`` is set, and only with a value in the range of the table
above: ``RING_BASE_LO`` with bits 11:0 zero, ``RING_SLOTS`` [15:0] of 2 or
more and ``RING_SLOT_SHIFT`` [4:0] from 12 to 17. The ring must also end
within the 40-bit address space, ``RING_BASE + RING_SLOTS * 2^RING_SLOT_SHIFT``
at most 2^40, judged with the written value and the current values of the
other ring registers. The host therefore orders its writes so that every
step stays within the address space (for example ``RING_BASE_HI`` to 0
first when a ring moves down). The ranges apply to the register value after
the byte strobes are merged, and bits outside the fields are ignored. Any
other RW\* write gets ``SLVERR`` and has no effect. A
successful write to any of them clears ``RING_PRODUCER`` and
``RING_CONSUMER``. The ring geometry is not banked so that the indexes always
refer to one ring.

Counters are 32 bits and saturate at 0xFFFFFFFF. ``RC`` means read, and cleared
by a write. Stream counters exist for the streams of the build only.
A write to ``ISSUED_HI`` clears all 48 bits of the issued count but not the
latched high half. A read of ``ISSUED_HI`` returns the half latched by the
last read of ``ISSUED_LO``, also after a clearing write, until ``ISSUED_LO``
is read again.
``IQ_OPS_LO`` and ``IQ_OPS_HI`` follow the same rules for the 64-bit count
of IQ operations, one per sample and output of an IQ record with ``0 <= m <
M`` (specification, IQ demodulation). The count wraps at 2^64.
Each discard of stale compounding partials or of stored overlap lines adds
its 2, 8 or 16 lines to ``CNT_LOST_COMP``, sets ``STICKY_ERR[2]`` and raises
``COMPOUND_LOSS``. ``IQ_OPS`` takes up to 16 operations and ``CNT_IQ_SAT``
up to 20 saturated values per cycle when both back-end lanes carry IQ
records.

.. table:: STATUS fields

   ===== ================== =====================================================
   Bit   Name               Meaning
   ===== ================== =====================================================
   0     ``RECORDING``      a window is recording
   1     ``SHADOW_LOCKED``  writes to the shadow bank get ``SLVERR``
   2     ``COMMIT_PENDING`` a commit waits for the next accepted frame start
   3     ``ACTIVE_BANK``    bank in use by the newest window, 0 after reset
   4     ``DMA_IDLE``       no line record is open or has writes outstanding
   5     ``TICK_LOCKED``    the period tick has been aligned to the streams
   6     ``IDLE``           no window is recording, in flight, in the IQ demodulator or in the DMA
   ===== ================== =====================================================

``IDLE`` is set when no window records (``RECORDING`` clear), every accepted
window has left the line-artifact corrector, or has passed its record deadline
skipped, the IQ demodulator holds no record and ``DMA_IDLE`` is set. It therefore stays clear from the cycle
after a trigger is accepted until every record written during that window
is published. While ``ENABLE`` is clear no trigger is accepted, so ``IDLE`` then
stays set once it is set. Stored overlap lines that wait for a partner (lines
2 and 3 of an overlap transmit other than the frame's last) do not clear
``IDLE``. They are written, without a partner, into the ring that is in
place when the next window flushes them.

3.4 Banked registers
--------------------

The configuration in the next table exists in two banks. Writes and reads at
these addresses reach the shadow bank. The active bank is the one bound to the
newest window.

.. table:: Banked registers

   ================ ====================== ============================================================
   Offset           Name                   Fields
   ================ ====================== ============================================================
   0x1000           ``WINDOW_LEN``         [14:0] output samples per line, 256 to 16,384, multiple of 8
   0x1004           ``TX_PER_FRAME``       [12:0] transmits per frame, 1 to 4,096
   0x1008           ``FRAME_TABLE_LO``     [31:0] frame-table base, bits 5:0 must be 0, and bit 6 in
                                           8- and 16-line banks
   0x100C           ``FRAME_TABLE_HI``     [7:0] frame-table base bits 39:32
   0x1010           ``PITCH``              [11:0] element pitch in 1/16 of a sample depth, 16 to 4,095
   0x1014           ``FORMAT``             [0] 0 for 24-bit packed samples, 1 for rounded 16-bit samples
   0x1018           ``IQ_CTRL``            [0] ``IQ_ENABLE``, [2:1] ``DECIMATION`` code ``c``, ``D = 2^c``
   0x101C           ``IQ_PHASE_INC``       [15:0] phase increment ``P``, demodulation at ``P x 40 MHz / 2^16``
   0x1020           ``LINE_MODE``          [1:0] lines per transmit: 0 four, 1 eight, 2 sixteen, 3 none
   0x1100 + 4 g     ``CHANNEL[g]``         [3:0] lane within the stream, [8] dead, [29:16] offset (signed)
   0x1400 + 4 i     ``GAIN[l][k]``         [15:0] gain, unsigned with 14 fraction bits, i = 65 l + k
   0x1900 + 4 k     ``DEPTH_WEIGHT[k]``    [16:0] overlap weight, 0 to 32,768 (1.0)
   0x1B00 + 4 i     ``IQ_COEFF[i]``        [17:0] filter coefficient, signed with 16 fraction bits, i = 0 to 63
   0x2000 + 4 i     ``GAIN[l][k]``         [15:0] gain of lines 4 to 15, as above, i = 65 (l - 4) + k
   ================ ====================== ============================================================

``g`` runs over the channels of the build, ``l`` over lines 0 to 3 at
``0x1400`` and lines 4 to 15 at ``0x2000``, and ``k`` from 0 to 64. ``IQ_COEFF`` entries are plain registers, written with the
timing of every register outside the tables and read one cycle later (section
3.1). A read returns bits 17:0 with bit 17 repeated in bits 31:18. An IQ record uses the
entries 0 to ``8 D - 1``. Values written outside the stated ranges are stored as written.
A window length outside its range is taken modulo the field and rounded down
to a multiple of 8, and a length below 256 is not supported. The reset value
of every banked field is 0, except ``WINDOW_LEN`` (256), ``TX_PER_FRAME``
(1), ``PITCH`` (16), the lane of ``CHANNEL[g]`` (``g mod 16``) and every
gain (16,384, which is 1.0).

3.5 Commit, swap and lock
-------------------------

The host writes the shadow bank and then writes 1 to ``COMMIT``, which sets
``COMMIT_PENDING``. At the next accepted trigger whose frame-start flag is set
(its own or a held one) the banks swap roles in one cycle, with no copy, so
the shadow bank then holds the configuration of the previous active bank.
``BANK_GEN`` increments and ``COMMIT_PENDING`` clears. The window of that trigger uses the new active
bank.

The shadow bank is locked while ``COMMIT_PENDING`` is set, while any window
in flight is bound to it and while the IQ demodulator holds a record of it,
so after a swap the lock lasts until the last window bound to the old bank
has left the line-artifact corrector and the last sample of its records has
left the IQ demodulator, in RF mode as in IQ mode. Records of that window
still draining to memory, its stored overlap lines and the compounding
partials that it wrote do not hold the lock,
because they keep their own copy of every field they need (section 6.3). A
write to a locked bank gets ``SLVERR`` and has no effect. ``STATUS.SHADOW_LOCKED`` shows the lock.
A ``COMMIT`` write that is performed in the cycle in which a frame-start
trigger is accepted is not applied by that trigger. It stays pending for the next
frame start.

3.6 Interrupts
--------------

Each cause is a sticky bit in ``IRQ_STATUS``, cleared by writing 1.
``o_irq`` is high while any cause is set whose bit in ``IRQ_ENABLE`` is set.

.. table:: Interrupt causes

   ===== =================== ===========================================================
   Bit   Cause               Set when
   ===== =================== ===========================================================
   0     ``RECORD_DONE``     moderated, see below
   1     ``TRIG_OVERRUN``    a trigger arrives while a window records
   2     ``RECORD_ERROR``    a record is rejected, late or read with an error response
   3     ``LINE_DROP``       a line record is dropped
   4     ``BUS_ERROR``       a write burst or header gets an error response
   5     ``STREAM_ERROR``    a beat is missing or discarded while a window records
   6     ``FAULT``           a window fault or a tag mismatch is detected
   7     ``COMPOUND_LOSS``   stored partials or stored overlap lines are discarded without a record
   ===== =================== ===========================================================

``RECORD_DONE`` is moderated. Every published record adds one to an
unsignalled count. The cause sets when the count reaches ``IRQ_MOD_COUNT``, or
``IRQ_MOD_HOLDOFF`` cycles after the first unsignalled record is counted
(``t + 5 + IRQ_MOD_HOLDOFF`` for its header response in ``t``). Setting the
cause clears the count and stops the timer.

4 Frame table and records
=========================

The frame table holds one 64-byte record per transmit at
``FRAME_TABLE + 64 t``. Fields are little endian. Sines and cosines are signed
with 15 fraction bits, so 32,767 is just below 1.0.

.. table:: Record layout

   ====== ====== ================= =============================================================
   Byte   Size   Field             Meaning
   ====== ====== ================= =============================================================
   0      2      ``tx_index``      [11:0] transmit index, must equal the trigger's
   2      1      ``mode``          [0] overlap mode, [2:1] window shape, [7:3] ignored
   3      1      ``fnumber``       F-number in 1/16, at least 8 (0.5)
   4      2      ``sine_tx``       sine of the transmit axis
   8      8      ``sine[4]``       sines of lines 0 to 3
   16     8      ``cosine[4]``     cosines of lines 0 to 3
   24     6      ``zone_bound[3]`` start depths of zones 1 to 3, in samples
   30     4      ``spacing[4]``    knot spacing of zones 0 to 3 as a power of two, 3 to 8
   ====== ====== ================= =============================================================

Every field other than ``mode`` is validated at its full width, so a set
bit above its used range makes the record invalid. Bytes 6, 7 and 34 to 63
are reserved and ignored. The window shapes are 0 rectangular, 1 Hann,
2 Hamming and 3 Tukey with a taper of one half. The
validation rules are given in the specification, Record validation.

The record above is that of a four-line bank. A bank with ``LINE_MODE`` 1
or 2 holds one 128-byte record per transmit at ``FRAME_TABLE + 128 t``,
read as one INCR burst of eight beats (``arlen = 7``), with the layout
below. A line beyond ``L`` has its sine and cosine reserved.

.. table:: Record layout of 8- and 16-line banks

   ====== ====== ================= =============================================================
   Byte   Size   Field             Meaning
   ====== ====== ================= =============================================================
   0      2      ``tx_index``      [11:0] transmit index, must equal the trigger's
   2      1      ``mode``          [0] overlap mode, must be 0, [2:1] window shape,
                                   [3] diverging transmit, [4] compounding, [7:5] ignored
   3      1      ``fnumber``       F-number in 1/16, at least 8 (0.5)
   4      2      ``sine_tx``       sine of the transmit axis
   6      1      ``group_size``    [3:0] transmits per compounding group ``N_c``, 1 to 8
   7      1      ``position``      [2:0] position ``k`` of the transmit in its group
   8      4      ``source_x``      ``Xv``, virtual source ``x_v`` in 1/32 of a sample depth, signed
   12     4      ``source_z``      ``Zv``, virtual source ``z_v`` in 1/32 of a sample depth, signed
   24     6      ``zone_bound[3]`` start depths of zones 1 to 3, in samples
   30     4      ``spacing[4]``    knot spacing of zones 0 to 3 as a power of two, 3 to 8
   64     32     ``sine[16]``      sines of lines 0 to 15
   96     32     ``cosine[16]``    cosines of lines 0 to 15
   ====== ====== ================= =============================================================

Bytes 16 to 23 and 34 to 63 are reserved and ignored. ``source_x`` and
``source_z`` are ignored in a focused record, and ``group_size`` and
``position`` in a record without compounding, whose line records count one
contribution each.

Every record of a bank with ``LINE_MODE`` 3, of a bank whose ``L`` exceeds
the hardware's ``MAX_LINES``, or of an 8- or 16-line bank whose
``FRAME_TABLE_LO`` has bit 6 set, is rejected without a read, because its
burst would cross a 4 KB boundary or its lines do not exist. The validation
rules of wide records are given in the specification, Validation of wide
records.

5 Window timeline
=================

A free-running period tick divides time into periods of nine cycles. The tick
phase is aligned once to the streams: at the first beat that arrives, on any
stream, after reset or after ``ENABLE`` rises, while no window records, the
tick is placed five cycles after that beat's arrival cycle. Each tick captures
from every stream the beat that arrived in the nine cycles before it. A stream
with no beat in those cycles has a missing beat. A stream with more than one
has extra beats: the newest is used and the others are discarded.

The trigger accepted in cycle ``c`` opens a window. Sample 0 of the window is
the beat captured by the first tick after cycle ``c``, and the period that
this tick starts is period 0 of the window. The window has ``W`` output
samples per line (``WINDOW_LEN`` of the active bank), and the window records
from the cycle after ``c`` until the tick of period ``W + 272``. A trigger in the cycle of that tick is
accepted. While the window records, a missing beat gives the stream's 16
channels a zero sample, increments ``CNT_MISSING[s]`` and sets
``MISSING_SAMPLE`` in the status of every line of the window, and a discarded
beat increments ``CNT_EXTRA[s]``. Both raise ``STREAM_ERROR``. Beats outside
recording are captured and discarded without counting.

The record of the window must be fetched and validated by the tick of period
240. A window whose record is late, rejected or read with an error still runs
its timeline, but no line of it is formed or written. The next window then has
no overlap partner.

5.1 Latest record read
----------------------

The sequencer reads a record in one of two ways. A record is prefetched when
the trigger of an earlier transmit asked for it as that trigger's ``t + 1``
or ``t + 2`` record, so its read is issued before the trigger of transmit
``t`` and may still be outstanding then. A record is demand-fetched when no
slot holds it, for the bank generation of its trigger, when the trigger is
accepted in cycle ``c``. Its read is then presented ahead of the prefetch
reads of that trigger, from cycle ``c + 4`` when a slot is free and no
earlier read still waits for ``arready``, and later otherwise.

A record is checked after the last beat of its read, the R handshake with
``rlast`` in cycle ``r``. Records are checked one at a time, in the order and
with the check time ``C`` given in the specification (Check schedule). A
record is armed in time when its slot is armed in or before cycle ``d``, the
cycle of the tick of period 240, which comes 2,160 cycles after the tick of
period 0. Otherwise it is late, so the window is skipped, ``CNT_REC_LATE``
increments and ``RECORD_ERROR`` is raised. A burst with an error response
on any beat is not checked. It is counted in ``CNT_REC_BUS_ERR`` when
``r + 1 <= d`` and is late otherwise.

The next table gives the latest last beat for which a record is armed in
time whatever the other slots do. The worst case is a record with the
longest check that finds a check of the same length started in the cycle of
its last beat. Both kinds of fetch have the same bound, because the record of
the newest window is checked before any other waiting record.

The table holds for every line mode. A record of an 8- or 16-line bank is
checked in the longest four-line check time, so every bound and rule of this
section holds for it unchanged, and a check of either kind delays a record of
the other kind by no more than a four-line check does. A record rejected
without a read (section 4) is armed, rejected, in the cycle after its slot is
allocated, which is when its read would have been presented.

.. table:: Latest last beat of a record read

   ================ ======================== ============= ============================ =================================
   Fetch            Read presented           Checks ahead  Last beat, 64 channels       Last beat, 128 channels
   ================ ======================== ============= ============================ =================================
   Prefetched       before trigger ``t``     at most 1     ``d - 1008`` (112 periods)   ``d - 1072`` (119 periods, 1 cycle)
   Demand-fetched   from cycle ``c + 4``     at most 1     ``d - 1008`` (112 periods)   ``d - 1072`` (119 periods, 1 cycle)
   ================ ======================== ============= ============================ =================================

Because ``d`` comes 2,161 to 2,169 cycles after ``c``, a demand read that is
presented in cycle ``c + 4`` has at least 1,149 cycles on the small build and
1,085 on the large one from its presentation to its last beat.

For a given record and last beat the outcome follows from two rules.

1. A prefetched record whose last beat comes in or before cycle ``c + 1`` is
   armed in time.
2. For any other record let ``s`` be ``r + 1`` when no check runs in cycle
   ``r + 1``, and otherwise the cycle in which the running check arms its
   slot. The record is armed in cycle ``s + C`` and is in time exactly when
   ``s + C <= d``. A check that starts in cycle ``s'`` with check time ``C'``
   runs in cycles ``s'`` to ``s' + C' - 1``.

With no check running, the second rule gives ``r <= d - C - 1``, which is
``d - 505`` for the longest check of the small build and ``d - 537`` for the
large build.

6 Line records and ring
=======================

6.1 Ring
--------

The host ring is ``RING_SLOTS`` slots of ``2^RING_SLOT_SHIFT`` bytes at
``RING_BASE``. Slot ``i`` starts at ``RING_BASE + i * 2^RING_SLOT_SHIFT``.
The block owns ``RING_PRODUCER`` and the host owns ``RING_CONSUMER``. Slots
from the consumer index up to, but not including, the producer index (modulo
``RING_SLOTS``) hold published records. A line record takes the next free
slot at its first sample, in the order of the lines' first samples. For an
IQ record that is the cycle in which its open token reaches the DMA, which
the IQ demodulator hands on 11 to 42 cycles after the corrector presents
the record's first line sample (specification, IQ demodulation), in the
order of the first line samples, so the slot is taken before any complex sample of the record is
formed. Stored
lines 2 and 3 of an earlier transmit written without a partner, dropped ones
included, take their slots after every line of the transmit that stored them
and before any line of the window that flushes them, line 2 first. In 8-
and 16-line banks the lines of a window take their slots in the order in
which their first samples leave the line-artifact corrector, and of two
lines whose first samples leave it in one cycle the even line takes its slot
first. The corrector's order is given in the specification, Multi-line
acquisition and compounding. The next allocation index ``a`` is free when ``(a + 1) mod RING_SLOTS`` differs from
``RING_CONSUMER``, so one slot always stays empty. A line of a four-line
bank that finds no free slot, or that starts while eight records are still
open in the DMA, is dropped whole: it is written nowhere, ``CNT_LINE_DROP``
increments and ``LINE_DROP`` is raised. A line of an 8- or 16-line bank is
dropped in the same way when it finds no free slot or 32 records still open.
A record is open from its first sample until its slot is published.

A record's samples are written from byte 32 of its slot and its header last,
once every data write of the record has its response. A record is complete
when every write of it, header included, has a response of any status.
``RING_PRODUCER`` advances over consecutive complete slots starting at the
oldest allocated slot, so the host never sees a slot whose record is still
being written. Each slot passed adds one to ``CNT_RECORDS`` and to the
``RECORD_DONE`` moderation. A host write to ``RING_CONSUMER`` takes effect
from the cycle after it is performed, also when the producer advances in
the cycle in which it is performed.

The last output of a window is the handshake (``wvalid`` and ``wready``
high) of the last write-data beat of the window's records on the AXI4
master, header beats included. The window's records are those of its own
lines that it writes, combined or alone, and those of the stored lines
that it writes without a partner or drops. Because each record writes its
header last, the last output is a header beat, and it can come before the
address handshake of its burst. The spacing of a later trigger is counted
from the cycle of the last output to the cycle in which ``i_trig_valid`` is
high, so a trigger 64 cycles after a last output in cycle ``h`` is high in
cycle ``h + 64``.

6.2 Samples
-----------

In the 24-bit format each sample takes three bytes, least significant first,
so sample ``m`` sits at bytes ``32 + 3 m`` to ``34 + 3 m``. In the 16-bit
format each sample is rounded to 16 bits (specification, Output formats) and
takes two bytes at ``32 + 2 m``. An IQ record carries ``M = W / D``
complex samples, I then Q. In IQ24 complex sample ``m`` takes six bytes at
``32 + 6 m`` (I at ``32 + 6 m``, Q at ``35 + 6 m``), and in IQ16 four bytes at
``32 + 4 m`` (I at ``32 + 4 m``, Q at ``34 + 4 m``). The arithmetic is given
in the specification, IQ demodulation. The data is written in whole 16-byte beats,
and bytes past the last sample of the last beat are zero. A record whose
header and data do not fit its slot is dropped with ``NO_FIT`` set in its
header, ``samples = 0`` and no data written. It counts as a dropped line.
The data of a record takes ``3 W``, ``2 W``, ``6 M`` or ``4 M`` bytes in the
formats RF24, RF16, IQ24 and IQ16.

6.3 Header
----------

The header is 32 bytes at the start of the slot, written as two beats.

.. table:: Line record header

   ====== ====== =============== ==================================================================
   Byte   Size   Field           Meaning
   ====== ====== =============== ==================================================================
   0      2      ``frame``       frame number of the window
   2      2      ``tx_index``    transmit index of the window, or of the last transmit that added
                                 to a flushed compounding line
   4      1      ``line``        line of the transmit, 0 to 3, or 0 to ``L - 1``
   5      1      ``mode``        [0] overlap mode, [1] 16-bit format, [2] compounding record,
                                 [3] diverging transmit (the transmit in ``tx_index``)
   6      2      ``direction``   ``4 t + line`` in no-overlap mode, ``2 t + k`` in overlap mode,
                                 ``(L (t - k) + line) mod 2^16`` in 8- and 16-line banks, with
                                 ``k`` the record's position, 0 without compounding
   8      2      ``angle``       sine of the line
   10     1      ``iq``          [0] IQ record, [2:1] decimation code ``c``, 0 in an RF record
   11     1      ``contrib``     transmits summed into the line, 1 to 8, in 8- and 16-line banks,
                                 0 in four-line banks
   12     4      ``status``      flags, see below
   16     4      ``samples``     valid samples in the record, ``W`` (RF) or ``M`` (IQ), or 0
   20     4      ``length``      window length ``W``
   24     4      ``slot``        slot index of the record
   28     1      ``lines``       ``L`` in 8- and 16-line banks, 0 in four-line banks
   29     3      reserved        0
   ====== ====== =============== ==================================================================

.. table:: Header status flags

   ===== =================== =====================================================================
   Bit   Flag                Meaning
   ===== =================== =====================================================================
   0     ``MISSING_SAMPLE``  a beat was missing while the window (or its stored partner) recorded
   1     ``WINDOW_FAULT``    a window fault was detected in the window (or its stored partner)
   2     ``DROPPED``         FIFO region overflow, stored line of another length, or stored IQ
                             line across a bank swap, no samples
   3     ``BUS_ERROR``       a data write of the record got an error response
   4     ``NO_PARTNER``      overlap mode, the line went out without its partner
   5     ``COMBINED``        overlap mode, the line is the weighted sum of two lines
   6     ``TAG_ERROR``       a tag mismatch was detected in the window
   7     ``NO_FIT``          the record does not fit its slot, no data written
   8     ``SATURATED``       an I or Q output value of the record saturated
   9     ``INCOMPLETE``      a compounded line that holds fewer than ``N_c`` contributions
   ===== =================== =====================================================================

The status of a record of a window's own lines (lines 0 to 3) is copied
into the record once, in the cycle after the window's status becomes final,
which is when the window has stopped recording and its last line sample has
left the line-artifact corrector. The header is written only after that and
carries only the copy, so it holds every flag of its own window and never
one of a later window, however long the memory holds back the write
responses and whether or not a later trigger has reused the window
identifier. Stored lines written without a partner, and stored partials
flushed with ``INCOMPLETE``, carry the status kept with them. A compounded
line carries the OR of the status of every transmit summed into it, and a
flushed compounding line the OR of the status of the transmits that it
holds.

Every other header field and the sample format of a record are fixed when
its first sample reaches the DMA, and a later write to the bank does not
change them. The records of stored lines take ``frame``, ``tx_index``,
``angle``, ``length`` and the format of the transmit that stored them, never
of the window that flushes them.

A line whose FIFO region is full when a sample arrives is dropped: its
remaining samples are discarded, its header is written with ``DROPPED`` and
``samples = 0``, ``CNT_LINE_DROP`` increments and ``LINE_DROP`` is raised.
Data written before the drop stays in memory and is not valid. A data write
with an error response sets ``BUS_ERROR`` in the header. A header write with
an error response loads ``RING_ERR_SLOT``. Both increment ``CNT_BUS_ERR`` and
raise ``BUS_ERROR``. The producer index advances in either case.

6.4 Lines of a transmit
-----------------------

In no-overlap mode every transmit writes four records, lines 0 to 3. In
overlap mode a transmit writes its lines 0 and 1 (combined with the stored
lines of its partner, or alone with ``NO_PARTNER``) and stores lines 2 and 3.
The last transmit of a frame (``tx_index = TX_PER_FRAME - 1``) also writes its
lines 2 and 3 directly. Stored lines that find no partner in the next window
are written during that window as records of their own with ``NO_PARTNER``.
When the next window has another length ``W``, or when the stored lines are
IQ lines and a bank swap has come between the store and the flush, they are
dropped instead and written as two records with ``DROPPED``, ``samples =
0`` and the stored length, each of which counts as a dropped line. A transmit that follows the frame's last without a frame start has no
partner. The specification gives the partner rule, the timing of the flush
and the arithmetic.

In 8- and 16-line banks a transmit without compounding, or with a group
size ``N_c`` of 1, writes ``L`` records, lines 0 to ``L - 1``, each with
``contrib = 1``. A compounding transmit at position ``k`` of a group of
``N_c`` transmits writes its lines only when ``k = N_c - 1``: it then writes
``L`` records that each hold the sum of that line over the transmits of the
group, with ``contrib`` the number of transmits summed. The earlier members
write nothing. A member that is skipped (late, rejected, read with an error
or lost to a trigger overrun) is left out of the sum, and the records of its
group then have ``INCOMPLETE`` set and a lower ``contrib``. A transmit adds
to the lines of the earlier members only when it has the same frame, bank
generation, line count, window length, line sines, ``FORMAT`` and IQ
settings as they have and a higher position.

A compounding group that is left unfinished is flushed by the next transmit
that stores its lines in a group of the same line count and window length.
That transmit writes the ``L`` unfinished lines, with ``INCOMPLETE`` set and
the frame, transmit index, angle, length and format of the group, as records
of their own, and writes none of its own lines. When their format is IQ and
a bank swap has come between the group and the flush, they are dropped
instead, as stored overlap lines are. In every other case the unfinished
lines are discarded without a record: they are added to ``CNT_LOST_COMP``,
``STICKY_ERR[2]`` is set and ``COMPOUND_LOSS`` is raised. Stored overlap
lines of a four-line bank that an 8- or 16-line transmit finds are discarded
in the same way when that transmit forms its lines, and written as in a
four-line bank when it is skipped. Unfinished compounding lines that a
four-line transmit finds are discarded too. A reset discards every stored
line and partial without counting it. The specification gives the rules,
the timing of the flush and the arithmetic.
