.. ============================================================================
.. spec.rst  Unit specification and fixed-point arithmetic
.. ============================================================================

==================================
Ganges-MLA Design Specification
==================================

1 Design
========

Ganges-MLA splits its channels into slices of eight. A slice records its
channels into a three-bank sample buffer, computes one delay per channel and
line for every output sample, and forms four partial sums per sample period
in four line engines. The partial sums travel a systolic chain of cascade
nodes, one per slice, to the line-artifact corrector and then to the output
DMA, which writes line records into a host ring. A transmit sequencer fetches
one parameter record per transmit from a frame table in memory and binds it,
together with one register bank, to the window that a trigger opens.
Ports, registers, record and ring layouts are given in the interface
specification. This document pins the arithmetic so that an independent model
matches the design bit for bit, and fixes the interfaces between units.

The notation below uses ``>>>`` for an arithmetic right shift (floor
division by a power of two), ``sat_b(x)`` for saturation to a ``b``-bit two's
complement range, and ``round(x)`` for ``floor(x + 1/2)``.

.. table:: Units

   ========================= ========================= ==============================================
   Unit                      Module                    Instances
   ========================= ========================= ==============================================
   Registers                 ``gmb_regs``              1
   Window control            ``gmb_window_ctrl``       1
   Transmit sequencer        ``gmb_sequencer``         1
   Ingress front             ``gmb_ingress_front``     1
   Ingress lane              ``gmb_ingress_lane``      1 per slice
   Sample buffer             ``gmb_sample_buffer``     1 per slice
   Delay generator           ``gmb_delay_gen``         1 per slice
   Line engine               ``gmb_line_engine``       4 per slice
   Slice accumulator         ``gmb_slice_acc``         1 per slice
   Slice                     ``gmb_slice``             1 per slice
   Cascade node              ``gmb_cascade_node``      1 per slice
   Line-artifact corrector   ``gmb_corrector``         1
   IQ demodulator            ``gmb_iq_demod``          1
   Output DMA                ``gmb_output_dma``        1
   Power controller          ``gmb_power_ctrl``        1
   ========================= ========================= ==============================================

The IQ demodulator sits between the corrector and the DMA. In RF mode it
passes the line samples on unchanged, and in IQ mode it mixes each line to
baseband, filters and decimates it (section 15).

The wrappers ``gmb_ram_1rw``, ``gmb_clock_gate`` and ``gmb_sync_fifo`` are
shared. Types, widths and layouts live in ``gmb_pkg``.

2 Time base
===========

2.1 Periods and slots
---------------------

A period is nine cycles. Slot 0 is the cycle of the period tick and slot 8
the last cycle of the period. Slots 0 to 7 belong to channels 0 to 7 of each
slice for buffer reads, and slot 8 to the buffer write. The tick and its phase
rule are given in the interface specification (Window timeline). The ingress
front owns the slot counter and publishes ``tick`` and ``slot`` to every unit.

2.2 Window periods
------------------

Period ``p`` of a window starts at its ``p``-th tick after period 0. Sample
``m`` of every channel is captured at the tick of period ``m``. The fixed read
lag is ``L = 272``: output sample ``n`` of every line is issued to the line
engines in period ``n + L``, channel ``c`` of a slice in slot ``c``. The
window records through period ``W + L - 1``, so its last captured sample is
``W + L - 1``. A new trigger is accepted from the tick of period ``W + L``.

The record deadline is the tick of period 240. The window control samples the
record slot state at that tick. Every unit that needs the record or the
descriptor latches it there or later, and no unit issues any work for the
window before it. The record, skip flag and length then hold until the next
window's deadline. The earliest wake of a slice is the tick of period 242
(section 12.2), 28 periods before the first delay request is due.

2.3 Tags
--------

Every token downstream of the read scheduler carries a tag: the window
identifier (2 bits, counting accepted triggers modulo 4), the output sample
index ``n`` (15 bits) and a last flag, set on sample ``W - 1``. Tokens of the
cascade and later also carry the line (2 bits).

3 Ingress
=========

3.1 Capture
-----------

The front keeps one holding register and one arrival counter per stream.
While the block is enabled or a window records, every arriving beat
overwrites the holding register and the counter counts beats since the
last tick. They must run while the block is enabled and idle too, because
the beat that becomes sample 0 can arrive before its trigger is accepted. While
the block is disabled and no window records, both hold, and the counter
restarts at the first tick or realignment after the block is enabled. At
each tick the holding register and counter are captured and the counter is
cleared. A count of 0 is a missing beat and a count above 1 adds
``count - 1`` discarded beats. While the window records, both are counted as
in the interface specification. The captured beat, or zero for a missing
beat, goes to the two slices of the stream with a per-stream missing flag.

3.2 Remap, offset and mask
--------------------------

Channel ``g`` of the build takes lane ``r = CHANNEL[g].lane`` of stream
``s = g / 16``. Its raw sample is bits ``16 r + 13 : 16 r`` of the beat,
two's complement. The corrected sample is

``x = sat_14(raw - offset)``

with ``offset`` the signed 14-bit field of ``CHANNEL[g]``. A missing beat
gives ``x = 0`` for every channel of the stream. A channel whose dead bit is
set is neither packed nor written, and its weight is zero (section 7). The
remap, offset and mask come from the bank bound to the window.

3.3 Packing
-----------

Channel ``c`` of a slice (``c = g mod 8``) packs eight samples per word with
a skew of ``c`` samples. Word ``k`` of channel ``c`` holds samples ``8 k - c``
to ``8 k - c + 7``. Sample ``j`` sits in bits ``14 (j - 8 k + c) + 13 :
14 (j - 8 k + c)``. Samples with a negative index are zero. Word ``k`` is
complete at the tick of period ``8 k - c + 7``. Exactly one channel of a
slice completes a word in every period, channel ``(7 - p) mod 8`` in period
``p``, and the lane writes that word in slot 8 of the same period. No word is
written for a dead channel.

A slice that resumes recording at sample ``R`` (section 12.6) takes samples
from ``R`` on. The word completed in period ``p`` is whole only when
``p - 7 >= R``, so the lane writes nothing in periods ``R`` to ``R + 6`` and
one word per period from period ``R + 7`` on. Word ``k`` of channel ``c`` is
written in such a window exactly when ``8 k - c >= R``. The first word of
channel ``c`` after the resume is ``k = (R + c + 7) >> 3``, written in period
``8 k - c + 7``, which lies in ``R + 7`` to ``R + 14``. Channel
``(8 - R mod 8) mod 8`` is the first, with a word that starts at sample ``R``.

4 Sample buffer
===============

4.1 Storage
-----------

Each slice has three banks, each a 1RW RAM of 176 words of 112 bits. Word
``k`` of channel ``c`` is stored in bank ``k mod 3`` at row
``22 c + ((k / 3) mod 22)``. A channel therefore keeps its newest 66 words.
The write pointer carries a period phase, bank and row as separate counters,
which restart at every accepted trigger and step in slot 8 of every period
that the recording clock runs. In slot 8 of period ``p`` they hold
``p mod 8`` and the bank and row of word ``p >> 3``. At a resume at sample
``R`` the pointer is placed at phase ``R mod 8`` and at the bank and row of
word ``R >> 3``, split as below, and holds them by slot 8 of period ``R``.
The read scheduler splits each base word it reads without a divider. With ``x = k + 66 = 64 h + l`` (``0 <= l < 64``), the bank
is ``(h + l) mod 3`` and the row offset is ``((h + l) / 3 - h) mod 22``,
because 64 is 1 modulo 3 and 21 is -1 modulo 22. Every step has at most
8 bits, and the offset of 66 words keeps ``x`` positive for word ``-1``. The
write pointer splits the resume word ``R >> 3`` (at most 2,047) the same way.

4.2 Windows
-----------

Each channel keeps a window register of three words (24 samples, 336 bits)
that serves all four lines. For output sample ``n`` let ``i_l`` be the integer
delay of line ``l`` (section 6) and ``i_min`` the smallest of the four. The
window base is

``b = floor((i_min - 1 + c) / 8)``

and the window holds words ``b``, ``b + 1`` and ``b + 2``, which are samples
``8 b - c`` to ``8 b - c + 23``. A line's four taps are samples ``i_l - 1`` to
``i_l + 2``, which start at tap offset ``o_l = i_l - 1 - (8 b - c)`` in the
window. When the validation rules hold, ``0 <= o_l <= 20`` for every line.
Words with a negative index read as zero and are never fetched.

4.3 Reads
---------

A channel whose weight is zero for sample ``n`` issues nothing, keeps its
window register and reads nothing. When its weight is nonzero and its window
is valid, the window base can only stay or advance by one word, because
every integer delay advances by at most one sample per output sample. An
advance reads the one new top word. A channel whose window is not valid (its
first nonzero weight in the window) fills the window by reading the three
words in one slot, one from each bank. Every window of a slice is invalid
at the slice's wake (section 12.2). All reads for output sample ``n`` are
made in the channel's slot of period ``n + L - 1``. The new top word ends at
sample ``i_min + 22 <= n + 270``, which was written in period ``n + 270``.

4.4 Window faults
-----------------

The read scheduler checks every issued channel sample. A fault is flagged
when a line's taps do not lie within the window (``o_l < 0`` or ``o_l > 20``),
when a word to be read has not been written in this window, or when it has
been overwritten (more than 65 words older than the newest word written for
that channel). In a window where the slice resumed recording at ``R``
(``R`` nonzero, section 12.6), word ``k`` of channel ``c`` with
``8 k - c < R`` counts as not written, although the slice may have written
it before its pause. The oldest word read (the base at a fill, word 0 for a
base of word ``-1``, the new top word at an advance) is compared, so the
check is a shift and a compare. With ``R`` zero the check is off. A fault increments ``CNT_WIN_FAULT``, sets ``STICKY_ERR[0]``,
raises ``FAULT`` and sets ``WINDOW_FAULT`` in the status of every line of the
window. The channel sample is still issued, and the data of a faulted window
is not specified. A channel sample that waits in the issue backlog of
section 13 and leaves it after its slot is a fault when its weight is
nonzero. A delay request that reaches the read scheduler after its read slot
is taken at once and reads nothing. It is a fault when its weight is
nonzero, and the channel's next sample refills the window.

A channel sample that finds the backlog full is lost, and so is every later
channel sample of the slice until the lost ones have left. A lost channel
sample is never issued and is one fault. Its data is dropped, but its tag and
channel are kept, and it leaves after the backlog, in order, as a transfer
of weight zero with the fault flag set. The slice accumulator therefore
still emits one partial per sample, to which a lost channel adds nothing.
The lost channel samples of a slice form a single run of one window,
contiguous in the order of sample, then channel. The run is kept as the tag
and channel of its oldest and newest member and holds at most ``8 W``
channel samples (131,072 at the longest window). A run never spans two
windows, because a slice abandons its open window before it issues
anything of the next (section 12.2).

The read scheduler decides the fate of the channel sample of channel ``c``
one cycle before its slot, and its fault event is a one-cycle pulse in slot
``c`` of the period in which the sample is due, whether the sample is
presented, enters the backlog or is lost. The window control counts the
pulse against the window that records in that cycle. The last channel
sample of a window is due in slot 7 of period ``W + 271``, so every backlog
fault falls while its own window records. The one fault of an abandoned
window (section 12.2) carries the identifier of that window.

5 Geometry
==========

Distances are in units of ``u``, the depth of one sample (half the distance
sound travels in one sample period). The element of channel ``g`` sits at
``xi_g = (g - (N - 1) / 2) * PITCH / 16``. The design carries it as the
integer

``X_g = (2 g - N + 1) * PITCH``

which is ``32 xi_g`` and has at most 20 bits with sign. Sines ``sigma`` are
the record's 16-bit values, ``s = sigma / 32768``. Output sample ``n`` focuses
at range ``n`` along each line. For a channel and a direction ``s`` the
receive distance is ``rho = sqrt(n^2 + xi^2 - 2 n xi s)`` and the two-way delay
is ``(n + rho) / 2`` samples, or ``32 n + 32 rho`` in units of 1/64 sample.

6 Delays
========

6.1 Scaled radicand
-------------------

For a channel position ``X`` and a sine ``sigma`` the scaled radicand is the
integer

``Y(n) = 2^19 n^2 + 2^9 X^2 - n X sigma``

which equals ``512 (32 rho)^2`` and has at most 50 bits. Its first difference
is ``Y(n + 1) - Y(n) = 2^19 (2 n + 1) - X sigma`` and its second difference
is ``2^20``.

6.2 Transmit-axis delay
-----------------------

The transmit-axis root of channel ``g`` at sample ``n`` is
``q(n) = round(32 rho)`` for ``sigma = sine_tx``, defined exactly as the
integer ``q >= 1`` with

``128 (2 q - 1)^2 <= Y(n) < 128 (2 q + 1)^2``

(``q = (isqrt(floor(Y / 128)) + 1) / 2`` in integer arithmetic). Because
``PITCH >= 16`` and ``|sine_tx| <= 23170``, ``q >= 11``. At ``n = 0``,
``q(0) = |X|``. The delay generator advances ``q`` by an exact recursion: it
keeps ``Y`` through its differences and the decision variable
``E = Y - 128 (2 q - 1)^2``, and finds ``q(n + 1) = q(n) + d`` as the largest
``d`` in -31 to +32 with ``E >= 0`` by six binary steps, using shifts and adds
only. Because ``rho`` changes by ``-|s|`` to ``+1`` per sample and
``|s| <= sin 45 deg``, the true step lies in -23 to +32, so the recursion is
exact for every ``n``.

The transmit-axis delay is ``D_tx(n) = 32 n + q(n)`` in 1/64 sample. A slice
that wakes at sample ``w`` starts the recursion there with the state it
would hold had it run from sample 0 (section 12.3).

6.3 Line offsets
----------------

Line ``l`` has sine ``sigma_l``. Its offset is computed exactly at depth
knots with the finer root ``r(n, sigma) = round(128 rho)``, defined as the
integer with

``8 (2 r - 1)^2 <= Y(n) < 8 (2 r + 1)^2``

(``r = (isqrt(floor(Y / 8)) + 1) / 2``). The knot offset is
``O_l(n_k) = r(n_k, sigma_l) - r(n_k, sine_tx)`` in 1/256 sample, computed by
the slice's square-root engine.

Knots lie in four depth zones. Zone 0 starts at 0 and zone ``j`` at
``zone_bound[j - 1]``. Zone ``j`` has spacing ``h_j = 2^spacing[j]`` and knots
at its start plus multiples of ``h_j``, up to the start of the next zone,
which is itself a knot. The knot that follows ``n_k`` is therefore
``n_k + h_j`` for the zone ``j`` that contains ``n_k``. Between knots the
offset is interpolated as

``O_l(n) = O_l(n_k) + ((O_l(n_k + h) - O_l(n_k)) * (n - n_k) + h / 2) >>> log2(h)``

for ``n_k <= n < n_k + h``. The line delay is

``D_l(n) = 32 n + q(n) + ((O_l(n) + 2) >>> 2)``

and its integer part ``i_l = D_l >> 6`` and phase ``phi_l = D_l mod 64`` go to
the read scheduler and the line engines. When all line sines equal the
transmit sine every offset is zero and ``D_l = D_tx``.

7 Aperture and weights
======================

Let ``F`` be the record's F-number field (1/16 units) and
``A_g = F * |X_g|``, which is ``256`` times ``2 F |xi_g|`` in samples. Channel
``g`` is inside the aperture at sample ``n`` when it is live (dead bit clear)
and ``A_g < 256 n``. A channel is never inside at ``n = 0``. Inside the
aperture the window index is

``j = floor(A_g / (2 n))``

which lies in 0 to 127. The delay generator computes it by a pipelined
restoring divider with seven quotient bits. The weight is

``w = WINDOW[shape][j]`` inside the aperture, and ``w = 0`` otherwise.

The window table has 128 entries of 15 bits per shape, evaluated at the bin
centre ``x = (j + 1/2) / 128``:

.. table:: Window shapes

   ====== =========== ==================================================
   Shape  Name        ``WINDOW[shape][j]``
   ====== =========== ==================================================
   0      rectangular 32767
   1      Hann        ``round(32767 * (1 + cos(pi x)) / 2)``
   2      Hamming     ``round(32767 * (0.54 + 0.46 cos(pi x)))``
   3      Tukey 0.5   32767 for ``x < 1/2``, else ``round(32767 * (1 + cos(2 pi (x - 1/2))) / 2)``
   ====== =========== ==================================================

The weight is shared by the four lines of the channel. A channel-line is
issued exactly when its weight is nonzero and its channel sample is not lost
(section 4.4). Because ``F >= 0.5``, a channel
inside the aperture has ``|xi| < n``, so ``rho`` never decreases there and its
integer delays advance by zero or one sample per output sample.

8 Line engines
==============

8.1 Filter
----------

Each engine applies a 64-phase four-tap fractional-delay filter, the cubic
Lagrange interpolator on taps ``i - 1`` to ``i + 2`` at fraction
``f = phi / 64``:

.. table:: Filter taps

   ===== ======= ======================================
   Tap   Sample  Basis ``L_k(f)``
   ===== ======= ======================================
   0     i - 1   ``-f (f - 1) (f - 2) / 6``
   1     i       ``(f + 1) (f - 1) (f - 2) / 2``
   2     i + 1   ``-(f + 1) f (f - 2) / 2``
   3     i + 2   ``(f + 1) f (f - 1) / 6``
   ===== ======= ======================================

The coefficients are ``COEFF[phi][k] = round(16384 L_k(phi / 64))``, rounded
exactly from the rational value, as signed 16-bit numbers. The table is a
generated constant.

8.2 Engine arithmetic
---------------------

With ``x_k`` the corrected samples of the four taps:

``acc = sum_k COEFF[phi][k] * x_k``

``y = (acc + 8192) >>> 14`` (16 bits with sign, ``|y| <= 10240``)

``z = (y * w + 1024) >>> 11`` (19 bits with sign)

The slice accumulator adds the ``z`` of the issued channels of a line into a
22-bit partial sum ``P_l(n)`` and emits one partial per line and sample,
issued or not. A channel-line that is not issued holds every data register of
the engine, so its multipliers see no new operands. Only the thin token that
marks the channel slot for the accumulator moves on. Each issued channel-line adds one to
the issued-operation counter when the accumulator takes it. The model counts
every channel-line with a nonzero weight and cannot predict losses, so its
count is exact for a window without a fault. For a window with a fault the
issued operations are at most the model's count and are otherwise not
specified.

9 Summation cascade
===================

The line value is the sum of the partial sums of every slice,

``V_l(n) = sum_k P_l,k(n)``

in 27 bits with sign. The bounds of section 8 keep ``|V| < 2^25`` for 128
channels, so the sum never wraps. The chain carries one line value per cycle
from slice 0 to the last slice, in the order of sample, then line. Each node
keeps a queue of two samples of its slice's partials and adds the head only
when its tag matches the chain token, and stops the chain until it does. A
node whose slice does not own sample ``n`` (asleep, section 12) passes the
token on unchanged. Each node latches its slice's wake sample ``w_k`` at
``wake_valid`` under the identifier of that window and keeps one per
identifier. It judges every token by the wake sample of the token's own
window and owns the samples from ``w_k`` on, so the tokens of an older
window still meet its partials after a newer window has published. A node
whose wake sample is ``NEVER_WAKE`` owns no sample. When its slice abandons a
window (section 12.2), the node drops its queued partials and sets the wake
sample of that window to ``NEVER_WAKE``, so every later token of the window
passes unchanged and none waits for a partial that will not come. The head node
creates the tokens at the pace of section 12.5. A tag mismatch is an
assertion failure, sets ``STICKY_ERR[1]``, raises ``FAULT`` and sets
``TAG_ERROR`` in the status of the window's lines.

10 Line-artifact corrector
==========================

10.1 Depth tables
-----------------

Gains and overlap weights come from 65-point tables of the window's bank,
linearly interpolated with ``k = n >> 8`` and ``f = n mod 256``:

``g_l(n) = GAIN[l][k] + (((GAIN[l][k + 1] - GAIN[l][k]) * f + 128) >>> 8)``

``v(n) = DEPTH_WEIGHT[k] + (((DEPTH_WEIGHT[k + 1] - DEPTH_WEIGHT[k]) * f + 128) >>> 8)``

10.2 No-overlap mode
--------------------

Each line is equalized with its own gain:

``out_l(n) = sat_24((V_l(n) * g_l(n) + 8192) >>> 14)``

10.3 Overlap mode
-----------------

In overlap mode transmit ``t`` has a partner when the previous accepted
window was not skipped, stored its lines 2 and 3, had transmit index
``t - 1``, the same frame number and overlap mode, and line sines 2 and 3
equal to this record's sines 0 and 1. The index ``t - 1`` does not wrap, so
transmit 0 never has a partner. Lines 2 and 3 of every overlap transmit are
written to the line store as ``sat_24(V)``, except for the frame's last
transmit (``tx_index = TX_PER_FRAME - 1`` of the window's bank), which
stores nothing. A transmit that follows the frame's last without a frame
start therefore has no partner. With ``B_k`` the stored line ``k + 2`` of
the partner and ``A_k = sat_24(V_k)``, line ``k`` (0 or 1) of a transmit with
a partner is

``out_k(n) = sat_24((v(n) * A_k + (32768 - v(n)) * B_k + 16384) >>> 15)``

with ``COMBINED`` set, and its status is the OR of its own window's status
and the stored lines' status (``MISSING_SAMPLE``, ``WINDOW_FAULT``,
``TAG_ERROR``). Without a partner lines 0 and 1 go out as ``sat_24(V)`` with
``NO_PARTNER``. The frame's last transmit writes its lines 2 and 3 as
``sat_24(V)`` with ``NO_PARTNER``. Output direction ``2 t + k`` is line ``k``
of transmit ``t``, and lines 2 and 3 of the last transmit are directions
``2 t + 2`` and ``2 t + 3``. A transmit index at or above ``TX_PER_FRAME`` is
not the frame's last, so it stores its lines, and its directions repeat those
of transmits of the frame.

The stored lines keep the frame number, transmit index, length ``W``, line
sines 2 and 3 and ``FORMAT`` of their transmit, taken when the corrector
plans that window, and its status, taken when the window leaves the
corrector. Stored lines whose next accepted window is not their partner
(including a skipped window and a no-overlap window) are written as records
of their own, directions ``2 t + 2`` and ``2 t + 3`` of their transmit, with
``NO_PARTNER``. Every header field of these records and their sample format
come from the kept values, never from the window that flushes them or from
the bank registers. The flush starts when the corrector plans the flushing
window, which is at its record deadline, or later once the previous window
has left the corrector. It emits sample ``m`` of stored line 2 and then of
line 3 once ``m`` periods have passed since the start, earlier only while a
sample of the window waits to overwrite a store word that the flush has not
yet read. Both records take their ring slots after every line of the storing
window and before any line of the flushing window. When the stored length
differs from the flushing window's length, the stored lines are dropped
instead: at the start of the flush each of them becomes a record with
``DROPPED`` added, ``samples = 0``, ``length`` equal to the stored ``W`` and
no data, with the same slot order. A window can therefore carry up to six
line records. The store keeps 2 x 16,384 samples of 24 bits as 4,096 words
of 192 bits (four depths of two lines) and is idle in no-overlap mode except
for such a flush.

10.4 Output formats
-------------------

A 24-bit record carries ``out``. A 16-bit record carries
``sat_16((out + 128) >>> 8)``.

10.5 Record status
------------------

The window status of a line record (``MISSING_SAMPLE``, ``WINDOW_FAULT``,
``TAG_ERROR``) is the status of its window once that status is final, which
is when the window records no more and its last line sample has left the
corrector. The window control then sets the window's final flag, which stays
set until the window identifier is taken by a later trigger. In the cycle
after the flag rises, the DMA copies the window status into every open
record of the window's lines 0 to 3. The header carries only that copy, and
the record never reads the window status again, so a header held back by
memory over any number of windows, past the reuse of its identifier
included, carries its own window's status. The header of such a record is
not issued before the copy. Stored lines written without a partner carry the
status kept with them.

Every other header field and the sample format of a record are taken when
its first sample reaches the DMA. A bank that is rewritten after its last
window has left the corrector therefore changes no record that is still
open or draining, and no stored line.

11 Transmit sequencer
=====================

11.1 Slots and binding
----------------------

The sequencer keeps four record slots. Each armed slot is tagged with its
transmit index and the bank generation whose frame-table base and geometry
it was fetched and validated with. On an accepted trigger for transmit ``t``
the sequencer binds a slot whose index and generation match the bank that the
trigger makes active and that no earlier window holds. Every other slot
that no window holds and that holds neither ``t + 1`` nor ``t + 2`` (as
defined below) is discarded, whether it is fetching, checking or armed, and
a demand fetch starts into a free slot. A check that has started runs to
its end even when its slot is discarded. When transmit ``t`` is triggered,
records ``t + 1`` and ``t + 2`` (modulo ``TX_PER_FRAME``) are prefetched if
not armed. A prefetch that crosses into the next frame uses the bank that
will be active then: the shadow bank when a commit is pending, otherwise the
active bank. A slot is released when its window's last tag has passed the
corrector, or at the deadline when the window is skipped.

Each record read carries its slot number as ``arid``. A slot that is released
at the deadline or discarded at a frame start while its read is outstanding
stays allocated until the read's last beat, because responses of one ID
return in order and a new read with the same ID would receive the old
record. The data of that read is dropped, and the slot is free after its
last beat.

11.2 Validation
---------------

A record is accepted only when every rule below holds.

.. table:: Record validation rules

   ===== ==================================================================================
   Rule  Condition
   ===== ==================================================================================
   V1    ``tx_index`` equals the trigger's transmit index
   V2    ``|sine_tx| <= 23170`` (45 degrees)
   V3    ``fnumber >= 8``
   V4    ``|sine_l^2 + cosine_l^2 - 2^30| <= 2^21`` for every line
   V5    ``spacing[j]`` in 3 to 8 for every zone
   V6    ``0 <= zone_bound[0] <= zone_bound[1] <= zone_bound[2] <= 16384``
   V7    each ``zone_bound[j]`` is a multiple of the larger spacing of zones ``j`` and ``j + 1``
   V8    every zone starts at or after ``ZMIN(spacing)``: 0, 128, 512, 2048, 8192, 16384 for spacings 3 to 8
   V9    delay range, below
   V10   four-line spread, below
   ===== ==================================================================================

The geometric rules V9 and V10 are taken over the dynamic aperture. Let
``Xm`` be the largest ``|X_g|`` over live channels with
``fnumber * |X_g| < 256 (W - 1)``, with ``W`` and the dead mask of the bank
the record is validated with. When no channel qualifies both rules hold. Let
``S5`` be the largest magnitude of ``sine_tx`` and the four line sines, ``S4``
that of the four line sines, ``Dsig`` the largest minus the smallest line
sine, and ``F = fnumber``.

V9 keeps every relative delay ``(rho - n) / 2`` within 248 samples. It holds
when both

``Xm * S5 <= 496 * 2^20``

``Xm^2 * (2^13 F^2 + 2^19 + 4 F S5) <= 2^13 (126976 + F Xm)^2``

hold. The first bounds the delay deficit of a deep channel by ``|xi| |s|``,
and the second the excess at the aperture edge by
``|xi| (sqrt(4 F'^2 + 1 + 4 F' s) - 2 F')`` with ``F' = F / 16``.

V10 defines the record's four-line spread as
``Dsig / 32768 * (Xm / 32) / (2 sqrt(m)) + 1/16`` samples, where
``m = 1 - S4^2 / 2^30`` when ``S4 * F <= 2^18`` and
``m = 1 + 64 / F^2 - 16 S4 / (32768 F)`` otherwise. The term ``1/16`` is the
margin for delay rounding and knot interpolation. The record is rejected when
the spread exceeds 13 samples. In integers the rule holds when

``(Dsig * Xm)^2 <= 207^2 * 16 * (2^30 - S4^2)`` if ``S4 * F <= 2^18``

``(Dsig * Xm)^2 * F^2 <= 207^2 * 2^19 * (2^15 F^2 + 2^21 - 16 S4 F)`` otherwise.

A rejected record, a record read with an error response and a record not
armed by the deadline skip the transmit. Each increments its counter and
raises ``RECORD_ERROR``.

11.3 Check schedule
-------------------

One checker validates the slots, one record at a time. A slot joins the
queue of the checker in the cycle after the last beat of its read. A burst
with an error response on any beat is not checked, and its slot is armed
with the error in that cycle. Whenever the checker is free it starts the
waiting slot that is bound to the newest window, or else the waiting slot
with the lowest number. A demand-fetched slot is bound from the cycle in
which its read is presented. A prefetched slot is bound from cycle
``c + 3`` for a trigger accepted in cycle ``c``. A slot that is discarded, or released at the
deadline, before its check starts is never checked, but a check that has
started always runs to its end.

A check that starts in cycle ``s`` arms its slot in cycle ``s + C``, and the
next check can start in that cycle. All ten rules are evaluated for every
record, and a broken rule does not end a check early. The check time ``C``
therefore depends only on the channel count ``N`` of the build and on two
conditions of the record, as the table below gives. In the table a record
has an aperture when ``Xm`` exists (section 11.2). ``S4`` and ``F`` are
those of rule V10, taken from the record's fields whether or not they are
valid.

.. table:: Check time

   ======================================= ============= ========== ===========
   Record                                  ``C``         ``N = 64`` ``N = 128``
   ======================================= ============= ========== ===========
   no aperture                             ``188 + N/2`` 220        252
   aperture, ``S4 * F > 2^18``             ``468 + N/2`` 500        532
   aperture, ``S4 * F <= 2^18``            ``472 + N/2`` 504        536
   ======================================= ============= ========== ===========

The longest check, ``Cmax = 472 + N/2``, is that of every record with an
aperture and ``S4 * F <= 2^18``. The product condition holds for every
record with ``F <= 8``, and for ``F = 16`` when every line sine lies within
plus or minus 16,384.

Only the slot of the newest window can be bound and waiting, because the slot
of an earlier window is armed or released by that window's deadline. Once a
slot is bound it therefore waits only for the check that is running when it
joins the queue. A bound slot whose last beat comes in cycle ``r`` is armed
by cycle ``r + Cmax + C``, and in cycle ``r + 1 + C`` when no check runs in
cycle ``r + 1``. A prefetched slot that joins the queue before it is bound
is armed by cycle ``c + 2 + 2 Cmax``, well before the deadline.

12 Power
========

12.1 Clocks
-----------

Each slice has two gated clocks, each through its own ``gmb_clock_gate``
inside ``gmb_slice``, and every RAM has gated clocks of its own inside
``gmb_ram_1rw`` (section 12.4). The slice gate enables come from
``gmb_power_ctrl``, which runs on the core clock with the registers, the
window control, the sequencer, the ingress front, the cascade nodes, the
corrector and the DMA.

.. table:: Gated clocks

   ====================== ========================== =====================================================
   Clock                  Gate instance              Parts
   ====================== ========================== =====================================================
   recording clock        ``u_record_gate``          ingress lane, buffer write pointer
   compute clock          ``u_compute_gate``         delay generator with the offset generator, square-root
                                                     engine and aperture weights, read scheduler and window
                                                     registers, line engines, slice accumulator
   memory clock           one per macro row or flop  macros or flop array of every ``gmb_ram_1rw``: the
                          array, in ``gmb_ram_1rw``  three buffer banks of each slice, the line store, the
                                                     line FIFO and the two register tables
   IQ clock ``iq_clk``    ``u_gate`` in              phase, table, mixer, coefficient, term and
                          ``gmb_iq_demod``           accumulator registers of the IQ demodulator
   ====================== ========================== =====================================================

A gate enable that is high in a cycle lets the gated flops take the clock
edge that ends that cycle, so it acts as a clock enable. Each
``gmb_clock_gate`` forces its enable high while reset is asserted, so the
synchronous reset reaches every gated flop. The enables that the power
controller drives to the gates are low in reset. When a gated clock stops,
every valid, event, count and RAM enable that leaves its domain is low.

12.2 Wake schedule
------------------

The power controller computes one wake sample per slice and window at the
deadline, from the record and the bank bound to the window. For slice ``k``
let ``f_k`` be the first sample at which any live channel of the slice has a
nonzero weight (section 7),

``f_k = min_g floor(A_g / 256) + 1`` over the live channels ``g`` of slice ``k``.

The live channel with the smallest ``|X_g|`` gives the minimum, so one
product per slice is formed. The wake sample is

``w_k = max(f_k - 16, 0)``

where 16 is the wake lead ``WAKE_LEAD``. A slice whose channels are all dead,
a slice with ``f_k >= W`` and every slice of a skipped window never wake.
Their wake sample is published as ``NEVER_WAKE`` (all ones, 32,767), which no
sample index reaches. The wake samples and resume points (section 12.6) of
all slices are published with a single pulse no later than slot 7 of period
``RECORD_DEADLINE + 1`` (241), so that the stop decision in slot 8 of that
period sees them.

A slice owns the samples ``w_k`` to ``W - 1`` of the window. Its compute clock
is enabled from the tick of period ``w_k + WAKE_PERIOD``, with
``WAKE_PERIOD = RECORD_DEADLINE + 2 = 242``, and a one-cycle wake pulse marks
that cycle. The slice presents its first partial for sample ``w_k`` and one
partial for every later sample. Its delay generator starts the transmit-axis
recursion at depth ``w_k`` (section 12.3), and its read scheduler starts every
channel with an empty window. Units on the compute clock take the window's
start from the wake pulse, never from ``window_start``, which they do not
see. Between the wake pulse and period ``w_k + L - 2`` (28 periods later) the
delay generator computes the initial state and the first two knots of every
line. The aperture only grows with depth, so a woken slice stays awake to the
end of the window.

The compute clock stays enabled until the slice accumulator has handed the
partials of sample ``W - 1`` (last flag) of the window to its cascade node,
including the handover cycle, and is low from the next cycle unless another
window of the slice needs it. With no stop from the cascade the handover of
sample ``n`` comes in cycle 14 after the tick of period ``n + L`` (section
12.5), so the compute clock of a slice that no later window needs stops
after slot 5 of period ``W + 272``.

A stop from the cascade delays the handover, and the compute clock then
stops in the cycle after the delayed last handover unless another window
of the slice needs it. Let the cascade hold a handover of the slice (valid
and stop high) for the last time before the window's last handover in cycle
``h``, and let ``r`` be the later of ``h + 1`` and the cycle after the slot
of the window's last channel sample (slot 8 of period ``W + 271``). Let
``N`` be the number of the window's channel samples that wait in the
backlog or are lost and have not left in cycle ``r``. ``N`` is at most eight
plus the number of lost channel samples. From cycle ``r + 1`` the read
scheduler hands on one of them per cycle, and each reaches the handover
eight cycles after it leaves, so the last handover comes no later than
cycle ``r + N + 8`` and the compute clock is low from cycle ``r + N + 9``,
or from the cycle after the abandonment below if that comes first.

A slice holds at most one window open. In the cycle before the
``wake_valid`` pulse of a newer window, a slice that has woken for the
older window and not yet handed over its last partial abandons it. The read
scheduler drops its backlog and its run of lost channel samples, the
transfer register, the line engines and the slice accumulator drop every
transfer and partial that they hold, and the cascade node drops its queued
partials and owns no later token of the older window (section 9). The power
controller closes the older window in the same cycle, so the compute clock
is low from the next cycle until the slice wakes for the newer window. The
publish comes at least 240 periods after the older window's last channel
sample and before any slice wakes for the newer window, so at that point
the slice holds nothing of the newer window and every register that it
clears belongs to the older one. A window is still open there only after a
stop from the cascade. The abandonment counts one window fault per slice
against the older window (``CNT_WIN_FAULT``, ``STICKY_ERR[0]``, ``FAULT``
and ``WINDOW_FAULT`` in the status of that window's lines), because the
partials that the slice drops need not have faulted before. The older
window's remaining tokens still leave the head, at up to one per cycle
once the newer record pulse has come (section 12.5), and the newer window's
tokens follow them. A newer window whose tokens have not left the head when
its slices present their partials has its handovers held like any window
under a stop.

The abandonment bounds the progress of the older window's tokens. Let the
slice abandon in cycle ``a``. From cycle ``a + 1`` its cascade node takes
every token of the older window that reaches it while the node's output is
free, so the token leaves one cycle later, and a token that the node holds
at its input leaves in the cycle after the first cycle with its output
free. When the head's own slice abandons, the head presents a token of the
older window in every cycle that follows a cycle with its output free, from
cycle ``a + 3`` until the window's last token has left. The remaining
``N`` tokens of the window therefore leave the head within ``N + 3`` cycles
of the abandonment plus the cycles in which its output is stopped.

The recording clock follows the recording schedule of section 12.6.

12.3 Recursion start at depth
-----------------------------

At wake the delay generator sets, for each channel, the state that the
recursion of section 6.2 would hold at sample ``w`` had it run from sample 0:

``q(w)``, ``Y(w)`` through ``E(w) = Y(w) - 128 (2 q(w) - 1)^2`` and the first
difference ``Y(w + 1) - Y(w) = 2^19 (2 w + 1) - X sine_tx``.

The root comes from the slice's square-root engine, which also serves the
knots of the line offsets. With ``s = isqrt(floor(Y / 8))`` from the engine,
``q = ((s >> 2) + 1) >> 1``, because ``isqrt(floor(Y / 128)) = floor(s / 4)``.
The decision variable follows from the engine's remainder
``R = floor(Y / 8) - s^2`` and the low bits of ``Y`` as

``E = 8 (R + d (2 s - d)) + (Y mod 8)``

with ``d = s - 4 (2 q - 1)``, which lies in 0 to 7. The transmit roots of
the eight channels at ``w`` are computed ahead of the first knot.

The first knot of each line is the last knot at or below ``w`` in the zone
that holds ``w``. Zone starts are multiples of their zone's spacing, so it
is ``w`` with its low ``spacing[j]`` bits cleared. The knot that follows it
is the second knot, and the interpolation of sample ``w`` uses both unless
``w`` is itself a knot. The delay generator reads the window identifier,
record, length, pitch and dead mask at the wake pulse and uses no other
window event.

12.4 Memories and data registers
--------------------------------

RAM enables are asserted only for a real access. A bank sees a write enable
only while its slice's recording clock runs and a read enable only while its
compute clock runs. The line store sees none in no-overlap mode except for
the flush of stored lines (section 10.3), and the line FIFO and the register
tables see none while idle.

Every RAM takes a clock edge only at the end of a cycle with an access.
``gmb_ram_1rw`` places one ``gmb_clock_gate`` in front of each row of macros
and one in front of the flop array, and its users are unchanged. The gate
enable of a row is the chip enable of its macros in that cycle (``i_en`` and
the row select), and that of the flop array is ``i_en``. By the rule of
section 12.1 the gate passes exactly the edge at which the macro samples the
access, so a macro with its chip enable low never sees an edge. The chip
enable, write enable, address and data keep their timing at the macro pins,
and the gate enable meets the setup of the clock-gate cell before the rising
edge, as the enable of a flop does. The enable is often formed in the cycle
of the access (the bank enables, the line FIFO's read grant, the table
request decode), and the timer checks that path as a clock-gating check,
with no exception. The row register of a wrapper with two rows of macros
(the line store) loads only on a read and stays on the core clock.

Read data change only at the edge that ends a read. They hold through
writes and cycles without an access, for the flop array and for both
macros. The flop array keeps its separate write and read enables on the
gated clock, and the macro simulation models, which update ``rd_out`` only on
a read, need no change. In reset the gates are open, as every
``gmb_clock_gate`` is, so a RAM takes every edge and makes whatever access
its enable asks for, as it does with the free-running clock, and its read
data hold through a reset only while its enable stays low. No unit relies on
the contents or read data of a RAM across a reset, because the register
tables are loaded again after reset and every other RAM is written before it
is read.

Each wrapper asserts that, in every cycle with reset released, the gated
clock of each row and of the flop array rises at the edge that ends the
cycle exactly when its enable is high (``a_clock_only_with_access``). A
toggle flop on the gated clock, compared on the core clock with the enable
of the cycle before, gives the check without sampling a clock. The
assertion is X-checked, so an unknown enable with reset released fails it,
because the gate then passes an unknown edge. Every RAM enable must
therefore be known from the first cycle after reset in a four-state run
from X. The slice assertions that a stopped slice clock leaves no RAM
enable stay as they are.

A data register loads only when its value will be used, so the ingress
front's beat registers and arrival counters load only while the block is
enabled or a window records, and pipeline data registers hold when their
valid is low. The beat registers must load while the block is enabled and
idle, because the beats of sample 0 can arrive before the trigger is
accepted.

12.5 Cascade pacing
-------------------

The head node creates the four tokens of sample ``n`` no earlier than the
tick of period ``n + L + CASCADE_PACE``, with ``CASCADE_PACE = 2``, whether
or not any slice owns the sample. The chain, the corrector and the flush of
stored lines therefore see at most four tokens per period, and no queue
downstream of the head can fill however the wake samples of the slices fall.

The pace follows from the slice pipeline. Channel 7 of sample ``n`` is
issued in slot 7 of period ``n + L`` and leaves the six engine stages in
cycle 13 after the tick, the accumulator queues the partials in cycle 14
and they head the node queue from cycle 15. The head's pace limit steps at
the tick, so the first token of sample ``n`` leaves the head in the cycle
after the tick of period ``n + L + CASCADE_PACE`` and reaches node ``k`` in
cycle ``19 + k``. No token waits for a partial, but a partial can wait for
its token. Node ``k`` keeps sample ``n`` in its queue of two samples until the
token of line 3 passes in cycle ``22 + k``, and the partials of sample
``n + 2`` are offered in cycle 32, so the handover of slice ``k`` is held for
up to ``max(0, k - 9)`` cycles per sample. The accumulator queue absorbs
that hold.
The head takes the period from the record pulse, which comes in period
``RECORD_DEADLINE``. Only the newest window is paced. A window behind a
later record pulse is past its pace and its remaining tokens leave at up
to one per cycle.

12.6 Recording schedule
-----------------------

A slice records only the samples that it can read. From its wake sample
``w_k`` the power controller forms the recording start

``r_k = max(0, w_k - RECORD_LEAD)``, with ``RECORD_LEAD = 264``,

and from it the resume point of the slice and window,

``R_k = r_k`` when ``r_k > WAKE_PERIOD`` (``w_k >= 507``), and ``R_k = 0``
otherwise and for a slice that never wakes.

In hardware ``R_k`` is ``w_k - 264`` for a slice that wakes with
``w_k >= 507`` and 0 otherwise, one subtract and one compare. It is formed
with ``w_k`` and published with it. The lead is the sum of the relative delay bound of
rule V9 (248 samples), the tap below the integer delay (1), the word
alignment and channel skew of the packing (7) and a margin of one word
(8). For a sample ``n >= w_k`` every integer delay is at least ``n - 249``,
because the delay error of section 14 (at most 1/32 sample) can take the
floor one sample below the bound. The window base then has
``8 b - c >= i_min - 8 >= n - 257`` (section 4.2), so no read at or after
the wake touches a sample below ``w_k - 257``, which is ``r_k + 7`` whenever
``r_k`` is nonzero, and every word that it reads satisfies ``8 k - c >= r_k``. The margin covers the floor with 7
samples to spare. A slice that wakes late issues nothing before
``f_k = w_k + 16``, so the real spare is 23 samples. The lead is kept from
``w_k`` rather than from ``f_k`` as a margin against any fault in the wake
computation. This costs 16 recording periods per paused slice.

The recording clock of slice ``k`` in a window is enabled as follows, with
cycles as in the window timeline of the interface specification:

* A slice that wakes with ``R_k`` zero records while ``recording`` is high.
* A slice with ``R_k`` nonzero stops its recording clock from the tick of
  period ``WAKE_PERIOD`` (242) and starts it again at the tick of period
  ``R_k``, so its clock is low in periods 242 to ``R_k - 1``. A one-cycle
  ``resume`` pulse marks the tick cycle of period ``R_k``.
* A slice that never wakes stops recording from the tick of period 242 to
  the fall of ``recording``.
* After ``recording`` falls the recording clock of every slice stays enabled
  until the first beat, that beat's cycle included, and for at most two
  periods, so that the ingress lane registers the end of recording before
  its clock stops.

The controller decides each stop in slot 8 of period 241 from the samples
published in the current window, and finds the tick of period ``R_k`` by
the same compare in slot 8 that finds a wake. A published flag, set by
``wake_valid`` and cleared at ``window_start`` and in reset, marks samples
of the current window. Without it the slice records and no stop is made,
because the held samples are those of the previous window (or the reset
values) until ``wake_valid``. The controller asserts that the flag is set
in slot 8 of period 241 of every window, that ``resume`` falls on a tick
with ``record_en`` high and in period ``R_k``, and that no resume is
pending at ``window_start``. The lane of a stopped slice is idle at the tick of period
242, because its last word of period 241 was written in slot 8. In the cycle of ``resume`` the
lane sets its sample count to ``R_k`` and the write pointer takes the phase
``R_k mod 8``. The lane then takes the beat of slot 1 of period ``R_k`` as
sample ``R_k`` and writes as in section 3.3, and the write pointer forms
the bank and row of word ``R_k >> 3`` on the recording clock by slot 8 of
period ``R_k`` (section 4.1). Words before the resume point are never
written in that window, and the read scheduler takes ``R_k`` at the slice's
wake pulse for the check of section 4.4. ``R_k`` is at most ``W - 281``,
because ``f_k <= W - 1``, so every pause ends at least 553 periods before
the next trigger can be accepted at the tick of period ``W + 272``. A pause
therefore never meets the next window's recording or its trigger.

With the beat of period ``W + 272`` present and no trigger in that tick
cycle, the recording clock of slice ``k`` runs in the cycles below, counted
from the tick of period 0, for a trigger accepted in cycle ``a`` (negative).
A trigger accepted in the tick cycle of period ``W + 272`` joins the last run
of the window to the first run of the next.

.. table:: Recording clock runs of one window

   ============================== ================================ ================================
   Slice                          First run                        Second run
   ============================== ================================ ================================
   wakes, ``R_k`` zero            ``a + 1`` to slot 1 of           none
                                  period ``W + 272``
   wakes, ``R_k`` nonzero         ``a + 1`` to slot 8 of           slot 0 of period ``R_k`` to
                                  period 241                       slot 1 of period ``W + 272``
   never wakes                    ``a + 1`` to slot 8 of           slot 0 to slot 1 of period
                                  period 241                       ``W + 272``
   ============================== ================================ ================================

The ingress front captures and counts every stream at every tick while the
window records, whatever the slices record (section 3.1). Missing and extra
beats, their counters, ``STREAM_ERROR`` and the ``MISSING_SAMPLE`` status of
every line are therefore those of the whole window. A missing beat before
``R_k`` changes no word of a paused slice, and one at or after ``R_k`` gives
zero samples in the words of that slice as in any slice.

The compute clock of an older window that the cascade holds ends at the
latest with its abandonment in period 240 or 241 of the newer window
(section 12.2), before the newer window stops any recording clock. The two
clocks are independent, and the older window makes its last bank read in
period ``W + 270`` of its own timeline, before the newer window's period 0. Its checks use the resume point taken
at its own wake. The newer window's resume point replaces it only at the
newer wake, when no request of the older window is left in the check stages.

A reset while a slice is paused opens every gate, so the lane and the write
pointer are reset with the slice, and clears the pause, the published resume
points (to 0), the published flag and the pending resume. After reset
``recording`` is low and the recording clocks stop. ``CTRL.ENABLE`` resets
to 0, so a trigger in the first cycle after reset is ignored and not
counted. The first trigger accepted after reset, with ``ENABLE`` set again,
starts a window from its trigger as in any window.

For the transmit of the gated-clock figures of the small build (64 channels,
``W = 2,048``, F-number 1, ``PITCH`` 256, no dead channel) the schedule is
given below as a worked example. Slices 2 to 5 record the whole window.

.. table:: Resume points of the small-build example

   ======== ======= ======= ======= ===========================
   Slice    ``f_k`` ``w_k`` ``R_k`` first word written (period)
   ======== ======= ======= ======= ===========================
   0, 7     785     769     505     512 (channel 7)
   1, 6     529     513     249     256 (channel 7)
   ======== ======= ======= ======= ===========================

13 Internal interfaces
======================

Every interface from the read scheduler on uses valid and stop. A transfer
happens in a cycle with valid high and stop low, and a stage holds its output
while stop is high. Stop originates only in the cascade. The read
scheduler keeps its period schedule. It presents each channel sample in its
slot, and a transfer held there by stop waits in a backlog of eight entries
that drains at one entry per period. A transfer that leaves the backlog late
with a nonzero weight, or that finds it full and is lost, is a window fault
(section 4.4). A lost transfer keeps its place in the order. Its tag and
channel leave after the backlog with weight zero, so every interface after
the read scheduler still carries channels 0 to 7 of every sample it owns
until the slice abandons the window. The read scheduler keeps one run of
lost transfers, because a slice holds at most one window open (section
12.2).

In specified operation no stop reaches the read scheduler. At the pace of
section 12.5 no node waits for a partial, and the corrector's 16-token input
FIFO never fills. Per period the corrector takes four tokens and at most the
two line samples of one flushed sample in nine cycles, and its longest pause,
the table load at a window's first token (ten cycles), queues at most five
tokens. This holds in
both builds, for back-to-back windows, slices that wake late, a window that
no slice owns and overlap mode with the flush of stored lines. The node queue
and the accumulator queue of slice ``k`` hold four samples, of which the pace
uses ``ceil((9 + k) / 9)``. A chain held at the corrector for ``D`` cycles
therefore stops the line engines of slice ``k`` only when ``D >= 19 - k``,
which is 4 cycles for slice 15 of the large build and 12 for slice 7 of the
small build. Each further stopped cycle puts at most one transfer into the
backlog, so the backlog absorbs a further stop of nine cycles (eight
transfers) before it loses one.

.. table:: Delay generator to read scheduler (one channel per transfer)

   ==================== ============== ===================================================
   Signal               Width          Meaning
   ==================== ============== ===================================================
   ``valid``, ``stop``  1, 1           handshake
   ``tag``              ``tag_t``      window, sample ``n``, last
   ``channel``          3              channel of the slice, 0 to 7 in order per sample
   ``delay_int[l]``     4 x 16         ``i_l``
   ``phase[l]``         4 x 6          ``phi_l``
   ``weight``           15             ``w``, zero means not issued
   ==================== ============== ===================================================

The delay generator presents sample ``n`` of channel ``c`` no later than slot
``c`` of period ``n + L - 2``. Inside the delay generator the offset
generator delivers, in the same order, the four rounded offsets
``(O_l(n) + 2) >>> 2`` of each channel sample no later than slot ``c`` of
period ``n + L - 4``.

.. table:: Read scheduler to line engines (one channel per transfer)

   ==================== ============== ===================================================
   Signal               Width          Meaning
   ==================== ============== ===================================================
   ``valid``, ``stop``  1, 1           handshake, one transfer per channel slot
   ``tag``              ``tag_t``      window, sample ``n``, last
   ``channel``          3              channel of the slice
   ``window``           336            the channel's three words, word ``b`` in bits 111:0
   ``tap_offset[l]``    4 x 5          ``o_l``
   ``phase[l]``         4 x 6          ``phi_l``
   ``weight``           15             ``w``
   ``fault``            1              window fault on this channel sample
   ==================== ============== ===================================================

.. table:: Slice accumulator to cascade node (one sample per transfer)

   ==================== ============== ===================================================
   Signal               Width          Meaning
   ==================== ============== ===================================================
   ``valid``, ``stop``  1, 1           handshake
   ``tag``              ``tag_t``      window, sample ``n``, last
   ``partial[l]``       4 x 22         ``P_l(n)``
   ==================== ============== ===================================================

.. table:: Cascade chain and cascade to corrector (one line value per transfer)

   ==================== ============== ===================================================
   Signal               Width          Meaning
   ==================== ============== ===================================================
   ``valid``, ``stop``  1, 1           handshake
   ``tag``              ``line_tag_t`` window, sample, last, line
   ``value``            27             running sum
   ==================== ============== ===================================================

The power controller drives the signals in the next table to every slice
and its cascade node. It watches each slice accumulator's handover (valid,
stop and the last flag of the tag) to end the compute clock. In the slice
the ingress lane and the write pointer take ``resume`` and ``resume_sample``
on the recording clock, and the read scheduler takes ``resume_sample`` on
the compute clock in the cycle of ``wake``. The published samples reset to
``NEVER_WAKE`` and the resume points to 0. ``wake_valid`` comes no later
than slot 7 of period 241 of its window.
The slice clears the compute
pipeline of section 12.2 on ``abandon`` as a synchronous reset of its valids,
in a cycle in which the compute clock runs, and the window control takes
``abandon`` and ``abandon_id`` for the fault count and status.

.. table:: Power controller to slice ``k`` and cascade node ``k``

   =================== ================ ==========================================================
   Signal              Width            Meaning
   =================== ================ ==========================================================
   ``record_en``       1                recording clock enable of the slice
   ``compute_en``      1                compute clock enable of the slice
   ``wake``            1                high in the first enabled cycle of the window's compute clock
   ``wake_window``     2                window identifier of that wake
   ``wake_sample``     15               ``w_k``, held from ``wake_valid`` to the next ``wake_valid``
   ``wake_valid``      1                one pulse per window when every ``wake_sample`` is set,
                                        by slot 7 of period 241
   ``resume_sample``   15               ``R_k``, 0 when the slice does not pause, held as ``wake_sample``
   ``resume``          1                high in the tick cycle of period ``R_k``, with ``record_en``
   ``abandon``         1                high in the cycle before ``wake_valid`` when the slice abandons its open window
   ``abandon_id``      2                identifier of the abandoned window, shared by every slice
   =================== ================ ==========================================================

The window control drives the signals in the next table to every unit. All
of them change only in the cycle of a tick, except the record and skip flag,
which are valid from the deadline pulse on.

.. table:: Window control outputs

   =================== ================ ==========================================================
   Signal              Width            Meaning
   =================== ================ ==========================================================
   ``window_start``    1                high in the tick cycle (slot 0) that starts period 0
   ``period``          16               period index of the newest window, 0 during period 0
   ``recording``       1                high from the cycle after acceptance until the tick of ``W + L``
   ``window_id``       2                identifier of the newest window
   ``record_valid``    1                high in slot 1 of period 240
   ``record``          ``record_t``     record bound to the newest window
   ``skip``            1                the newest window forms no lines
   ``length``          15               ``W`` of the newest window
   =================== ================ ==========================================================

The ingress front presents the beat captured at the tick of period ``p`` in
slot 1 of period ``p``, as sample ``p`` of the window.

The head of the chain (node 0) creates one token per line and sample of every
window that is not skipped, in sample order, whether or not any slice owns
the sample. The window control publishes the current window's start, tick,
period, identifier, descriptor and record, and receives window-done events
from the corrector. Error and count events travel as single-cycle pulses to
the registers, which take every event through one register stage. A counter,
an interrupt cause or a sticky bit therefore changes one cycle after the
pulse, and the rules of the register map for a clearing write in the cycle of
an event apply to that later cycle.

14 Error budget
===============

Both targets compare the design with a double-precision model fed with the
same corrected 14-bit samples, exact delays, the exact window function and
band-limited interpolation. The delay error of a channel-line is the applied
``D_l / 64`` minus the exact ``(n + rho_l) / 2``.

.. table:: Delay error budget (1/64 sample)

   ================================== ========
   Source                             Bound
   ================================== ========
   Transmit root rounding             0.50
   Knot roots rounding (1/256 steps)  0.25
   Knot interpolation (V8 spacing)    0.75
   Final rounding of the offset       0.50
   Total                              2.00
   ================================== ========

The total is 1/32 sample. The spacing limits of V8 bound the interpolation
error for line sines that differ by up to 0.02 at F-number 0.5, and the
delay-error monitor of the top-level tests measures the result.

.. table:: Error-to-signal budget for a 2.5 MHz pulse with 60 % bandwidth

   ========================================= ============
   Source                                    Estimate
   ========================================= ============
   Cubic interpolation at 16 samples/cycle   -65 dB
   Delay quantization to 1/64 sample         -53 dB
   Window index in steps of 1/128            -50 dB
   Coefficient, product and sum rounding     below -80 dB
   Target                                    -45 dB
   ========================================= ============

15 IQ demodulation
==================

The IQ demodulator takes the corrector's line samples, one token per cycle
at most, and hands records to the DMA. A record in RF mode passes through
unchanged. A record in IQ mode is mixed to baseband, low-pass filtered by a
transposed polyphase filter and decimated by ``D``, so it carries ``M = W /
D`` complex samples. The unit never stops the corrector.

15.1 Settings of a record
-------------------------

Each record takes its settings with its first token and keeps them to its
end. The corrector gives them with every token, from the bank of the
record's window for lines 0 to 3, and from the copy kept with the store for
flushed lines (section 15.8).

.. table:: Settings of a record

   ================ ======= ==========================================================
   Setting          Width   Meaning
   ================ ======= ==========================================================
   ``iq``           1       ``IQ_ENABLE`` of the bank, 0 for RF mode
   ``decim``        2       code ``c`` of ``DECIMATION``, ``D = 2^c``
   ``phase_inc``    16      ``P`` of ``IQ_PHASE_INC``, frequency ``P x 40 MHz / 2^16``
   ``format16``     1       ``FORMAT`` of the bank, for RF and IQ samples alike
   ``bank``         1       bank whose ``IQ_COEFF`` table the record reads
   ================ ======= ==========================================================

The filter has ``N = 8 D`` taps ``h[k] = IQ_COEFF[k]`` (``k`` from 0 to
``N - 1``) of the record's bank, signed with 16 fraction bits. Entries from
``N`` to 63 are not used. The coefficients are read per sample, which is why
the bank lock of section 15.7 lasts until the record has left the unit.

15.2 Phase and table
--------------------

The phase of sample ``n`` is taken from the sample index of its token, never
from a running sum, so it is referenced to sample 0 of the window whatever
tokens came before:

``theta(n) = (n * P) mod 2^16``

The table phase is ``p = ((theta + 32) >> 6) mod 1024``, with quadrant ``q =
p >> 8`` and ``a = p mod 256``. A constant quarter-wave table of 257 entries
``T[i] = round(131071 * sin(pi * i / 512))`` gives the cosine and sine with
17 fraction bits.

.. table:: Cosine and sine from the quarter-wave table

   ===== ================= =================
   ``q`` ``cos``           ``sin``
   ===== ================= =================
   0     ``T[256 - a]``    ``T[a]``
   1     ``-T[a]``         ``T[256 - a]``
   2     ``-T[256 - a]``   ``-T[a]``
   3     ``T[a]``          ``-T[256 - a]``
   ===== ================= =================

15.3 Mixer
----------

The 24-bit line sample ``z(n)``, the corrector's ``out`` before any 16-bit
rounding, is mixed with ``e^(-j theta)``:

``xi(n) = (z(n) * cos + 2^16) >>> 17``

``xq(n) = (z(n) * (-sin) + 2^16) >>> 17``

The negated sine fits 18 bits because ``|T[i]| <= 131071``. Both results
fit 24 bits, so the mixer never saturates.

15.4 Filter
-----------

Output ``m`` of a record (0 to ``M - 1``) is

``y(m) = sum over k = 0 .. N - 1 of h[k] * x(m D + 4 D - k)``

with ``x`` zero outside samples 0 to ``W - 1``. For an even-length
symmetric filter output ``m`` therefore lies at depth ``m D + 1/2``. The
sum is formed in transposed form. Sample ``n`` has ``u = ceil(n / D)``, so
``u = (n + D - 1) >> c``, and ``r = (u D - n)``, which is ``(-n) mod D``.
It feeds the eight outputs ``m = u - 4 + j`` (``j`` from 0 to 7) with the
coefficient ``h[j D + r]``, and each term is

``t = (x * h[j D + r]) >>> 8``

taken for I and Q alike. Only outputs with ``0 <= m < M`` are accumulated.
Each such term pair (one sample and one output) is one IQ operation, so a
sample makes up to eight and a record of ``W`` samples makes ``8 W - 16 D``.
The I and Q accumulators of an output are 40 bits. The first term of an
output replaces its accumulator instead of adding to it. The first sample of
output ``m`` is ``max(0, (m - 4) D + 1)``, so the replacing terms are those
with ``j = 7`` and ``r = D - 1``, and every term of sample 0. No accumulator
therefore needs a reset, and a record never sees the sums of a record cut
off by a reset. A term fits 33 bits and an output sums at most 64 of them,
so the accumulators never overflow.

``yi(m) = sat_24((acc_i(m) + 128) >>> 8)``, and ``yq(m)`` likewise.

Every value saturated by ``sat_24``, I and Q counted apart, increments
``CNT_IQ_SAT`` and sets ``SATURATED`` in the header of its record. A 16-bit
IQ record carries ``sat_16((y + 128) >>> 8)`` for I and Q, as for RF samples
(section 10.4). That 16-bit rounding is the DMA's and is neither counted
nor flagged, as for RF records.

15.5 Emission
-------------

Output ``m`` is complete once sample ``(m + 4) D`` has added its term, so a
token whose sample has ``n mod D = 0`` and ``u >= 4`` emits output ``u - 4``
after its terms. The token that carries the last flag, sample ``W - 1``,
adds its terms and then emits the outputs from the lowest not yet emitted
to ``M - 1``. These are the four tail outputs ``M - 4`` to ``M - 1``, with
zero padding, and at ``D = 1`` the regular output ``M - 5`` before them, so
the last token of a record emits five outputs at ``D = 1`` and four
otherwise. The slot of an emitted output is taken by output ``m + 8``,
whose first term replaces it (section 15.4).

A token with ``DROPPED`` set (a record dropped at the corrector, section
15.9) makes no terms and no outputs and counts no operation, whatever its
``iq`` setting. It is handed on as one open token with ``last`` set.

The outputs of a record leave in order ``m = 0`` to ``M - 1``. The first
token of every record also produces an open token, which carries no sample
and the record's header fields, so the DMA allocates the record's slot in
the order of the records' first tokens, exactly as for RF records. In an RF
record the first sample is itself the open token. Every token that the unit
hands on, open, RF sample or IQ output, leaves through one output stage, at
most one per cycle, in the order of the input tokens that made them.

15.6 Throughput, queue and latency
----------------------------------

The unit accepts a token in every cycle. Every token reaches the output
queue nine cycles after it is captured, whatever its kind, and pushes at
most five entries there: its open token, RF sample or regular output,
and up to four tail outputs. The queue pops one entry per cycle.

The queue holds 32 entries. At most six records are open, and only a last
token pushes more than one entry, so the six last tokens of one burst push
at most 30 entries while the queue pops one per cycle. Every other token
pushes at most one entry, so it never grows the queue, and the queue holds
at most 26 entries after six last tokens in consecutive cycles at ``D =
1``. A record spans at least 256 samples, one per period, so after such a
burst no last token comes for over 2,000 cycles, in which the queue
drains. Thirty-two entries therefore suffice. An assertion checks that the
queue never overflows.

A record number takes a first token only after every token of its previous
record has left the unit. The corrector gives lines 0 to 3 records 0 to 3
and stored lines records 4 and 5, so a number is used again only by a later
window, at least 240 periods later. Every token and output therefore leaves the unit at
most 41 cycles after its token was captured, and 42 cycles after it left the
corrector. The operation count of a token reaches the registers' event
stage four cycles after its capture and the saturation count nine cycles
after it, so neither is aligned with the output that it belongs to.

15.7 Clocks, reset and bank lock
--------------------------------

The input register, the record-open flags with each record's settings and
header fields, the token pipeline of valid and record bits, the queue and
the output register run on the free clock. The phase, table, mixer,
coefficient, filter and accumulator registers run on the unit's gated
clock, through ``gmb_clock_gate``, enabled while an IQ token is in the
input register or in any gated stage, and forced on while reset is
asserted. The first token of a window is captured by the free clock and
opens the gate, so it is never lost. An RF-only window, and the time
between windows, give the gated clock no edge. A cycle without a token
loads no operand register.

A reset clears every open record, the pipeline valids and the queue. While
``i_rst_n`` is low the unit takes no token. The operation and saturation
counts are qualified by the valids of the free clock, so a reset or a
stopped gate never counts.

The unit holds bank ``b`` from the cycle in which it captures the first
token of a record of bank ``b`` until that record's last token has left it,
whatever the record's mode. The hold is registered, so it rises in the
cycle after that capture, and the window's own in-flight state covers that
cycle. The bank of a flushed or dropped stored line is
the flushing window's bank (section 15.8), which that window holds anyway,
so a stored line never holds a bank of its own. The shadow bank is locked while the unit holds
it, besides the rules of the interface specification, so the lock after a
swap lasts until the last token bound to the old bank has left the IQ
demodulator.

15.8 Stored lines
-----------------

When the corrector plans a window that stores its lines 2 and 3, it keeps
with them, besides the fields of section 10.3, the window's ``iq``,
``decim``, ``phase_inc`` and ``FORMAT`` and the bank generation
``BANK_GEN`` at that plan, which is the generation of the window. Flushed
lines take these kept settings, never the bank's. A stored line whose kept
``iq`` is set and whose kept generation differs from the flushing window's
generation is dropped, as a stored line of another length is: it becomes a
record with ``DROPPED``, ``samples = 0``, ``length`` equal to the stored
``W`` and no data, because its coefficients may no longer exist. A flushed
IQ line of the same generation reads the coefficients of the flushing
window's bank, which is its own, because the active bank cannot change
within one generation. A stored RF line is flushed whatever the generation.
The ``bank`` setting of every flushed or dropped stored line is the flushing
window's bank. A line dropped by this rule counts in ``CNT_LINE_DROP`` and
raises ``LINE_DROP``, as a line dropped for its length does.

15.9 Interfaces of the IQ demodulator
-------------------------------------

The corrector drives the line stream of the next table into the IQ
demodulator, which has no stop. ``sample``, ``value`` and the settings are
valid with every token, the header fields with ``first``, and ``status``
again with ``last``, which is the status the DMA keeps. A record
dropped at the corrector carries sample index 0.

.. table:: Corrector to IQ demodulator (one line sample per transfer)

   ==================== ============== ===================================================
   Signal               Width          Meaning
   ==================== ============== ===================================================
   ``valid``            1              one token
   ``record``           3              0 to 3 for lines 0 to 3, 4 and 5 for stored lines 2 and 3
   ``first``, ``last``  1, 1           first and last sample of the record
   ``sample``           15             sample index ``n`` of the token
   ``value``            24             ``out``, 24 bits
   ``format16``         1              ``FORMAT`` of the record
   ``iq``               1              ``IQ_ENABLE`` of the record
   ``decim``            2              decimation code of the record
   ``phase_inc``        16             ``P`` of the record
   ``bank``             1              coefficient bank of the record
   ``window``           2              window of the line, for records 0 to 3
   ``frame``            16             header field
   ``tx_index``         12             header field
   ``number``           2              line of the transmit
   ``overlap``          1              header mode bit
   ``direction``        16             header field
   ``angle``            16             header field
   ``length``           15             ``W``
   ``status``           8              status known at the corrector
   ==================== ============== ===================================================

A record dropped at the corrector is one token with ``first``, ``last`` and
``DROPPED`` set, and the unit hands it on as an open token with ``last``
set and no sample. The IQ demodulator drives the stream of the next table
into the DMA. The header fields and settings are valid with ``open``.

.. table:: IQ demodulator to DMA (one token per transfer)

   ==================== ============== ===================================================
   Signal               Width          Meaning
   ==================== ============== ===================================================
   ``valid``            1              one token
   ``record``           3              as above
   ``open``             1              first token of the record, allocates its slot
   ``data``             1              the token carries a sample
   ``last``             1              last token of the record
   ``value``            24             RF sample, or ``yi``
   ``value_q``          24             ``yq``, zero in RF records
   ``saturated``        1              ``yi`` or ``yq`` of this output saturated
   ``format16``         1              16-bit samples
   ``iq``, ``decim``    1, 2           mode and decimation code
   header fields        as above       ``window`` to ``status`` as from the corrector,
                                       ``status`` as taken with the last input token
   ==================== ============== ===================================================

The DMA takes a token in every cycle, also several tokens of one record in
consecutive cycles, as the tail of an IQ record gives.

The registers drive both banks' ``IQ_ENABLE``, ``DECIMATION``,
``IQ_PHASE_INC`` and the 64 coefficients of each bank to the corrector and
the IQ demodulator, and take from the IQ demodulator the bank hold of
section 15.7, a count of IQ operations per cycle (0 to 8) and a count of
saturated values per cycle (0 to 10), each through their event stage.

.. table:: Ports of the IQ demodulator ``gmb_iq_demod``

   ========================= ===== ================== ==================================================
   Port                      Dir   Type               Meaning
   ========================= ===== ================== ==================================================
   ``i_clk``, ``i_rst_n``    in    1, 1               free clock, synchronous reset
   ``i_line_valid``          in    1                  corrector token
   ``i_line_record``         in    3                  record 0 to 5
   ``i_line_first``          in    1                  first token of the record
   ``i_line_last``           in    1                  last token of the record
   ``i_line_sample``         in    ``sample_index_t`` ``n``
   ``i_line_value``          in    ``out_t``          ``z(n)``
   ``i_line_settings``       in    ``iq_settings_t``  settings of the record
   ``i_line_window`` ...     in    as the corrector   ``window``, ``frame``, ``tx_index``, ``number``,
                                                      ``overlap``, ``direction``, ``angle``, ``length``,
                                                      ``status``
   ``i_coeff[2]``            in    ``iq_table_t``     ``IQ_COEFF`` of banks 0 and 1
   ``o_out_valid``           out   1                  token to the DMA
   ``o_out_record``          out   3                  record
   ``o_out_open``            out   1                  open token
   ``o_out_data``            out   1                  the token carries a sample
   ``o_out_last``            out   1                  last token of the record
   ``o_out_value``           out   ``out_t``          RF sample or ``yi``
   ``o_out_value_q``         out   ``out_t``          ``yq``
   ``o_out_saturated``       out   1                  ``yi`` or ``yq`` saturated
   ``o_out_format16``        out   1                  with ``open``
   ``o_out_iq``              out   1                  with ``open``
   ``o_out_decim``           out   2                  with ``open``
   ``o_out_window`` ...      out   as the inputs      header fields, with ``open``
   ``o_bank_hold``           out   2                  the unit holds a record of bank 0 or 1
   ``o_ops_increment``       out   4                  IQ operations of this cycle, 0 to 8
   ``o_sat_increment``       out   4                  saturated values of this cycle, 0 to 10
   ========================= ===== ================== ==================================================

The gated clock of the unit is the net ``iq_clk`` of ``gmb_iq_demod``.

16 Multi-line acquisition and compounding
=========================================

16.1 Line modes
---------------

The banked field ``LINE_MODE`` selects the number of receive lines ``L``
that every transmit of the bank forms. The lines form ``G = L / 4`` line
groups, and group ``g`` holds lines ``4 g`` to ``4 g + 3``.

.. table:: Line modes

   ============= ====== ====== ============== =====================================
   ``LINE_MODE`` ``L``  ``G``  Record         Modes of the record
   ============= ====== ====== ============== =====================================
   0             4      1      64 bytes       focused, overlap or no overlap
   1             8      2      128 bytes      focused or diverging, no overlap,
                                              compounding or none
   2             16     4      128 bytes      as for 8 lines
   3             none   none   none           every record of the bank is rejected
   ============= ====== ====== ============== =====================================

A bank with ``LINE_MODE = 0`` is a four-line bank. It behaves exactly as
sections 1 to 15 state, with the same records, record limits, port timing,
delay bounds and clock activity, except that the compute clock of a slice
whose cascade node is held stops up to three cycles earlier, as section
16.8.4 gives, because the chain carries one group token per sample. Lines 4
to 15, line groups 1 to 3, the
second and third root engines and back-end lane 1 take no clock edge in a
four-line transmit.

The top-level parameter ``MAX_LINES`` (4, 8 or 16) sets how many lines the
hardware holds. Both shipped builds have ``MAX_LINES = 16``. Smaller values
exist for proofs and reduced layouts, and a bank whose ``L`` exceeds
``MAX_LINES`` has every record rejected.

16.2 Geometry of a diverging transmit
-------------------------------------

A diverging transmit has a virtual source ``V = (x_v, z_v)`` behind the
array (``z_v < 0``). The record carries it as the integers
``Xv = 32 x_v`` and ``Zv = 32 z_v``, in the units of ``X_g`` (section 5).
Line ``l`` has sine ``s_l = sigma_l / 32768``, and its focal point at sample
``n`` is ``P_l(n) = n (s_l, sqrt(1 - s_l^2))``, the point of the receive path
of section 5, whose direction is given by the sine alone. The record's
cosine ``gamma_l`` serves only the validation. The transmit path is

``t_l(n) = |P_l(n) - V| - |V|``

for a diverging transmit and ``t_l(n) = n`` for a focused one, so the
wavefront passes the array origin at time zero. The delay of channel ``g`` on
line ``l`` is ``32 t_l + 32 rho_l`` in 1/64 sample. The transmit-axis
recursion of section 6.2 is unchanged and still gives ``32 n + q(n)``. The
difference ``32 (t_l - n)`` is the transmit term. It depends on the line and
the depth only and joins the line offset at the knots.

The delay generator computes the cosine of every line of a diverging window
to 22 fraction bits, ``c_l = (isqrt((2^30 - sigma_l^2) 2^16) + 1) >> 1``. In
the scale of section 6.1 the transmit radicand of line ``l`` is

``Yv_l(n) = 2^19 n^2 + 2^9 (Xv^2 + Zv^2) - n Xv sigma_l - ((n Zv c_l) >>> 7)``

which lies within 1 of ``512 (32 |P_l - V|)^2``. Its finer root
``rv_l(n)`` is taken with the rule of section 6.3, and ``rv_0`` is that of
``Yv`` at ``n = 0``, which is ``round(128 |V|)`` and the same for every
line. The transmit term at a knot, in 1/256 sample, is

``T_l(n_k) = rv_l(n_k) - rv_0 - 128 n_k``

and zero for a focused transmit. The knot value of line ``l`` and channel
``g`` becomes ``O_l(n_k) + T_l(n_k)``, which is interpolated and rounded as
``O_l`` is in section 6.3. The exact widths, the validation of the source,
the error budget and the root schedule are given in section 16.6.

16.3 Back-end lanes
-------------------

The corrector output, the IQ demodulator and the DMA input carry two lanes,
each at most one token per cycle. In a four-line bank every record uses
lane 0 with the record numbers of section 15, as before. In 8- and 16-line
banks line ``l`` of a window uses lane ``l mod 2`` and keeps its order on
that lane. Its lane record number is ``l >> 1``, so each lane carries at
most eight records of a window.

16.4 Shared definitions
-----------------------

The definitions in the next table are fixed in ``gmb_pkg`` and used by every
unit of the feature.

.. table:: Shared definitions of multi-line acquisition

   ============================ ========= ==============================================
   Name                         Value     Meaning
   ============================ ========= ==============================================
   ``LINES_PER_GROUP``          4         lines of one group token
   ``MAX_GROUPS``               4         line groups of a 16-line bank
   ``LINE_GROUP_WIDTH``         2         group index of a tag
   ``LINE_NUMBER_WIDTH``        4         line number 0 to 15 of a header or record
   ``LINE_MODE_WIDTH``          2         ``LINE_MODE`` code
   ``WIDE_RECORD_BYTES``        128       record of an 8- or 16-line bank
   ``WIDE_RECORD_BEATS``        8         its read burst, ``arlen = 7``
   ``NUM_LANES``                2         back-end lanes
   ``LANE_RECORDS``             8         records per lane and window in 8- and
                                          16-line banks
   ``MAX_GROUP_SIZE``           8         largest ``N_c``
   ``COMPOUND_SAMPLES``         131,072   samples of the compounding store
   ``COMPOUND_WORDS``           16,384    words of 192 bits
   ``SOURCE_WIDTH``             32        ``Xv`` and ``Zv`` fields
   ``ST_INCOMPLETE``            9         header status bit
   ``IRQ_COMPOUND_LOSS``        7         interrupt cause bit
   ============================ ========= ==============================================

A group token is the unit of the cascade from the slice accumulator on. It
carries the tag of section 2.3, the group index ``g`` and the four 27-bit
values of lines ``4 g`` to ``4 g + 3`` (22-bit partials from the slice
accumulator). In a four-line bank ``g`` is 0 and the token carries the
four lines as one sample does today. A period carries at most ``G`` group
tokens per sample, in the order of sample, then group.

The compounding store keeps 16,384 words of 192 bits behind
``gmb_ram_1rw``. A word holds eight samples of 24 bits. In 8- and 16-line
banks word ``a`` holds lines ``8 h`` to ``8 h + 7`` of depth ``n`` with
``a = n`` for ``L = 8`` and ``a = 2 n + h`` for ``L = 16``, line ``8 h + j``
in bits ``24 j + 23 : 24 j``. In a four-line bank the store keeps the two
overlap lines as the released line store does, four depths of two lines per
word in words 0 to 4,095, so its accesses per sample are those of release
1.1.
