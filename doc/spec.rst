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

   ========================= ========================== ==============================================
   Unit                      Module                     Instances
   ========================= ========================== ==============================================
   Registers                 ``gmb_regs``               1
   Window control            ``gmb_window_ctrl``        1
   Transmit sequencer        ``gmb_sequencer``          1
   Ingress front             ``gmb_ingress_front``      1
   Ingress lane              ``gmb_ingress_lane``       1 per slice
   Sample buffer             ``gmb_sample_buffer``      1 per slice
   Delay generator           ``gmb_delay_gen``          1 per slice
   Line engine               ``gmb_line_engine``        16 per slice, in four line groups
   Slice accumulator         ``gmb_slice_acc``          1 per slice
   Slice                     ``gmb_slice``              1 per slice
   Cascade node              ``gmb_cascade_node``       1 per slice
   Line-artifact corrector   ``gmb_artifact_corrector`` 1
   IQ demodulator            ``gmb_iq_demod``           2, one per back-end lane
   Output DMA                ``gmb_output_dma``         1
   Power controller          ``gmb_power_ctrl``         1
   ========================= ========================== ==============================================

The IQ demodulator sits between the corrector and the DMA. In RF mode it
passes the line samples on unchanged, and in IQ mode it mixes each line to
baseband, filters and decimates it (section 15).

``gmb_artifact_corrector`` holds the corrector's logic (``gmb_corrector``)
and its line store (``gmb_line_store``) side by side. The wrappers
``gmb_ram_1rw``, ``gmb_clock_gate`` and ``gmb_sync_fifo`` are shared.
Types, widths and layouts live in ``gmb_pkg``.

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
``g`` is inside the aperture at sample ``n`` when it is live (dead bit clear),
``A_g < 256 n`` and, in a four-line bank, ``n >= FOUR_LINE_APERTURE_DEPTH``
(32). Inside the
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

The depth floor ``FOUR_LINE_APERTURE_DEPTH`` keeps the first knot intervals,
where the line offset of a channel near the array centre bends most, out of
every issued sample, and with rule V21 it bounds the knot interpolation
(section 14). The 32 samples span about 0.6 mm of depth at 1,540 m/s, and
every line is zero there. Eight- and 16-line banks have a floor of their own
(section 16.6.6).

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
   V21   line offsets, ``25 Dtx <= 256 F^2``, below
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

V21 bounds the knot interpolation of the line offsets (section 14). ``Dtx``
is the largest ``|sine_l - sine_tx|`` over the four lines and ``F`` is the
``fnumber`` field. The rule admits line sines within 655 (0.020) of the
transmit sine at F-number 0.5 and within 2,621 (0.080) at F-number 1, so the
four lines of a transmit of a 128-line sector of plus and minus 45 degrees
are accepted at every F-number. Unlike V9 and V10 it holds or fails whether
or not the record has an aperture.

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
next check can start in that cycle. All eleven rules are evaluated for every
record, and a broken rule does not end a check early. Rule V21 is formed
beside the steps of the check and adds no cycle to it. The check time ``C``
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

``f_k = max(min_g floor(A_g / 256) + 1, 32)`` over the live channels ``g`` of slice ``k``

in a four-line bank, where 32 is the depth floor ``FOUR_LINE_APERTURE_DEPTH``,
and ``f_k = min_g floor(A_g / 256) + 1`` in 8- and 16-line banks (section
16.6.7). The live channel with the smallest ``|X_g|`` gives the minimum, so
one product per slice is formed. The wake sample is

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

The valid and stop of an interface inside the block are formed from the
registers of its units and their inputs alone, and the reset does not force
them. Every register that decides a transfer is reset synchronously, so from
the first edge of a reset every valid is low and no unit takes a transfer,
whatever a stop shows. The reset therefore reaches each register only
through that register's own reset, and never through the handshake logic
of a neighbouring stage. Only the ports of the block are held by
``i_rst_n`` (Ganges-MLA Interface Specification, section Reset). The
abandonment of section 12.2 is the exception among the inner handshakes: a
slice offers no handover to its node or to the power controller in the
cycle of ``abandon``, because the accumulator drops its partials at the end
of that cycle.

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

   ========================================== ========
   Source                                     Bound
   ========================================== ========
   Transmit root rounding                     0.50
   Knot roots rounding (1/256 steps)          0.25
   Rounding of the interpolated knot value    0.125
   Interpolation of the line offset           0.625
   Final rounding of the offset               0.50
   Total                                      2.00
   ========================================== ========

The total is 1/32 sample. The interpolation error of a function over an
interval of ``h`` samples is at most ``h^2 / 8`` times its largest second
derivative there. The line offset ``32 (rho_l - rho_tx)`` bends most where a
channel near the array centre has just entered the aperture of a steep
line, and its bend grows with the distance ``Dtx`` of the line sines from
the transmit sine and falls with the square of the F-number. The depth
floor of section 7 keeps the samples below 32 out of the aperture, and rule
V21 bounds ``Dtx / F^2``. Neither has a closed bound, so the interpolation
line rests on a sweep of the exact geometry: both builds, ``PITCH`` 16 to
400, F-numbers 0.5 to 8, transmit sines from -23170 to 23170, line sines at
the limits of V10 and V21 on either side of the transmit sine and centred on
it, and the coarsest knot spacings that V8 allows. The worst interpolation
error found is 0.44/64 sample, 30 % below the line. The sweep is the test
``test_four_line_delay_budget``, run by ``make test``, which also checks the
total of every issued channel-line of the fixed-point model against 2.00.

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

16.5 Records, validation and registers
--------------------------------------

16.5.1 Record read
^^^^^^^^^^^^^^^^^^

The sequencer reads every record with the line mode of the bank that it
fetches the record with, which is the bank that the record's window will be
bound to: the active bank, or for a prefetch that crosses into the next
frame the shadow bank when a commit is pending (section 11.1). A slot keeps
that line mode with its index, generation and bank. Because a slot is bound
only to a trigger whose generation it carries, and a bank cannot be written
while it is active or committed, the line mode at the read, at the check and
in the window are the same.

The read of each line mode is given in the next table, with ``B`` the
frame-table base of the bank and ``t`` the transmit index.

.. table:: Record read by line mode

   ============= ================ =========== ======== =====================================
   ``LINE_MODE`` Address          ``arlen``   Beats    Check
   ============= ================ =========== ======== =====================================
   0             ``B + 64 t``     3           4        rules V1 to V10 and V21, section 11.2
   1, 2          ``B + 128 t``    7           8        rules V1 to V8 and V11 to V20
   3             none             none        none     rejected by V11 without a read
   ============= ================ =========== ======== =====================================

A record of a bank that breaks rule V11 (``LINE_MODE`` 3, ``L`` above
``MAX_LINES``, or bit 6 of the base set in an 8- or 16-line bank, which
would make a burst cross a 4 KB boundary) is not read. Its slot is
allocated when its read would be presented, holds no ``arid``, is armed
rejected in the next cycle and never uses the checker. It is counted in
``CNT_REC_REJECT`` at the deadline like any rejected record.

Every slot counts the beats of its burst in a one-hot register of eight
bits, and ``rlast`` must come with beat 3 of a four-line read and beat 7 of
a wide read. A slot stores bytes 0 to 33 of every record and bytes 64 to
127 of a wide record, 784 bits, each beat on the edge that ends its
handshake cycle. Bytes 34 to 63 are not stored. A slot joins the check queue
in the cycle after its last beat, as in section 11.3.

16.5.2 Record of a window
^^^^^^^^^^^^^^^^^^^^^^^^^

The window control publishes the record of every window as a
``wide_record_t``, beside the released ``record_t``, on ``o_wide_record``
(the newest window) and ``o_wide_record_table`` (one per window
identifier), in the same cycles as ``o_record`` and ``o_record_table``
(section 13). Every unit that needs a field of section 16 reads it from
this type. The fields are listed in the next table in the order of the
packed type, most significant first.

.. table:: Fields of ``wide_record_t``

   ==================== ======================== =================================================
   Field                Type                     Value
   ==================== ======================== =================================================
   ``tx_index``         12                       record bytes 0 and 1, bits 11:0
   ``line_mode``        2                        ``LINE_MODE`` of the bank validated with
   ``overlap``          1                        mode bit 0, 0 in every accepted wide record
   ``shape``            ``SHAPE_WIDTH``          mode bits 2:1
   ``diverging``        1                        mode bit 3 of a wide record, 0 in a four-line one
   ``compound``         1                        mode bit 4 of a wide record, 0 in a four-line one
   ``fnumber``          ``FNUMBER_WIDTH``        byte 3
   ``sine_tx``          ``sine_t``               bytes 4 and 5
   ``group_size``       4                        ``N_c``, byte 6 with compounding, 1 otherwise
   ``position``         3                        ``k``, byte 7 with compounding, 0 otherwise
   ``source_x``         32, signed               ``Xv`` of a diverging record, 0 otherwise
   ``source_z``         32, signed               ``Zv`` of a diverging record, 0 otherwise
   ``zone_bound[3]``    3 x ``ZONE_BOUND_WIDTH`` bytes 24 to 29, bits 14:0 of each
   ``spacing_log2[4]``  4 x ``SPACING_WIDTH``    bytes 30 to 33, bits 3:0 of each
   ``sine[16]``         16 x ``sine_t``          lines 0 to ``L - 1``, 0 beyond ``L``
   ``cosine[16]``       16 x ``sine_t``          lines 0 to ``L - 1``, 0 beyond ``L``
   ==================== ======================== =================================================

In a four-line record ``sine[0..3]`` and ``cosine[0..3]`` come from bytes 8
to 23 and the other lines are 0. In a wide record line ``l`` comes from
bytes ``64 + 2 l`` and ``96 + 2 l``. A field that the record does not use is
given as the value in the table, never as the raw bytes, so a unit can use
``group_size``, ``position`` and the source without testing the mode bits.
The released ``record_t`` holds the fields of lines 0 to 3, and
``record_extension_t`` the others (``line_mode`` to ``source_z`` and lines
4 to 15). ``extend_record`` joins the two into a ``wide_record_t`` and
``four_line_record`` returns the ``record_t`` of a ``wide_record_t``. In a
four-line bank the ``record_t`` is the released record bit for bit.

16.5.3 Validation of wide records
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A record of an 8- or 16-line bank is accepted only when rules V1 to V8 of
section 11.2 hold, with V4 taken over lines 0 to ``L - 1``, and every rule
of the next table holds. V19 takes the place of V9 and V20 that of V10.
Four-line records keep rules V1 to V10 and V21 exactly.

.. table:: Validation rules of 8- and 16-line banks

   ===== ==================================================================================
   Rule  Condition
   ===== ==================================================================================
   V11   ``LINE_MODE`` is 1 or 2, ``L <= MAX_LINES`` and bit 6 of ``FRAME_TABLE_LO`` is 0
   V12   mode bit 0 (overlap) is 0
   V13   not ``IQ_ENABLE = 1`` with ``DECIMATION = 0`` in a 16-line bank
   V14   with compounding: byte 6 is 1 to 8 and byte 7 is less than byte 6
   V15   with compounding: ``L * W <= 131072``
   V16   diverging: ``Zv < 0``, and for every line ``l < L``
         ``sigma_l Xv + gamma_l Zv <= 0`` and ``sigma_l^2 + gamma_l^2 <= 2^30``
   V17   line directions of every line ``l < L``, below
   V18   diverging: source distance and knot spacing, below
   V19   delay range of every line, transmit term included, below
   V20   group spread of every line group, transmit terms included, below
   ===== ==================================================================================

The bank fields are those of the bank that the slot's generation names
(``LINE_MODE``, ``FRAME_TABLE_LO``, ``IQ_CTRL``, ``WINDOW_LEN``, ``PITCH`` and
the dead mask), and ``W = WINDOW_LEN & 0x7FF8``. Bytes 6 and 7 are
validated at their full width, so a set bit above the used range breaks
V14. Mode bits 7:5 are ignored, as bits 7:3 are in a four-line record.
Rules V14 and V15 hold for a record without compounding, and V16 and
V18 for a focused record. In integers let

``A_l = -(sigma_l Xv + gamma_l Zv)``, which is ``2^20 a_l`` with ``a_l = -(s_l x_v + c_l z_v)``,

``Q = Xv^2 + Zv^2``, which is ``2^10 |V|^2``.

V16 makes ``a_l`` at least 0 and, because the line's direction is no longer
than one, at most ``|V|``. The transmit path ``t_l(n)`` then grows by 0 to
1 per sample, so every delay still advances by zero or one sample per
output sample, and the transmit term ``t_l(n) - n`` lies between
``a_l - |V|`` and 0 and never increases with depth. The upper tolerance of
V4 is dropped for diverging records, because a direction longer than one by
the V4 tolerance lets ``a_l`` exceed ``|V|``, so a delay can step by two
samples and the transmit term can be positive by up to ``|V| / 1024``. A
host that rounds the cosine down (``gamma = floor(sqrt(2^30 - sigma^2))``)
always meets it.

V17 keeps the line directions inside the knot budget of section 16.6 (its
rules D3 and D4). With ``Dtx`` the largest ``|sigma_l - sine_tx|`` over
lines 0 to ``L - 1`` and ``F`` the record's ``fnumber``, it holds when every
line has ``|sigma_l| <= 23170`` and

``125 Dtx <= 512 F^2`` for a focused record, ``625 Dtx <= 768 F^2`` for a diverging one.

V18 keeps the transmit root inside the widths of the delay generator and
the transmit term inside the delay budget of section 16.6 (its rules D1 and
D5). With ``z_0 = 0``, ``z_j = zone_bound[j - 1]`` and ``k_j = spacing[j]``,
it holds when

``2^32 <= Q < 2^38`` (``|V|`` from 2,048 to below 16,384 sample depths)

and every used zone ``j`` has ``Q >= 2^(20 + 4 k_j)`` or
``z_j >= 2^(4 + 2 k_j)``. Zone ``j`` is used when ``z_j < W`` and, for
zones 0 to 2, ``z_j < z_(j+1)``, because the spacing of a zone enters only
the intervals whose low knot lies in it. Zone 0 is always used and, with
spacing 8 samples, needs ``|V| >= 32 h_0^2 = 2048``. A zone of spacing 32
or more can hold only when it is not used.

V19 keeps every relative delay ``D_l / 64 - n`` of a channel inside the
aperture within ``-248`` and ``+B(L)`` samples, where ``B(L)`` is the
positive bound of the line mode from section 16.7 (248 for four lines, 247
for eight and 245 for sixteen). With ``Xm``, ``S5`` and ``F`` as in section
11.2, ``S5`` taken over ``sine_tx`` and lines 0 to ``L - 1``, and
``E = 512 B(L)``, it holds when

``Xm * S5 <= 496 * 2^20``

``Xm^2 * (2^13 F^2 + 2^19 + 4 F S5) <= 2^13 (E + F Xm)^2``

and, for a diverging record, with ``U = max_l (Xm |sigma_l| - A_l)`` over
lines 0 to ``L - 1`` and ``R = 496 * 2^20 - U``,

``R >= 0`` and ``2^30 Q <= R^2``.

The first two lines are those of V9 with the positive bound of the mode,
and with ``E = 126976`` they are V9. The transmit term is at most 0, so it
only lowers a delay, and the third line bounds the lowest relative delay of
line ``l`` by ``-(|V| - a_l + |xi| |s_l|) / 2`` samples at any depth.

V20 bounds the group spread. For line group ``g`` let ``S4_g`` be the
largest ``|sigma_l|`` and ``Dsig_g`` the largest minus the smallest
``sigma_l`` over lines ``4 g`` to ``4 g + 3``, ``dA_g`` the largest minus the
smallest ``A_l`` over the same lines (0 for a focused record) and

``K_g = 3312 - ((dA_g + 8191) >> 13)``.

The group spread is the four-line spread of V10 taken over the group's
lines, plus the transmit term ``ceil(dA_g / 2^13) / 256`` samples:

``Dsig_g / 32768 * (Xm / 32) / (2 sqrt(m_g)) + ceil(dA_g / 2^13) / 256 + 1/16``

with ``m_g`` as ``m`` of V10 for ``S4_g``. The record is rejected when the
spread of any group exceeds 13 samples. In integers every group ``g < G``
must have ``K_g >= 0`` and

``16 (Dsig_g * Xm)^2 <= K_g^2 (2^30 - S4_g^2)`` if ``S4_g * F <= 2^18``

``(Dsig_g * Xm)^2 * F^2 <= K_g^2 * 2^11 * (2^15 F^2 + 2^21 - 16 S4_g F)`` otherwise.

The transmit term follows from ``|t_a(n) - t_b(n)| <= |a_a - a_b|`` at every
depth, because ``|P_l - V| >= n`` when ``a_l >= 0``, and it is rounded up to
1/256 sample, so the rule is never looser than that bound. For a focused
record ``K_g = 3312 = 16 * 207`` and the rule of each group is V10 with the
group's sines. As in V10 the term 1/16 is the margin for delay rounding and
knot interpolation, which holds because rules V17 and V18 keep every
applied delay within 1/32 sample (section 16.6). When no channel qualifies
for ``Xm``, V19 and V20 hold.

16.5.4 Check time
^^^^^^^^^^^^^^^^^

Records of 8- and 16-line banks have a checker of their own,
``gmb_record_check_wide``, beside the released one, which keeps its
bit-serial multiplier and its cycle counts. The sequencer starts the checker
that matches the slot's line mode, and only one check runs at a time. Every
record of an 8- or 16-line bank that is read is checked in exactly
``C = 472 + N/2`` cycles, the longest four-line check ``Cmax`` of section
11.3, whatever its fields, aperture or transmit type. A timer ends the check
in cycle ``s + C - 1``, after the steps below have evaluated every rule.

The wide checker has two arithmetic units. A line unit forms one signed
17 x 33 bit product per cycle in two stages, with registered operands (the
second as radix-4 digits), two registered 17 x 17 bit partial products and
a registered product. Its
first pass takes four products per line (``sigma^2``, ``gamma^2``,
``sigma Xv``, ``gamma Zv``) for V4, V16 and the ``A_l`` of V20, and its
second pass, after the aperture scan, three per line for the ``U`` of V19.
A digit-serial multiplier of eight bits per cycle forms the other products,
each ``ceil(b / 8) + 5`` cycles long for a ``b``-bit operand, and each
compare in 5 cycles. The next table gives the steps of the longest check, a
diverging 16-line record with an aperture, from the start cycle ``s``.

.. table:: Steps of the longest wide check

   ==================================== ================ ====================================
   Step                                 Unit             Cycles
   ==================================== ================ ====================================
   decode and field rules               none             1
   lines, first pass                    line unit        ``4 L + 3``, beside the next rows
   ``PITCH * F``, aperture scan         serial           ``6 + N/2``
   ``Q = Xv^2 + Zv^2``                  serial           20
   wait for the first pass              none             ``max(1, 42 - N/2)``
   V19, receive steps                   serial           56
   lines, second pass                   line unit        ``3 L + 3``, beside the row above
   V19, deficit square and compare      serial           17
   V20, each of ``G`` groups            serial           50
   ==================================== ================ ====================================

By the table the steps of the longest check take
``max(69, 28 + N/2)`` cycles to the end of both the first pass and the
``Q`` steps, and 273 cycles after that. They end in cycle ``s + 342``
for ``N = 64`` and ``s + 365`` for ``N = 128``, and the result is formed
in the next cycle, at least 160 cycles before ``s + C - 1``. The assertion
``a_finish_in_time`` checks in every check that the steps end before the
timer, and it runs in every case of ``test_record_check_wide``
(``make test``). Steps of V19 and V20 are passed over
without an aperture, and the deficit steps for a focused record, so every
other wide record ends its steps earlier and waits for the timer. The check
times of four-line records are those of section 11.3, unchanged.

.. table:: Check time by record kind

   ============================================ ============= ========== ===========
   Record                                       ``C``         ``N = 64`` ``N = 128``
   ============================================ ============= ========== ===========
   four-line, no aperture                       ``188 + N/2`` 220        252
   four-line, aperture, ``S4 * F > 2^18``       ``468 + N/2`` 500        532
   four-line, aperture, ``S4 * F <= 2^18``      ``472 + N/2`` 504        536
   8 or 16 lines, read                          ``472 + N/2`` 504        536
   breaks V11, not read                         none          none       none
   ============================================ ============= ========== ===========

No check takes longer than ``Cmax``, so a record that finds a check running
waits for at most ``Cmax`` cycles whatever the line mode of that check. The
rules of section 11.3 and of the latest record read in the interface
specification therefore hold for every line mode, and the latest last beat
of a wide record is that of a four-line record. A bank change between
line modes at a frame start changes no bound. The next table gives it with
the deadline ``d`` at the tick of period 240.

.. table:: Latest last beat of a wide record read

   ================ ========== ============================ =================================
   Fetch            Beats      Last beat, 64 channels       Last beat, 128 channels
   ================ ========== ============================ =================================
   Prefetched       8          ``d - 1008`` (112 periods)   ``d - 1072`` (119 periods, 1 cycle)
   Demand-fetched   8          ``d - 1008`` (112 periods)   ``d - 1072`` (119 periods, 1 cycle)
   ================ ========== ============================ =================================

16.5.5 Registers
^^^^^^^^^^^^^^^^

``LINE_MODE`` is a banked register with the rules of ``FORMAT``. It is
written in the shadow bank, locked with it, swapped at the frame start that
applies a commit, and reset to 0 in both banks. Writes store bits 1:0, code 3
included, and reads return them. The registers drive both banks'
``LINE_MODE`` to the sequencer, the window control and every unit that
needs ``L``. Units take ``L`` of a window from the record's ``line_mode``
(section 16.5.2) or from the bank of its descriptor, which are equal.

The gains of lines 4 to 15 form a second table per bank, the upper gain
table, in one ``gmb_ram_1rw`` of 195 words of 64 bits. Word ``65 h + k``
(``h`` from 0 to 2) holds ``GAIN[4 h + 4 + j][k]`` in bits
``16 j + 15 : 16 j`` for ``j`` from 0 to 3, so one read gives the gains of
line group ``h + 1`` at point ``k``. The host address ``0x2000 + 4 i`` with
``i = 65 (l - 4) + k`` selects word ``65 h + k`` and lane ``j`` with
``l - 4 = 4 h + j``. The registers find ``h``, ``j`` and ``k`` from ``i`` by
compares with multiples of 260 and 65 and subtracts, without a divider. The
released table of lines 0 to 3 and the depth weights is unchanged and never
shares a RAM with the upper table.

After reset each upper table is loaded with 16,384 (1.0) in every lane in
cycles 1 to 195, beside the released load of cycles 1 to 325. Both loads
end before cycle 326, and every access to any table accepted before cycle
326 is held as the access rules state for the released tables, so the
upper load adds no wait.

The upper gain entries are table entries in the sense of the access rules.
The released tables and the upper table share one host port, so a table
read and a table write accepted together, a read after a partial table
write, a table read that meets a corrector read of the same bank and the
hold after reset apply between any two of them with the cycles of the
interface specification. A write to an upper entry shares its RAM word with
three other entries, so it is a read-modify-write whenever it selects byte
0 or 1 of the entry. It has the timing of a partial table write (performed
in ``a + 3``, response from ``a + 4``) whatever its strobes, and reads
behind it wait as behind a partial write. A write that selects neither byte
0 nor 1 is performed in ``a + 1`` and changes nothing. A held write to an
upper entry reads its word in the first cycle in which the port is free
from cycle 326 and is performed two cycles later. A read has the timing of
a ``GAIN`` read (performed in ``a + 1``, response from ``a + 3``) and
returns the entry in bits 15:0.

The corrector reads an upper table through its own port (section 16.5.6)
with the rules of its released port. The word of a request in cycle ``x``
is on ``o_upper_data`` in cycle ``x + 1`` and held until its next request.
The corrector reads only a bank to which a window in flight is bound and
never during the load, and a host table read of that bank waits one cycle
for each cycle in which the corrector reads either table of the bank, also
when it reads both tables in that cycle. In a four-line bank the corrector
makes no upper read, so the upper RAMs take no clock edge in a four-line
transmit.

``CNT_LOST_COMP`` counts lines lost to compounding: stale partials and
stored overlap lines that the corrector discards without a record. The
corrector reports each discard in one cycle as its number of lines (2, 8 or
16) on ``i_lost_comp_count``, which is 0 in every other cycle. Like every
event the count passes the event stage, so a discard reported in cycle
``t`` adds to ``CNT_LOST_COMP`` and sets ``STICKY_ERR[2]`` and
``COMPOUND_LOSS`` at the end of cycle ``t + 1``, and the access rules for a
clearing write apply to that cycle. The counter saturates at 0xFFFFFFFF,
``STICKY_ERR[2]`` clears by a write of 1 like bits 0 and 1, and
``COMPOUND_LOSS`` is bit 7 of ``IRQ_STATUS`` and ``IRQ_ENABLE``.

The two back-end lanes double the IQ counts. ``IQ_OPS`` takes 0 to 16 per
cycle and ``CNT_IQ_SAT`` 0 to 20 per cycle, as the IQ demodulator's event
combiner sums them, with the timing of section 15.

Stale or waiting partials of the compounding store hold neither the lock
nor ``IDLE``, as stored overlap lines do not. A partial keeps with it every
field and setting that its later record needs (section 16.9), so no bank is
read for it after its window has left the corrector, and the
window-in-flight rule of the lock covers every bank read of a compounding
window, the gains included. ``IDLE`` is therefore formed as in release 1.1,
and a flushed partial is written into the ring that is in place when the
flushing window runs. A reset invalidates the store, so no record of a
partial crosses a reset.

16.5.6 Interfaces
^^^^^^^^^^^^^^^^^

The next table lists the ports that ``gmb_regs`` gains. The released ports
stay, with ``i_iq_ops_increment`` and ``i_iq_sat_increment`` five bits wide.

.. table:: New ports of ``gmb_regs``

   ========================== ===== ================== ==============================================
   Port                       Dir   Width              Meaning
   ========================== ===== ================== ==============================================
   ``o_line_mode[2]``         out   2, 2               ``LINE_MODE`` of banks 0 and 1
   ``i_upper_req``            in    1                  corrector read of an upper gain word
   ``i_upper_bank``           in    1                  bank of the read
   ``i_upper_addr``           in    8                  word ``65 h + k``, 0 to 194
   ``o_upper_data``           out   64                 four gains of the word, lane ``j`` in
                                                       bits ``16 j + 15 : 16 j``
   ``i_lost_comp_count``      in    5                  lines discarded in this cycle, 0, 2, 8 or 16
   ========================== ===== ================== ==============================================

The sequencer gains the parameter ``MAX_LINES``, the inputs
``i_line_mode[2]`` and ``i_iq_full_rate[2]`` (``IQ_ENABLE`` set with
``DECIMATION = 0``, one bit per bank, formed at the top level) and the
output ``o_bind_extension`` (``record_extension_t``) beside its released
``o_bind_record``. The window control takes ``i_bind_extension`` and drives
``o_wide_record`` and ``o_wide_record_table`` beside its released record
outputs, which are unchanged.

The package block of the control units, placed after the frame-table
record, holds the names in the next table.

.. table:: Package names of the control units

   ============================ ========= ==============================================
   Name                         Value     Meaning
   ============================ ========= ==============================================
   ``MAX_RECORD_LINES``         16        lines of ``wide_record_t``
   ``RECORD_STORED_BITS``       784       bits of a record kept per slot
   ``RECORD_LOW_BITS``          272       bits of bytes 0 to 33
   ``RECORD_LINE_MODE_WIDTH``   2         ``line_mode`` field, equal to ``LINE_MODE_WIDTH``
   ``RECORD_SOURCE_WIDTH``      32        source fields, equal to ``SOURCE_WIDTH``
   ``GROUP_SIZE_WIDTH``         4         ``group_size`` field
   ``GROUP_POSITION_WIDTH``     3         ``position`` field
   ``UPPER_GAIN_WORDS``         195       words of an upper gain table
   ``UPPER_GAIN_WIDTH``         64        bits of an upper gain word
   ``UPPER_GAIN_ADDR_WIDTH``    8         address of the upper gain port
   ``LOST_COUNT_WIDTH``         5         ``i_lost_comp_count``
   ``REGS_IQ_STEP_WIDTH``       5         IQ counts of both lanes at the registers
   ``wide_record_t``            type      record of a window, section 16.5.2
   ``record_extension_t``       type      fields of ``wide_record_t`` beyond ``record_t``
   ``extend_record``            function  ``wide_record_t`` of a record and its extension
   ``four_line_record``         function  ``record_t`` of lines 0 to 3
   ============================ ========= ==============================================

16.5.7 Register header
^^^^^^^^^^^^^^^^^^^^^^

The register header gains ``GMB_LINE_MODE`` with its field and the codes of
the line modes, ``GMB_GAIN(l, k)`` for lines 0 to 15 (the second range from
line 4), ``GMB_CNT_LOST_COMP``, ``GMB_IRQ_COMPOUND_LOSS`` (``GMB_IRQ_ALL``
becomes 0xFF), the third ``STICKY_ERR`` bit, the byte offsets and fields of
the wide record, and the header fields ``contrib`` and ``lines``, the mode
bits compounding and diverging and the status flag ``INCOMPLETE``.

16.6 Delays of eight and sixteen lines and of diverging transmits, root engines and wake
----------------------------------------------------------------------------------------

In a bank of ``L`` lines the delay generator of every slice delivers, for
each channel sample, the integer delays and phases of lines 0 to ``L - 1``
and the channel's weight. The transmit-axis recursion and the aperture weight
are those of sections 6.2, 7 and 12.3 in every line mode. The knot values of
section 6.3 are computed for ``L`` lines and, for a diverging transmit, gain
the transmit term of section 16.2. Up to three root engines per slice compute
them, so that the 8-sample knot spacing is allowed in every mode. The parts of
the generator that serve lines ``4 g`` to ``4 g + 3`` run on the compute clock
of line group ``g``, and the second and third engines on clocks of their own.
A four-line bank uses one engine, three knot slots and group 0 only, with the
arithmetic, order and cycles of release 1.1.

16.6.1 Line delays
^^^^^^^^^^^^^^^^^^

The delay of channel ``g`` on line ``l < L`` at output sample ``n`` is

``D_l(n) = 32 n + q(n) + ((K_l(n) + 2) >>> 2)``

in 1/64 sample, with ``q(n)`` the transmit-axis root of section 6.2. The
knot value of line ``l`` and channel ``g`` at knot ``n_k`` is

``K_l(n_k) = r(n_k, sigma_l) - r(n_k, sine_tx) + T_l(n_k)``

in 1/256 sample, where ``r`` is the finer root of section 6.3 and ``T_l`` the
transmit term of section 16.6.2, which is 0 for a focused transmit. Knots lie
where section 6.3 places them, and between knots ``K_l(n)`` is interpolated
with the formula of section 6.3 applied to ``K_l`` in place of ``O_l``. The
sum is interpolated and rounded once, so the transmit term and the receive
offset are never rounded apart. The integer delay ``i_l = D_l >> 6`` and the
phase ``phi_l = D_l mod 64`` go to the read scheduler (section 16.6.4).

The widths of the terms are given in the next table. They hold every value
of a record that passes the validation of sections 11.2 and 16.5, so no term
saturates.

.. table:: Widths of the line delay

   ======================== ============ ===============================================
   Term                     Width        Range
   ======================== ============ ===============================================
   ``r``, ``rv``            24, unsigned below ``2^23``
   ``T_l(n_k)``             23, signed   ``-128 |V| - 1`` to 1
   ``K_l(n_k)``             24, signed   magnitude below ``2^22 + 2^21 + 2``
   ``(K_l(n) + 2) >>> 2``   22, signed   as section 6.3
   ``D_l(n)``               22, unsigned 0 to ``2^22 - 1``
   ======================== ============ ===============================================

``D_l`` is never negative, because ``t_l`` is never negative when rule V16
holds and rule D3 (section 16.6.6) keeps every line at least 45 degrees from
the array face.

16.6.2 Transmit term
^^^^^^^^^^^^^^^^^^^^

A line's direction is its sine alone, as for the receive path of section 5.
The record's cosine is used only by the validation. The delay generator
computes the cosine of every line of a diverging window in the start job,
with 22 fraction bits,

``c_l = (isqrt((2^30 - sigma_l^2) * 2^16) + 1) >> 1``

which is ``round(2^22 sqrt(1 - s_l^2))`` (23 bits, 2^21 to 2^22 for a line
within 45 degrees), and the constants of the window

``Q = Xv^2 + Zv^2`` (38 bits, below ``2^38`` by rule D1 of section 16.6.6)

``rv_0 = (isqrt(2^6 Q) + 1) >> 1``

``rv_0`` is the finer root of ``Yv`` at depth 0, ``round(128 |V|)``, and is
the same for every line. At knot ``n_k`` the transmit radicand of line ``l``
is

``Yv_l(n_k) = 2^19 n_k^2 + 2^9 Q - n_k Xv sigma_l - ((n_k Zv c_l) >>> 7)``

The products have 51 and 58 bits with sign, the second 51 bits after the
shift, and ``Yv_l`` lies in 0 to ``2^50 - 1`` for every knot up to sample
16,639, because it is within 1 of ``2^19 |P_l - V|^2`` and
``|P_l - V| <= n_k + |V|``. The root engine takes ``floor(Yv_l / 8)`` (47
bits) and returns ``m = isqrt(floor(Yv_l / 8))``, and the finer root is
``rv_l = (m + 1) >> 1`` as for ``r`` in section 6.3. The transmit term of the
knot is

``T_l(n_k) = rv_l(n_k) - rv_0 - 128 n_k``

At ``n_k = 0`` it is exactly 0. Rule V16 keeps ``|P_l - V|`` between
``sqrt(n^2 + |V|^2)`` and ``n + |V|``, so ``t_l(n) - n`` lies in ``-|V|`` to
0 and ``T_l`` in the range of the table above.

The double-precision model against which the 1/32-sample target is measured
takes the focal point of line ``l`` as ``P_l(n) = n (s_l, sqrt(1 - s_l^2))``
with ``s_l = sigma_l / 32768``, the point of the receive path of section 5,
and the transmit path as ``t_l(n) = |P_l(n) - V| - |V|`` with
``V = (Xv / 32, Zv / 32)``.

16.6.3 Root engines and knot schedule
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each slice has three root engines, numbered 1 to 3. Each is a
``gmb_sqrt_engine`` of 47 radicand bits with its own radicand pipeline and
its own issue stage. An engine accepts one radicand per cycle and returns its
root 29 cycles after the issue (five radicand stages and 24 root stages), the
same for every engine and every kind of radicand. In a knot job every engine
in use walks its own range of channels as engine 1 walks all eight in release
1.1: for each channel in turn the transmit-axis root ``r(n_k, sine_tx)``,
then the line roots ``r(n_k, sigma_l)`` of lines 0 to ``L - 1``. In a
diverging transmit the last engine in use, engine ``E``, then issues the
transmit roots ``rv_l`` of lines 0 to ``L - 1`` at the depth of the next
knot, the knot that the following job computes. The next table gives the
engines, their channels and the cycles of one knot job, which is as long as
its longest engine.

.. table:: Root engines by line mode

   ====== ========== ===== ===================== ================= ======== ===========
   ``L``  Transmit   ``E`` Channels of engines   Roots per engine  Job      Knot slots
                           1, 2, 3               per knot          cycles
   ====== ========== ===== ===================== ================= ======== ===========
   4      focused    1     0-7                   40                40       3
   8      focused    2     0-3, 4-7              36, 36            36       4
   8      diverging  2     0-3, 4-7              36, 44            44       4
   16     focused    2     0-3, 4-7              68, 68            68       4
   16     diverging  3     0-2, 3-5, 6-7         51, 51, 50        51       4
   ====== ========== ===== ===================== ================= ======== ===========

The roots per knot are those of the architecture: ``8 (L + 1)`` receive
roots and, for a diverging transmit, ``L`` transmit roots. Every job fits the
72 cycles of an interval of spacing 8. For ``L = 4`` the walk is that of
release 1.1. Each engine keeps the transmit-axis root of its current
channel, as engine 1 does in release 1.1, and each line root becomes the knot
value ``K_l(n_k)`` of its channel as it returns, from that root and the
transmit term ``T_l`` of the knot. The transmit terms are kept per knot slot
and line. The transmit roots of a knot return during the job before it, at
least nine cycles before the first line root that uses them. The job of the
last knot of a window issues no transmit roots.

The start job of a window is the job of section 12.3, the transmit-axis roots
of channels 0 to 7 at the wake sample on engine 1 in eight cycles. For a
diverging transmit engine ``E`` issues ``rv_0`` in the first cycle of the
start job, the cosine roots of lines 0 to ``L - 1`` in cycles 1 to ``L``,
and the transmit roots of the first knot in cycles 31 to ``L + 30``, each
after its line's cosine has returned. The start job therefore lasts 39
cycles at ``L = 8`` and 47 at ``L = 16``. The knot
jobs follow back to back while a knot slot is free. Every job issues for at
least eight cycles, so the depth products of the next job are ready when it
is allocated.

The knot values of a window live in a ring of knot slots, each holding eight
channels of ``L`` values. A four-line bank has three slots, as in release
1.1. An 8- or 16-line bank has four, because with three a 16-line focused
knot at spacing 8 misses its deadline. Knot ``k + 2`` takes the slot of
knot ``k - 1``, which is freed when channel 7 of sample ``n_k - 1`` has been
taken. Channel 3 of the new knot is needed 86 cycles later (at the second
sample of the interval that starts at ``n_(k+1)``), but its last line root
is issued in cycle 67 of the job and returns 30 cycles after that. The fourth
slot gives one more interval of spacing 8 (72 cycles).

The readiness rules of the offset generator are those of release 1.1 with
``L`` lines: a transfer of sample ``n`` and channel ``c`` starts when the low
knot of its interval is complete and the high knot is complete, or ``n`` is
the first sample of the interval, or channel ``c`` of the high knot has all
``L`` line values written. Offsets of sample ``n`` of channel ``c`` must be
delivered by slot ``c`` of period ``n + 268`` in every line mode, and the
delay transfer by slot ``c`` of period ``n + 270`` (section 13).

Engines 2 and 3, each with its radicand pipeline, and the transmit radicand
pipeline of engine ``E`` (which also forms the cosine radicands
``(2^30 - sigma_l^2) * 2^16``) sit behind their own ``gmb_clock_gate`` in the
offset generator, on the compute clock of the slice. The enable of each is
high in a cycle when the window taken at the last wake uses it and the cycle
is not the wake cycle, or while a root issued to it has not yet come out of
its engine. The window's use is registered at the wake and reset to none.
In specified operation no root is in flight at a wake or when a window
ends, because a window's last knot is complete long before its last
transfer, so an engine that a window does not use takes no clock edge from
that wake to the next, and the wake cycle gives no edge to engines 2 and 3.
A wake that abandons a window with roots in flight keeps their engine
clocked until they have come out, so that a stale root cannot leave into a
later window whose epoch bit matches. Engine 1 runs on the compute clock as
in release 1.1.

16.6.4 Delays to the read scheduler
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The delay generator hands the read scheduler one transfer per channel sample,
with the signals in the next table. It replaces the first table of section 13
for every line mode. Lines 0 to 3 and the other signals keep their meaning
and timing.

.. table:: Delay generator to read scheduler (one channel per transfer)

   ==================== ============== ===================================================
   Signal               Width          Meaning
   ==================== ============== ===================================================
   ``valid``, ``stop``  1, 1           handshake
   ``tag``              ``tag_t``      window, sample ``n``, last
   ``channel``          3              channel of the slice, 0 to 7 in order per sample
   ``delay_int[l]``     16 x 16        ``i_l`` of lines 0 to 15
   ``phase[l]``         16 x 6         ``phi_l`` of lines 0 to 15
   ``weight``           15             ``w``, shared by every line, zero means not issued
   ``fill``             1              the channel is live and
                                       ``A_g < 256 (n + FILL_LEAD)``
   ==================== ============== ===================================================

``FILL_LEAD`` is 8 samples (section 16.7.4), and ``A_g`` is the aperture
product of section 7. The flag is formed by the aperture stage beside the
weight, with a second compare against ``256 (n + 8)``. It is low in a
four-line bank, so that the stage toggles as in release 1.1.

The delay generator presents sample ``n`` of channel ``c`` no later than slot
``c`` of period ``n + L - 2`` with ``L = 272``, as in section 13, and one
transfer per channel sample from the wake sample on. The values of lines
``l >= L`` are held from the last window that used them, because their
registers sit on the clocks of groups that do not run, and the read
scheduler ignores them.

16.6.5 Recursion start at depth
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The recursion starts at the wake sample ``w`` exactly as section 12.3 states,
in every line mode, because the transmit axis and its recursion do not depend
on ``L`` or on the transmit type. The first knot of every line is the last
knot at or below ``w`` and the second the knot after it. Both are computed
by the first two knot jobs, so the cycle in which channel ``c`` of the second
knot is complete depends on the line mode as the next table gives, counted
from the wake pulse. The deadline is that of sample ``w``, slot ``c`` of
period ``w + 268`` of the offset generator, cycle ``234 + c`` after the wake.

.. table:: Second knot at the wake

   ====== ========== ================================================ ==============
   ``L``  Transmit   Channel ``c`` of the second knot complete        Latest
   ====== ========== ================================================ ==============
   4      focused    ``86 + 5 c`` (release 1.1)                       121
   8      focused    ``86 + 9 p``, ``p = c mod 4``                    113
   8      diverging  ``125 + 9 p``, ``p = c mod 4``                   152
   16     focused    ``126 + 17 p``, ``p = c mod 4``                  177
   16     diverging  ``148 + 17 p``, ``p`` the place of ``c`` in its  182
                     engine's range (0 to 2)
   ====== ========== ================================================ ==============

The figures of 8- and 16-line banks follow from the schedule of section
16.6.3 (wake to first issue 4 cycles, the start job, the first knot job,
root latency 29 and one cycle to the slot). They
are design values, to be measured by the unit test of the offset generator.

16.6.6 Error budget
^^^^^^^^^^^^^^^^^^^

The delay error of a channel-line is the applied ``D_l / 64`` minus the exact
``(t_l + rho_l) / 2``, with ``t_l`` as in section 16.6.2. The target is 1/32
sample (2/64) for every channel-line inside the aperture of every accepted
record. The next table splits it for the line modes and transmit types.

.. table:: Delay error budget (1/64 sample)

   ========================================== ============ ==============
   Source                                     Focused      Diverging
   ========================================== ============ ==============
   Transmit-axis root ``q``                   0.50         0.50
   Knot roots, 1/256 steps (two or four)      0.25         0.50
   Rounding of the interpolated knot value    0.125        0.125
   Interpolation of the receive offset        0.625        0.1875
   Interpolation of the transmit term         none         0.125
   Cosine of the transmit term                none         0.0625
   Final rounding of the offset               0.50         0.50
   Total                                      2.00         2.00
   ========================================== ============ ==============

The interpolation of section 6.3 rounds its step to 1/256 sample, half a
step at most. The cosine ``c_l`` is within ``2^-23`` of ``sqrt(1 - s_l^2)``,
which moves ``|P_l - V|`` by at most ``n |z_v| 2^-23 / |P_l - V|``, below
``|V| 2^-23`` and so below ``2^-9`` u for ``|V| < 16384``. The shift of the
cosine product changes ``Yv_l`` by less than 1, which moves no root by more
than its rounding allows.

In 8- and 16-line banks no channel is inside the aperture below sample
``MIN_APERTURE_DEPTH = 8``: its weight there is zero and it is not issued, in
addition to the rule of section 7. The first knot interval of spacing 8,
where the receive offset of a channel near the array centre bends sharply
from ``|xi|`` at depth 0 to nearly ``n``, is thereby never interpolated for
an issued sample. The rules of the next table bound the rest of the
interpolation. Rules D1, D2 and D5 are given to the record check as rules
V16 and V17 of section 16.5, and D3 and D4 are checked for every 8- and
16-line record.

.. table:: Delay rules of 8- and 16-line records

   ===== ===================================================================================
   Rule  Condition
   ===== ===================================================================================
   D1    diverging: ``2^32 <= Q < 2^38`` (``VMIN = 2048`` to 16,384 sample depths)
   D2    diverging: ``Zv < 0`` and ``sigma_l Xv + gamma_l Zv <= 0`` for every line ``l < L``
   D3    ``|sigma_l| <= 23170`` for every line ``l < L``
   D4    ``125 Dtx <= 512 F^2`` (focused) or ``625 Dtx <= 768 F^2`` (diverging), with ``Dtx``
         the largest ``|sigma_l - sine_tx|`` over lines ``l < L`` and ``F = fnumber``
   D5    diverging: every zone ``j`` that is used has ``z_j >= DZMIN(s_j)`` or
         ``Q >= 2^10 VZONE(s_j)^2``
   ===== ===================================================================================

Rule D2 uses the record's cosine, and because rule V16 keeps ``gamma_l`` at
or below ``32768 sqrt(1 - s_l^2)`` while ``Zv`` is negative, it also holds
for the line's own direction. Here ``z_j`` is the start of zone ``j`` (0 for
zone 0) and ``s_j`` its spacing code. A zone is used when ``z_j < W`` and, for zones 0 to 2, ``z_j`` is below
the start of the next zone. The spacing of a zone enters only the intervals
whose low knot lies in it, and every low knot is below ``W``, so a zone that
is not used never sets an interpolation. The tables of rule D5 are given
below. ``Q >= 2^10 VZONE(s)^2`` is the same as ``Q >= 2^(20 + 4 s)``.

.. table:: Zone limits of diverging records

   ============== ====== ====== ====== ======== ========= ===========
   Spacing code   3      4      5      6        7         8
   ============== ====== ====== ====== ======== ========= ===========
   ``DZMIN``      1024   4096   16384  65536    262144    1048576
   ``VZONE``      2048   8192   32768  131072   524288    2097152
   ============== ====== ====== ====== ======== ========= ===========

A spacing of 8 always holds because D1 gives ``|V| >= 2048``. A spacing of
16 holds from depth 4,096 or with ``|V| >= 8192``, and spacings of 32 and
more never hold in a used zone of a diverging record, because they would
need ``|V| >= 32768`` or a zone start at or beyond the longest window.

**Transmit term.** The interpolation error of a function ``f`` over an
interval of ``h`` samples is at most ``h^2 / 8`` times the largest ``|f''|``
in it. For the transmit term ``f = 32 (t_l - n)`` in 1/64 sample, and with D2
``|P_l - V|^2 >= n^2 + |V|^2``, so

``|t_l''| <= |V|^2 / (n^2 + |V|^2)^(3/2) <= min(1 / |V|, 0.385 / n)``

and the error over a zone that starts at ``z`` is at most
``4 h^2 min(1 / |V|, 0.385 / z)``. It is at most 0.125 when ``|V| >= 32 h^2``
(``VZONE``) or ``z >= 16 h^2`` (``DZMIN``). The transmit term and the receive
offset bend the same way or against each other, and the error of their sum
is at most the sum of the two bounds.

**Receive offset.** From sample 8 on, the interpolation error of the receive
offset ``32 (rho_l - rho_tx)`` grows with the line's distance from the
transmit axis and falls with the square of the F-number. Rule D4 bounds it by
``5000 Dtx / (32768 F^2)`` in 1/64 sample, which is 0.625 or 0.1875 at the
limit of D4. The constant 5,000 covers, with at least 20 % to spare, the
worst error found by a sweep of the exact geometry over 48 element positions
``|xi|`` from 0.5 to 600 u of either sign, transmit sines -23170, -11585, 0,
11585 and 23170, line sines at the limit of D4 on either side (within D3),
F-numbers 8 to 255 and every interval of the V8 spacings to depth 2,048,
counting only the issued samples. The sweep is the test ``test_delay_budget``,
run by ``make test``, which also checks the transmit-term bound at the limits
of D5. At F-number 4 (``fnumber`` 64) D4 admits line sines within 0.15 of the
transmit axis in a diverging record, about 9 degrees either side at the
centre of the sector, and at F-number 2 within 0.038.

**Margins of the record check.** With D1 to D5 every applied delay is within
1/32 sample, so the margin of 1/16 sample in the spread rules V10 and V19 is
right in every mode.

**Four-line banks.** Four-line records are bounded by the depth floor of
section 7 and rule V21 (section 14). Rule V21 is looser than D4 at every
F-number, because the floor of 32 samples keeps the sharper bend of the
first knot intervals out of every issued sample.

16.6.7 Power
^^^^^^^^^^^^

Every slice has one compute clock per line group. Group 0 is the compute
clock of section 12.1 and carries, besides the released parts, every part of
the delay generator that is not tied to lines 4 to 15. Groups 1 to 3 each
pass through their own ``gmb_clock_gate`` (``u_group_gate[g]`` in
``gmb_slice``), and the two further root engines through theirs inside the
offset generator. The new gated clocks are listed in the next table.

.. table:: Gated clocks of line groups and root engines

   ====================== ============================ ==================================================
   Clock                  Gate instance                Parts
   ====================== ============================ ==================================================
   group clock ``g``      ``u_group_gate[g]`` in       line engines and group windows of group ``g``, and
   (``g`` = 1 to 3)       ``gmb_slice``                the delay generator's knot values, interpolation
                                                       and delay registers of lines ``4 g`` to ``4 g + 3``
   engine clock ``e``     ``u_engine_gate[e]`` in      root engine ``e`` with its radicand pipeline
   (``e`` = 2, 3)         ``gmb_offset_gen``
   ====================== ============================ ==================================================

The power controller drives ``o_group_en[k][g]`` for slice ``k`` and group
``g`` from 1 to 3. It is high in exactly the cycles in which
``o_compute_en[k]`` is high for a window whose group count ``G`` exceeds
``g``. The group count is taken from the line mode of the window's record at
the deadline pulse and published with the wake samples at ``wake_valid``. A
window open in a slice is closed, by its last handover or by its
abandonment, before the next ``wake_valid``, so the group count that the
enable uses is always that of the window that the compute clock serves. In a
four-line bank every group enable stays low, and a slice that never wakes
clocks no group.

The wake rule of section 12.2 and the recording schedule of section 12.6 hold
in every line mode with the same constants, as the next table gives. The
minimum aperture depth of 8- and 16-line banks moves no wake sample, because
a slice whose first nonzero weight would lie below sample 16 wakes at sample
0 either way.

.. table:: Wake and recording by line mode

   ==================== ====================================== =================================================
   Value                4, 8 and 16 lines                      Reason
   ==================== ====================================== =================================================
   ``WAKE_LEAD``        16                                     first two knots by cycle 182 (section 16.6.5),
                                                               and ``FILL_LEAD`` of 8 samples for the group fills
   ``WAKE_PERIOD``      242                                    record deadline plus 2
   wake sample ``w_k``  ``max(f_k - 16, 0)``                   section 12.2
   ``RECORD_LEAD``      264                                    negative relative-delay bound -248 in every mode
   resume point ``R_k`` ``w_k - 264`` when ``w_k >= 507``,     section 12.6
                        otherwise 0
   ==================== ====================================== =================================================

The lead of 16 samples also covers the fills of the group windows. A group
window of channel ``c`` starts to track at the first request with the fill
flag set, ``FILL_LEAD = 8`` samples before the channel's first nonzero
weight, and is filled over its turns from the delays of that and later
samples (section 16.7.4). That sample is at or after the wake sample,
because a slice that wakes late has ``f_k = w_k + 16``. Every
read at or after the wake therefore still lies at or above sample
``w_k - 257``, as section 12.6 derives, because the negative bound of every
line mode is -248 and the fills use only delays of samples at or after
``w_k``. The recording lead and the resume point are therefore unchanged.

16.6.8 Special cases
^^^^^^^^^^^^^^^^^^^^

The delay generator takes the line mode, transmit type, source and the sines
and cosines of lines 0 to 15 from the record at the wake pulse, with the
fields that release 1.1 takes there. A change of line mode or transmit type
takes effect at a frame start with the bank and applies per window, so the
tail of a window finishes with its own mode while the next wakes with its
own. A skipped window, a bank with ``LINE_MODE`` 3 and a line mode above
``MAX_LINES`` give no wake, because every such record is rejected.

A wake abandons any window in progress in the offset generator as in release
1.1, and the roots still inside any of the three engines are retired by the
epoch bit of their tag. A reset forces every gate open, as every
``gmb_clock_gate`` does, so the engines, the group parts and the knot slots
of every group are reset with the slice, and after reset every engine and
group enable is low. An abandonment of the older window at the publish
(section 12.2) closes its group clocks in the same cycle as its compute clock.

16.6.9 Interfaces
^^^^^^^^^^^^^^^^^

The power controller gains the ports in the next table. Bit ``k`` of a vector
belongs to slice ``k``.

.. table:: New ports of ``gmb_power_ctrl``

   ==================== ===== ==================== ==================================================
   Port                 Dir   Width                Meaning
   ==================== ===== ==================== ==================================================
   ``i_line_mode``      in    ``LINE_MODE_WIDTH``  ``line_mode`` of the window's record, read at
                                                   ``i_record_valid``
   ``o_group_en[k]``    out   slices x 3           compute clock enables of groups 1 to 3
   ==================== ===== ==================== ==================================================

The delay generator takes the record as a ``wide_record_t`` (section 16.5.2)
and gains the clocks ``i_group_clk[g]`` of groups 1 to 3. Its delay outputs
``o_dly_int`` and ``o_dly_phase`` carry 16 lines. The package block of the
delay units, placed after the geometry and delays, holds the names in the next
table.

.. table:: Package names of the delay units

   ============================ ========= ==============================================
   Name                         Value     Meaning
   ============================ ========= ==============================================
   ``NUM_ROOT_ENGINES``         3         root engines per slice
   ``ENGINE_RADICAND_WIDTH``    47        radicand bits of every engine
   ``ROOT_LATENCY``             29        issue to root, cycles
   ``FOUR_LINE_KNOT_SLOTS``     3         knot slots of a four-line bank
   ``WIDE_KNOT_SLOTS``          4         knot slots of an 8- or 16-line bank
   ``SOURCE_USED_WIDTH``        20        bits of ``Xv`` and ``Zv`` that rule D1 leaves
   ``SOURCE_SQUARE_WIDTH``      38        ``Q``
   ``COSINE_WIDTH``             23        ``c_l``, 22 fraction bits
   ``MIN_APERTURE_DEPTH``       8         first sample inside the aperture in 8- and 16-line banks
   ``FOUR_LINE_APERTURE_DEPTH`` 32        first sample inside the aperture in four-line banks
   ============================ ========= ==============================================

16.7 Group windows of the sample buffer
---------------------------------------

The storage, the write side and the slot plan of section 4 are unchanged in
every line mode. What changes is the read side. Each channel of a slice keeps
one window per line group, and in 8- and 16-line banks the windows of a
channel read in turns. A four-line bank has only the window of group 0, which
follows sections 4.2 to 4.4 exactly: it has no next word and no turns, it
fills its three words in one slot, it reads nothing while the channel's weight
is zero and it reads the new top word in the slot of each advance. The rest of
this section applies to ``G = 2`` and ``G = 4``.

16.7.1 Group windows
^^^^^^^^^^^^^^^^^^^^

The window of group ``g`` of channel ``c`` serves lines ``4 g`` to
``4 g + 3``. For output sample ``n`` let ``i_min,g`` be the smallest integer
delay of these four lines. The group's base is

``b_g = floor((i_min,g - 1 + c) / 8)``

and the tap offset of line ``l`` of the group is
``o_l = i_l - 1 - (8 b_g - c)``, as in section 4.2. The group window has four
word positions. Positions 0 to 2 hold words ``b_g`` to ``b_g + 2`` and form
the window that the group's engines use. Position 3 is the next-word
register and holds word ``b_g + 3``. The window keeps a held count ``h_g``
(0 to 4): words ``b_g`` to ``b_g + h_g - 1`` are held, and no other word is.
The read scheduler takes ``G`` from ``LINE_MODE`` of the window's bank at the
wake pulse, clears every group window in reset and at the wake, and changes
no state of a group at or above ``G``.

The state of one group window is listed below.

.. table:: State of a group window

   ============ ======== =======================================================
   Field        Width    Meaning
   ============ ======== =======================================================
   tracking     1        the window follows the channel's delays
   base         15       ``b_g``, two's complement, -1 and above
   held         3        ``h_g``
   words        4 x 112  positions 0 to 3
   ============ ======== =======================================================

16.7.2 Read turns
^^^^^^^^^^^^^^^^^

The read slot of channel ``c`` in period ``p`` (slot ``c``) serves group
``p mod G``, the turn group of that slot. Requests keep the schedule of
section 4.3 and of the unit document: the request for sample ``n`` is
accepted in slot ``c`` of period ``n + 270``, its reads are made in slot
``c`` of period ``n + 271``, and its transfer reaches the engines in slot
``c`` of period ``n + 272``. The turn group of the request for sample ``n``
is therefore ``(n + 271) mod G``, with periods counted from the window's
start. Only the turn group reads in a slot, at most three words, one from
each bank.

Word ``k`` of channel ``c`` is readable in the slot of sample ``n`` when the
three conditions below hold. They are the written, overwritten and resume
checks of section 4.4 applied to one word.

* It has been written: ``8 k - c + 7 <= n + 270``, because the word that ends
  at sample ``e`` is written in slot 8 of period ``e``.
* It has not been overwritten: ``8 k - c >= n - 264``, because word ``k + 66``
  is written in slot 8 of period ``8 k - c + 535``.
* With a resume point ``R`` not zero (section 12.6), it lies at or after it:
  ``8 k - c >= R``.

16.7.3 Steps of a request
^^^^^^^^^^^^^^^^^^^^^^^^^

Every request of channel ``c`` for sample ``n`` is applied to the channel's
group windows in the steps of the next table, in order. The steps use the
request's delays, weight and fill flag (section 16.7.8).

.. table:: Steps of a request in an 8- or 16-line bank

   ====== ==========================================================================
   Step   Action
   ====== ==========================================================================
   1      A window that is not tracking starts to track at a request with the fill
          flag set or a nonzero weight. Before that the request changes nothing
          and reads nothing.
   2      Every tracking window ``g < G`` forms ``b'`` from the request's delays.
   3      When the window has just started to track, or ``b'`` is neither ``b_g``
          nor ``b_g + 1``, it refills: ``b_g = b'`` and ``h_g = 0``, or
          ``h_g = 1`` when ``b' = -1``, because word -1 is held as zero without a
          read. When ``b' = b_g + 1`` it advances: every word moves down one
          position, ``b_g = b'`` and ``h_g = max(h_g - 1, 0)``. When ``b' = b_g``
          it holds.
   4      The turn group ``t``, when it tracks, reads words ``s = b_t + h_t`` to
          ``s + m - 1``, where ``m`` is the largest count, at most
          ``min(3, 4 - h_t)``, for which all of them are readable. With ``s`` not
          readable, ``m = 0``.
   5      Every tracking window ``g < G`` of the channel, the turn group included,
          whose lowest missing word ``b_g + h_g`` lies in ``s`` to ``s + m - 1``
          takes the read words from that word on: ``h_g = min(4, s + m - b_g)``.
   6      With a nonzero weight the channel sample is issued with positions 0 to
          2 of every group window, and it is faulted as section 16.7.6 states.
   ====== ==========================================================================

Step 5 shares a read between the groups of a channel whose windows overlap.
It is needed at depth 0 (section 16.7.4) and otherwise only saves reads. A
read word is written into position ``k - b_g`` of every window that takes
it, from bank ``k mod 3``. The data of a request's reads enter the windows in
the cycle after the read slot, with the advance of step 3, before the
transfer is loaded for the engines.

A late request (section 4.4) reads nothing, ends the tracking of every window
of its channel and is a fault when its weight is nonzero, so the channel's
next request with the fill flag or a weight starts them again with a
refill. The backlog and the lost run of section 4.4 are unchanged.

16.7.4 Fill ahead of the first weight
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A group window is filled over its turns from the delays of an earlier
sample. The delay generator sets the fill flag of a request when the
channel is live and will be inside the aperture ``FILL_LEAD = 8`` samples
later, ``A_g < 256 (n + FILL_LEAD)`` (section 7). The aperture only grows,
so the flag stays set to the end of the window once it rises, and a weight
is nonzero only on requests with the flag set. The delays of every request
with the flag set are those of section 6.3 and 16.2, whatever the weight.

A window that refills at sample ``r`` has its first turn no later than
sample ``r + G - 1``, where it reads up to three words, and its second no
later than ``r + 2 G - 1``, where it reads the rest. With ``G <= 4`` both lie
within ``r + 7``. The delay advances by at most one sample per sample, so
the base of the first weighted sample is at most one word above the refill
base, and the next word completes the window. A slice that wakes at
``w > 0`` has every first nonzero weight at ``w + 16`` or later (section
12.2), so each of its channels starts to track at exactly ``FILL_LEAD``
samples before its first nonzero weight, at or after ``w``. No fill reads a
sample below ``w - 257``, because the relative delay of a tracked sample
before the first weight is at least that of the first weight.

A slice that wakes at ``w = 0`` can have a channel whose first nonzero
weight comes before sample 8, and that channel starts to track at sample 0.
At sample 0 every line of a channel has the same delay, because the offsets
and the transmit terms are zero there (sections 6.3 and 16.2), so every
group window refills at one base. The first turn's three words are taken by
all of them in step 5, and the next word, read at the turn of sample 1, too.
Every group window of that channel is therefore complete from sample 1 on,
and no channel has a nonzero weight at sample 0.

With the bounds of section 16.7.5, every group window holds its three words
at every sample with a nonzero weight. At the last turn of a group at or
before the slot of sample ``n`` every word of the group's window is
readable, and a tracking window misses at most three of them, so that turn
reads them. The next word of an advance at sample ``a`` is readable at a turn
of the group between its writing and the slot of ``a``, at which the window
is complete, so that turn reads it. Successive advances of a group are at
least seven samples apart, longer than a round of turns.

16.7.5 Relative-delay bounds
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Reading up to ``G - 1`` periods early lowers the largest positive relative
delay. After an advance of group ``g`` at sample ``n`` the new top word ends
at sample ``i_min,g + 22`` (section 4.3). It can be read from the period after
its writing, ``i_min,g + 23``, and the last turn of the group at or before the
slot of sample ``n`` lies in period ``n + 272 - G`` or later. The word is
therefore read in time in every phase of the turns exactly when
``i_min,g + 23 <= n + 272 - G``, that is ``i_min,g - n <= 249 - G``. At that
turn the window holds its three words, so the word is its lowest missing one.
The oldest word read is the base word, which starts at or after
``i_min,g - 8``, so the negative bound, the overwritten check and the read
lag ``L = 272`` are those of release 1.1.

Rule V9 of an 8- or 16-line record keeps the relative delay
``(t_l + rho_l) / 2 - n`` of every line, transmit term included, within the
bounds of the next table over the dynamic aperture. An applied delay lies
within 1/32 sample of it (section 14), so the integer relative delay
``i_l - n`` lies between -249 and the positive bound, as in release 1.1.

.. table:: Relative-delay bounds per line mode

   ============= ====== ================= ================= ===================
   ``LINE_MODE`` ``G``  Positive bound    Negative bound    ``gmb_pkg`` name
   ============= ====== ================= ================= ===================
   0             1      +248              -248              ``MAX_REL_DELAY``
   1             2      +247              -248              ``MAX_REL_DELAY_8``
   2             4      +245              -248              ``MAX_REL_DELAY_16``
   ============= ====== ================= ================= ===================

The group spread keeps the limit of 13 samples of section 4.2 per group, so
``0 <= o_l <= 20`` holds for every line of a group inside the bounds.

16.7.6 Window faults
^^^^^^^^^^^^^^^^^^^^

In an 8- or 16-line bank a channel sample with a nonzero weight is faulted
when, for any group ``g < G``:

* a line of the group has a tap offset below 0 or above 20, or
* the group window holds fewer than three words (``h_g < 3``) after steps 3
  to 5 of the sample.

A word that is not yet written, has been overwritten or lies before the
resume point is never read. It leaves its window incomplete, so every
weighted sample that needs it is faulted. A late request, a late transfer
from the backlog and a lost transfer are faults as in section 4.4. A
tracked sample with zero weight is never faulted. A channel sample counts one
fault however many of its groups fault, so ``CNT_WIN_FAULT``, ``STICKY_ERR[0]``,
``FAULT`` and ``WINDOW_FAULT`` keep their meaning. A base that moves back or
jumps by more than one word lies outside the validated range. It refills,
and the weighted samples before the refill is complete are faulted.

16.7.7 SRAM accesses
^^^^^^^^^^^^^^^^^^^^

Writes are unchanged, one per live channel and recorded word, or 1/8 per
channel and input sample. A group window reads one word per base advance,
at most four words per refill (three with a base of word -1) and none while
it holds. A word shared in step 5 is read once. A base advances at most once
per eight output samples, so the reads per channel and output sample, without
refills, are bounded as the next table gives.

.. table:: SRAM accesses per channel and sample

   ============= ======== ================ ====================================
   ``LINE_MODE`` Writes   Reads, at most   Refill reads per group window
   ============= ======== ================ ====================================
   0             0.125    0.125            3 (release 1.1)
   1             0.125    0.25             4
   2             0.125    0.5              4
   ============= ======== ================ ====================================

The target of at most 0.3 accesses per channel and input sample applies to
four-line banks. The figures of 8- and 16-line banks are measured by the
SRAM-access measurement of the top-level tests and reported.

16.7.8 Delay generator to read scheduler
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The transfer keeps one channel sample per transfer and the deadline of
section 13: sample ``n`` of channel ``c`` by slot ``c`` of period
``n + 270``. It carries the signals of the next table in every line mode.

.. table:: Delay generator to read scheduler, 16 lines

   ==================== ============== ===================================================
   Signal               Width          Meaning
   ==================== ============== ===================================================
   ``valid``, ``stop``  1, 1           handshake
   ``tag``              ``tag_t``      window, sample ``n``, last
   ``channel``          3              channel of the slice, 0 to 7 in order per sample
   ``delay_int[l]``     16 x 16        ``i_l`` of lines 0 to 15
   ``phase[l]``         16 x 6         ``phi_l`` of lines 0 to 15
   ``weight``           15             ``w``, shared by every line, zero means not issued
   ``fill``             1              the channel is live and inside the aperture at
                                       sample ``n + FILL_LEAD``
   ==================== ============== ===================================================

Lines at or above ``L`` hold whatever they last held, and the read
scheduler ignores them. Its registers of lines ``4 g`` to ``4 g + 3`` sit on
the clock of group ``g`` (section 16.8.1). In a four-line bank lines 0 to 3
carry the released values in the released cycles and the scheduler ignores
``fill``.

16.7.9 Read scheduler to line engines
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The transfer to the engines keeps its slot, its handshake and the issue rule
of section 13. It carries one window per group, as the next table gives.

.. table:: Read scheduler to line engines, 16 lines

   ==================== ============== ===================================================
   Signal               Width          Meaning
   ==================== ============== ===================================================
   ``valid``, ``stop``  1, 1           handshake, one transfer per channel slot
   ``tag``              ``tag_t``      window, sample ``n``, last
   ``channel``          3              channel of the slice
   ``window[g]``        4 x 336        positions 0 to 2 of group window ``g``, word
                                       ``b_g`` in bits 111:0
   ``tap_offset[l]``    16 x 5         ``o_l``
   ``phase[l]``         16 x 6         ``phi_l``
   ``weight``           15             ``w``
   ``fault``            1              window fault on this channel sample
   ==================== ============== ===================================================

A transfer with zero weight loads no window, tap offset or phase register,
as in release 1.1. The registers of group ``g`` load only when ``g < G``.

16.8 Line engines, slice accumulator and cascade
------------------------------------------------

16.8.1 Engine groups and clocks
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each slice has 16 line engines in four groups of four. Engine ``j`` of group
``g`` forms line ``4 g + j`` with the arithmetic of section 8. All engines
take channel ``c`` in slot ``c`` with the same tag, channel and weight, and
each group takes its own group window with the tap offsets and phases of its
lines. The weight is shared by all ``L`` lines, so a channel sample with a
nonzero weight issues ``L`` channel-lines and adds ``L`` to the
issued-operation count. A channel-line with zero weight is never issued, and
no operand register of its engine loads.

Group 0 runs on the slice's compute clock. Group ``g`` from 1 to 3 runs on
its own gated clock through ``u_group_gate[g]`` in ``gmb_slice``, whose enable
``group_en[g]`` comes from the power controller. The enable is high exactly in
the cycles in which ``compute_en`` is high and the slice's open window has
``G > g``, the wake, the abandonment and the last handover included. The
clock of group ``g`` drives every register of lines ``4 g`` to ``4 g + 3``
in the slice: the read scheduler's delay, phase, position, tap-offset and
backlog fields of those lines, the group windows of group ``g``, their issue
registers, the four engines and the group's sums and queue in the
accumulator. The next-word registers of group 0 and entries 2 and 3 of the
accumulator's group-0 queue run on the clock of group 1, because only 8- and
16-line banks use them. In a four-line bank the clocks of groups 1 to 3 take
no edge, and every register that takes an edge is one of release 1.1 or one
of the few that hold the window's group count and the next group to hand
over.

16.8.2 Slice accumulator
^^^^^^^^^^^^^^^^^^^^^^^^

The accumulator keeps ``L`` line sums of 22 bits and adds the issued
contributions of every line as section 8.2 states. At channel 7 of every
sample it pushes one group token per group ``g < G`` into the queue of that
group. A group token holds the tag of the sample, the group index ``g`` and
the partials ``P_4g(n)`` to ``P_4g+3(n)``. The accumulator hands the group
tokens to its cascade node in the order of sample, then group, at most one
per cycle. The stop toward the engines is high while the queue of any group
``g < G`` is full. It is taken from the queue state of the cycle before, as
in release 1.1. In 8- and 16-line banks the group-0 queue counts as full
while its entries 2 and 3 are both held, which includes the cycle after a
sample has left a full queue, because those entries move up one cycle
later. ``issue_count`` is 0 or ``L`` in every cycle (5 bits).

The queue depths are given below, in samples.

.. table:: Accumulator queue depths

   ============ ================= ================================
   Group        Four-line bank    8- and 16-line banks
   ============ ================= ================================
   0            2                 4 (entries 2 and 3 on group 1)
   1 to 3       none              4
   ============ ================= ================================

In a four-line bank the accumulator is that of release 1.1, and its single
group token per sample carries the released tag and four partials with
``g = 0``.

16.8.3 Cascade node
^^^^^^^^^^^^^^^^^^^

A chain token is one group token: the tag, the group index and four 27-bit
values. The head creates, for every window that is not skipped, the ``G``
group tokens of every sample in the order of sample, then group, whether or
not any slice owns the sample. It takes ``G`` from ``LINE_MODE`` of the
window's bank with the record pulse, and a window waiting behind an older
one keeps its own. A node whose slice owns the token's sample (section 9)
adds the four partials of its queue head to the token's four values when the
head's tag and group equal the token's, and pops the head. The four adds of
27 bits are made in one cycle, so a token still passes a node in one cycle.
The node queue holds two group tokens.

A head that can never match is discarded. That is a head of another window,
or one whose sample and group come before the token's in the order of
sample, then group. A head that comes after the token lets the token pass
unchanged. Both are tag mismatches (section 16.8.5).

16.8.4 Pacing, queues and stop bounds
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The head creates the group tokens of sample ``n`` no earlier than the tick of
period ``n + L + CASCADE_PACE``, at most one per cycle, so a period carries at
most ``G`` tokens and every queue downstream of the head sees at most ``G``
per period. Group token ``j`` of sample ``n`` leaves the head in cycle
``j + 1`` after that tick and reaches node ``k`` in cycle ``19 + k + j`` after
the tick of period ``n + L``. The slice pushes its group tokens in cycle 14
after that tick and offers group ``j`` from cycle ``15 + j`` (section 12.5).
No token waits for a partial. A partial waits for its token, in the node
queue once the two tokens ahead of it there have passed, and in the
accumulator before that.

In a four-line bank there is one token per sample. It leaves the head in the
cycle after the tick of period ``n + L + CASCADE_PACE``, as the token of line
0 did in release 1.1, so the corrector receives the lines of a sample no
later than it did, and records and port timing are unchanged. Inside the
chain the timing of section 12.5 changes as follows. Node ``k`` keeps sample
``n`` in its queue until the group token passes in cycle ``19 + k``, three
cycles before the token of line 3 passed, and the partials of sample
``n + 2`` are offered in cycle 32. The handover of slice ``k`` is therefore
held for up to ``max(0, k - 12)`` cycles per sample rather than
``max(0, k - 9)``, and the pace uses ``ceil((6 + k) / 9)`` of the four
samples of the node and accumulator queues rather than ``ceil((9 + k) / 9)``.
A chain held at the corrector for ``D`` cycles stops the line engines of
slice ``k`` only when ``D >= 22 - k``. The compute clock of a slice that no
later window needs stops after the handover of sample ``W - 1`` as section
12.2 states, which comes ``max(0, k - 12)`` cycles after cycle 14 of period
``W + 272``. For slices 10 to 15 of the large build that is 1, 2, 3, 3, 3
and 3 cycles earlier than in release 1.1, and the small build is unchanged.

The largest number of samples that the pace keeps in one accumulator group
queue of slice ``k`` is given below, for the last slice of each build.

.. table:: Accumulator queue use at the pace

   ====== ============= =============== ===============
   ``G``  Group         ``k = 7``       ``k = 15``
   ====== ============= =============== ===============
   2      0 and 1       1               2
   4      0 and 1       1               2
   4      2 and 3       2               3
   ====== ============= =============== ===============

Every queue therefore keeps at least one sample spare, and no stop reaches
the engines in specified operation. Counted as in section 13, a chain held at
the corrector for ``D`` cycles stops the engines of slice ``k`` only when
``D >= 19 - k`` at ``G = 2`` and ``D >= 17 - k`` at ``G = 4``. The backlog of section 13 then absorbs
a further nine cycles before it loses a transfer.

16.8.5 Tag mismatch and abandonment
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A tag mismatch is judged per group token, with the tag and the group: a token
that the node owns meets a queue head whose tag or group differs. It is an
assertion failure, raises one event and sets ``STICKY_ERR[1]``, ``FAULT`` and
``TAG_ERROR`` as in section 9. At an abandonment the node drops every queued
group token and owns no later token of the abandoned window, and the
accumulator drops every queued group token with the slice's other
registers (section 12.2), the group queues included. The bound of section
12.2 on the remaining tokens of an abandoned window counts group tokens.

16.8.6 Interfaces
^^^^^^^^^^^^^^^^^

The accumulator hands group tokens to its node with the signals of the next
table.

.. table:: Slice accumulator to cascade node (one group token per transfer)

   ==================== ================== ===================================================
   Signal               Width              Meaning
   ==================== ================== ===================================================
   ``valid``, ``stop``  1, 1               handshake
   ``tag``              ``tag_t``          window, sample ``n``, last
   ``group``            2                  ``g``, 0 in a four-line bank
   ``partial[j]``       4 x 22             ``P_4g+j(n)``
   ==================== ================== ===================================================

The chain and the cascade to the corrector carry the signals of the next
table.

.. table:: Cascade chain and cascade to corrector (one group token per transfer)

   ==================== ================== ===================================================
   Signal               Width              Meaning
   ==================== ================== ===================================================
   ``valid``, ``stop``  1, 1               handshake
   ``tag``              ``tag_t``          window, sample ``n``, last (set on every group
                                           of sample ``W - 1``)
   ``group``            2                  ``g``, 0 in a four-line bank
   ``value[j]``         4 x 27             running sum of line ``4 g + j``
   ==================== ================== ===================================================

The slice and its node take the signals of the next table beside those of
section 13.

.. table:: New inputs of the slice and the cascade node

   =================== ================ ==========================================================
   Signal              Width            Meaning
   =================== ================ ==========================================================
   ``group_en[g]``     3                compute clock enable of group ``g``, 1 to 3, from the power
                                        controller, as section 16.8.1 states
   ``line_mode``       2                ``LINE_MODE`` of the bank of the newest window, valid from
                                        the record pulse as the record, read by the compute units
                                        at the wake and by the head at the record pulse
   =================== ================ ==========================================================

The power controller ends the compute clock of a slice after the handover
of the window's last group token, the one with the last flag and group
``G - 1``, rather than at the first token with the last flag.

The constants of the next table are added to ``gmb_pkg`` in the block that
follows the filter, weights and sums. The group token ports use the shared
constants of section 16.4 directly (``partial_t [LINES_PER_GROUP-1:0]``,
``sum_t [LINES_PER_GROUP-1:0]`` and ``logic [LINE_GROUP_WIDTH-1:0]``), so no
new type is needed.

.. table:: Constants of the line groups

   ====================== ======= ===========================================
   Name                   Value   Meaning
   ====================== ======= ===========================================
   ``FILL_LEAD``          8       samples of the fill flag's look-ahead
   ``MAX_REL_DELAY_8``    247     positive bound of an 8-line bank
   ``MAX_REL_DELAY_16``   245     positive bound of a 16-line bank
   ``GROUP_WINDOW_WORDS`` 4       word positions of a group window
   ``FIRST_QUEUE_DEPTH``  2       group-0 queue of a four-line bank, samples
   ``GROUP_QUEUE_DEPTH``  4       group queue of 8- and 16-line banks, samples
   ====================== ======= ===========================================

16.9 Gain equalization of sixteen lines and coherent compounding
----------------------------------------------------------------

In an 8- or 16-line bank the corrector equalizes each of the ``L`` lines
with its own depth gain and, when the record asks for compounding, sums
the gain-weighted lines of the ``N_c`` transmits of a group in the
compounding store. It takes one group token at a time from the chain,
splits it over its two lanes and hands at most one line sample per lane and
cycle to the IQ demodulator. A four-line bank behaves exactly as sections
10 and 15 state, on lane 0 alone, with the released input FIFO, table
load, flush pace and store accesses.

16.9.1 Gains of 8 and 16 lines
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Line ``l`` of a window (``l`` from 0 to ``L - 1``) takes the gain
``g_l(n)`` of section 10.1 from the 65-point table ``GAIN[l]`` of the
window's bank. Without compounding, and in a compounding record with
``N_c = 1``, the line goes out as

``out_l(n) = sat_24(p_l(n))`` with ``p_l(n) = (V_l(n) * g_l(n) + 8192) >>> 14``

which is the no-overlap formula of section 10.2. ``V_l(n)`` is the 27-bit
value of line ``l`` in the group token of group ``l >> 2``, and ``p_l(n)``
is kept unsaturated (it has at most 29 bits with sign).

The corrector reads the gains through two ports of the registers. The
released table port gives one 17-bit entry of ``GAIN[l]`` (``l < 4``) or
``DEPTH_WEIGHT`` per request, at address ``65 l + k`` or ``260 + k``. The
upper gain port gives one 64-bit word per request, the gains of the four
lines of group ``h + 1`` at point ``k`` (word ``65 h + k``, ``h`` from 0 to
2, line ``4 h + 4 + j`` in bits ``16 j + 15 : 16 j``). Each port returns its
data in the cycle after the request and holds it until the next request of
that port. The corrector requests only a bank that a window in flight is
bound to, and makes no upper request in a four-line bank.

The cache holds, for every line of the window, the points ``k`` and
``k + 1`` in use and the prefetched point ``k + 2``. A load reads, on the
table port, point ``k`` and then ``k + 1`` of line 0, then of lines 1, 2 and
3 (eight requests), and on the upper port, in the same cycles, points ``k``
and ``k + 1`` of group 1, then of groups 2 and 3 up to group ``G - 1``
(``2 (G - 1)`` requests). Both ports start in the cycle after the load is
started and the upper port ends first, so every line mode loads in the
ten cycles of release 1.1, and a group token is taken only once the load
has ended. While segment ``k`` is used, point ``k + 2`` is prefetched in
four table requests and ``G - 1`` upper requests, and the first group token
of sample ``256 (k + 1)`` moves every line to the next segment, so a
segment change never stalls. The load starts at the first group token of a
window that finds the cache without its window, and the last group token
of a window (group ``G - 1`` of sample ``W - 1``) empties the cache.

16.9.2 Compounding
^^^^^^^^^^^^^^^^^^

A compounding record with ``N_c >= 2`` and position ``k`` (0 to ``N_c - 1``)
handles line ``l`` of sample ``n`` as below, where ``S_l(n)`` is the 24-bit
partial held in the store for that line and sample.

.. table:: Line samples of a compounding window

   ======================================== ======================================= ============================
   Window                                   Store                                   Output
   ======================================== ======================================= ============================
   starts a group, ``k < N_c - 1``          writes ``sat_24(p_l(n))``               none
   continues, ``k < N_c - 1``               reads ``S``, writes ``sat_24(S + p)``   none
   continues, ``k = N_c - 1``               reads ``S``, writes nothing             ``sat_24(S + p)``
   does not continue, ``k = N_c - 1``       no access                               ``sat_24(p)``
   ======================================== ======================================= ============================

The sum ``S + p`` is formed exactly, in 30 bits, and saturated once, so a
member that continues a group adds its unsaturated product to the stored
partial. Whether a window starts or continues a group is decided at its
plan (section 16.9.3). A window with ``N_c = 1``, a record without
compounding and a window that continues nothing at ``k = N_c - 1`` send
their lines out as ``sat_24(p)``, and the store is empty after each of
them (section 16.9.4).

The line record that a window sends out carries the contributions of the
window and of every transmit that continued the group before it, so its
``contrib`` is the group's count plus one when it continues and 1
otherwise. ``INCOMPLETE`` is set when the record has compounding, ``N_c``
is 2 or more and ``contrib`` is less than ``N_c``.

16.9.3 Group state and continuation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The corrector plans the windows one at a time, in the order of their record
deadlines, once the previous window has left the corrector, its flush has
ended and its last store write has been made (section 10.3 for the
four-line plan). The store then holds one of the following:

* nothing (empty), after reset, after the last member of a group has read
  it, after a flush and after a discard
* the two overlap lines of a four-line transmit, with the fields of section
  10.3
* the partials of one group, with the kept fields of the next table

.. table:: Fields kept with a group

   ================== ======= ============================================================
   Field              Width   Value
   ================== ======= ============================================================
   ``frame``          16      frame number of the group's windows
   ``generation``     16      ``BANK_GEN`` at the plan of the group's windows
   ``line_mode``      2       ``LINE_MODE`` of the group's bank
   ``length``         15      ``W``
   ``sine[l]``        16 x L  line sines, for ``l`` from 0 to ``L - 1``
   ``settings``       20      ``FORMAT``, ``IQ_ENABLE``, ``DECIMATION``, ``IQ_PHASE_INC``
   ``position``       3       ``k`` of the last contributor
   ``tx_index``       12      transmit index of the last contributor
   ``diverging``      1       transmit type of the last contributor
   ``contrib``        4       contributions summed into the partials, 1 to 7
   ``status``         8       OR of ``MISSING_SAMPLE``, ``WINDOW_FAULT`` and ``TAG_ERROR``
                              of every contributor
   ================== ======= ============================================================

The fields describe the group once its last writing window has left the
corrector. A window that writes the store sets them when it leaves: a
window that starts a group loads every field from its own descriptor,
record, bank settings and generation at its plan, with ``contrib = 1``, and
a window that continues sets ``position``, ``tx_index`` and ``diverging``
to its own, adds 1 to ``contrib`` and ORs its window status (the carried
flags of ``i_status`` when its last line sample leaves the corrector) into
``status``. The fields of a group therefore stay as they were while a
flushing window runs.

A compounding window of an 8- or 16-line bank with ``N_c >= 2`` continues
the stored group when every condition below holds at its plan:

* the store holds a group
* the window's frame number and ``BANK_GEN`` at the plan equal ``frame``
  and ``generation``
* the window's ``LINE_MODE``, ``W`` and line sines 0 to ``L - 1`` equal
  ``line_mode``, ``length`` and ``sine``
* the window bank's ``FORMAT``, ``IQ_ENABLE``, ``DECIMATION`` and
  ``IQ_PHASE_INC`` equal ``settings``
* the window's position ``k`` is greater than ``position``

Position 0 therefore always starts a new group. A skipped window leaves a
group as it is, so a member that is late, rejected or read with an error
does not break its group, and the next member continues it with one
contribution less. A stored group that the planned window does not continue
is stale. Because a frame start changes the frame number, it makes the
store stale for the next window. A record whose position is not below its
``N_c`` is rejected by the sequencer, and the corrector asserts
``k < N_c`` at every plan.

16.9.4 Stale partials, flush and loss
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A stale group is flushed when the planned window is a compounding window of
an 8- or 16-line bank with ``N_c >= 2`` and ``k < N_c - 1``, so that its
own lines go into the store, and its ``LINE_MODE`` and ``W`` equal
``line_mode`` and ``length``. In every other case a stale group is
discarded. The next table gives the outcome of each plan.

.. table:: Plans by store content

   ================================ ===================================== ==========================================
   Planned window                   Store holds overlap lines             Store holds a group
   ================================ ===================================== ==========================================
   four-line, not skipped           section 10.3                          discarded, then section 10.3
   skipped, any bank                flushed or dropped (section 10.3)     kept
   8 or 16 lines, lines go out      discarded                             continued at ``k = N_c - 1``, otherwise
                                                                          discarded
   8 or 16 lines, lines stored      discarded                             continued, or flushed when ``L`` and ``W``
                                                                          match, otherwise discarded
   ================================ ===================================== ==========================================

"Lines go out" means a record without compounding, ``N_c = 1`` or
``k = N_c - 1``. A skipped window forms no lines, so it treats stored
overlap lines as release 1.1 does in every bank, ``LINE_MODE = 3``
included: they are flushed as records of their own with ``NO_PARTNER``, or
dropped on a length or generation mismatch, and a rejected or late 8- or
16-line transmit therefore loses no line of the four-line transmit before
it. Only a window that forms 8 or 16 lines of its own discards them,
because its lanes and records are taken by its own lines. An empty store
is never flushed or discarded, so a group that its last member has read
costs the next window nothing. After a discard or a flush the store is
empty, and the window then starts its own group when it stores its lines.

A discard writes no record and makes no store access. It gives the number
of lines discarded, ``L`` of the group (8 or 16) or 2 for overlap lines, to
the registers on the loss count (section 16.9.11). The registers add that
number to ``CNT_LOST_COMP``, set ``STICKY_ERR[2]`` and raise
``COMPOUND_LOSS``. A plan makes at most one discard.

A flush sends every line of the stale group as a record of its own during
the flushing window. The window reads each store word before it writes
it (section 16.9.5), and each line sample of the window whose word has been
read sends the stale partial ``S_l(n)`` out in place of its own line, which
goes into the store. Flushed line ``l`` therefore leaves on lane ``l mod 2``
at the window's own rate, sample by sample, and its records take their ring
slots in the order of their first samples, line ``2 i`` before line
``2 i + 1``. The flushed records carry the kept fields of the stale group
(section 16.9.7) with ``INCOMPLETE`` set, because a stored group never has
its last member.

A stale group whose kept ``IQ_ENABLE`` is set and whose kept generation
differs from the flushing window's generation is dropped instead of
flushed, as section 15.8 drops a stored IQ line. Each of its ``L`` lines
becomes one token with ``first``, ``last``, ``DROPPED`` and
``INCOMPLETE`` set, sample index 0 and value 0, sent at the plan, two per
cycle (lines ``2 i`` and ``2 i + 1`` on lanes 0 and 1), before any token of
the window. The drop reads nothing, and the window stores its lines as a
new group. Each dropped line counts in ``CNT_LINE_DROP`` and raises
``LINE_DROP`` at the DMA. It is not a loss to compounding.

16.9.5 Compounding store
^^^^^^^^^^^^^^^^^^^^^^^^

The store holds 16,384 words of 192 bits (131,072 samples of 24 bits) in
four ``gmb_ram_1rw`` instances of 4,096 words, word ``a`` in instance
``a >> 12`` at row ``a mod 4096``. Each instance is two rows of five
2,048 x 39 macros, so the wrapper passes a clock edge only to the macro row
of an access. A register selects the instance whose read data the
corrector uses, and it loads only on a read, so the data of the last read
hold through writes and idle cycles.

In a four-line bank the store keeps the two overlap lines in instance 0,
exactly as the released line store does (section 10.3), and instances 1 to
3 take no access. In 8- and 16-line banks word ``a`` holds lines ``8 h`` to
``8 h + 7`` of sample ``n`` with ``a = n`` for ``L = 8`` and ``a = 2 n + h``
for ``L = 16`` (section 16.4). Group token ``g`` covers lines ``4 g`` to
``4 g + 3``, which are bits ``96 (g mod 2) + 95 : 96 (g mod 2)`` of word
``a`` with ``h = g >> 1``. A window uses words 0 to ``L W / 8 - 1``, and
``L W <= 131,072`` holds for every record with ``N_c >= 2`` (the sequencer
rejects a larger one), which the corrector asserts at the plan.

Each word is accessed at most once for reading and once for writing per
window, and only when the window needs it:

* A window that continues a group, or that flushes a stale group, reads
  word ``a`` when the first line pair of an even group token (``g mod 2 =
  0``) is in the first pipeline stage. Every line sample of the word takes
  its partial from the read data in the second stage. The next read is made
  at least four cycles later, after the last line pair of the word has
  passed the second stage.
* A window that stores its lines gathers the eight saturated results of
  word ``a`` as they leave the last pipeline stage. When the last line pair
  (lines ``8 h + 6`` and ``8 h + 7``) leaves it, the whole word is loaded
  into a write register, and it is written in the next cycle, or one cycle
  later when a read is made in that cycle. The later cycle is always free,
  because reads are at least four cycles apart, and the write register is
  free again before the next word is complete.

A word is therefore read before it is written in every window, and the
plan of the next window waits for the last write, so the next window reads
what this window wrote. Per window of ``W`` samples the store takes
``L W / 8`` writes from a window that stores its lines, ``L W / 8`` reads
from a window that continues or flushes, and no access in a window whose
lines go out without continuing, after a discard or after a drop. The RAM
enable is high only for these accesses.

16.9.6 Lanes and throughput
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each lane has its own copy of the five-stage pipeline of the released
corrector and its own output register. In a four-line bank lane 0 takes the
group token's lines 0 to 3 one per cycle, interleaved with the flushed
overlap lines exactly as section 10.3 and the released corrector take line
tokens, and lane 1 takes nothing. In 8- and 16-line banks a group token
``g`` enters in two cycles, lines ``4 g`` and ``4 g + 1`` on lanes 0 and 1
in the first and lines ``4 g + 2`` and ``4 g + 3`` in the second, and the
FIFO pops it in its second cycle. Line ``l`` therefore stays on lane
``l mod 2`` with lane record ``l >> 1`` (section 16.3), and its samples
leave in order. A line pair that enters in cycle ``e`` leaves both output
registers in cycle ``e + 6``, as a line sample of a four-line bank does.
A window leaves the corrector when its last line sample (line 3, or the
pair of lines ``L - 2`` and ``L - 1``, of sample ``W - 1``) leaves the last
stage, and the window-done pulse follows in the next cycle, as in release
1.1.

A period carries at most ``G`` group tokens, which take ``2 G`` of its nine
cycles (8 at 16 lines), so the corrector sends at most ``L`` line samples
per period, at most ``L / 2`` on each lane. Flushed partials replace the
window's own lines on the same lanes and add nothing. The store takes at
most two reads and two writes per period at 16 lines and one of each at 8
lines. The cache prefetch takes ``L`` table requests per 256 samples.

16.9.7 Header fields and status
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The header fields of a record of an 8- or 16-line bank come from the
window for its own lines and from the kept fields for flushed partials, as
the next table gives. Fields not listed are those of section 15.9.

.. table:: Header fields in 8- and 16-line banks

   ================ ================================================= ==================================================
   Field            Own line of the window                            Flushed or dropped partial
   ================ ================================================= ==================================================
   ``frame``        the window's frame                                kept ``frame``
   ``tx_index``     the window's transmit index ``t``                 kept ``tx_index``
   ``number``       ``l``, 0 to ``L - 1``                             ``l``
   ``overlap``      0                                                 0
   ``compound``     the record's compounding bit                      1
   ``diverging``    the record's transmit type                        kept ``diverging``
   ``direction``    ``(L (t - k) + l) mod 2^16``, ``k = 0`` without   ``(L (t - k) + l) mod 2^16`` with the kept
                    compounding                                       ``tx_index`` and ``position``
   ``angle``        the record's sine of line ``l``                   kept ``sine[l]``
   ``length``       ``W``                                             kept ``length``
   ``contrib``      section 16.9.2                                    kept ``contrib``
   ``lines``        ``L``                                             kept ``L`` (from ``line_mode``)
   settings         the window's bank                                 kept ``settings``, coefficient bank of the
                                                                      flushing window
   ``status``       the window's status, with kept ``status`` when    kept ``status``, ``INCOMPLETE``, and
                    it continues, and ``INCOMPLETE`` by section       ``DROPPED`` for a dropped partial
                    16.9.2
   ``stored``       0                                                 1
   ================ ================================================= ==================================================

A record of a window's own lines (``stored = 0``) takes its window's status
again from the DMA once the window is final, as records 0 to 3 do in a
four-line bank (section 10.5), so its header holds the OR of every
contributor's status and of its own window. A flushed or dropped partial
(``stored = 1``) carries only the status kept with it, which is final,
because every contributor has left the corrector before the flush is
planned. In a four-line bank ``contrib``, ``lines``, ``compound``,
``diverging`` and ``incomplete`` are 0, and ``stored`` is set for records 4
and 5 only.

16.9.8 Input FIFO and stop
^^^^^^^^^^^^^^^^^^^^^^^^^^

The input FIFO holds 16 group tokens (tag, group and four 27-bit values)
and ``o_chain_stop`` is its full flag. In specified operation it is never
full, in every line mode:

* In a four-line bank a group token takes four entry cycles and the flush
  at most two more per period. The table load at the first token (ten
  cycles) and the flush wait of section 10.3 (at most one store word) let
  at most three group tokens wait, as the released bound of eight line
  tokens gives.
* In 8- and 16-line banks the entry takes one group token every two
  cycles. At most ``2 G`` group tokens arrive in ``2 G`` consecutive cycles
  (the tokens of two samples across a period boundary) and at most ``G`` in
  every later period. At the first token of a window the load holds the
  entry for ten cycles, so at most ``2 G + 2`` tokens (10 at 16 lines) are
  queued when it ends. The entry then gains half a token per period at 16
  lines and more at 8 lines, so the FIFO holds at most ``2 G + 2`` group
  tokens. The dropped partials of section 16.9.4 enter at the plan, in
  ``L / 2`` cycles, before the first token of the window can arrive.

A store read never delays the entry, and a store write waits for a read,
never the reverse. The assertion ``a_input_never_full`` checks that no
token arrives at a full FIFO.

The top level offers the corrector the last node's tokens at the
corrector's entry rate. After a group token is taken, the next one is
offered three cycles later when the newest window is a four-line window,
and one cycle later otherwise, and the last node holds its output
meanwhile. The remaining tokens of an abandoned window (section 12.2), which
can leave the head at one per cycle after a stop, therefore leave the chain
at the rate of the released line tokens and never fill the input FIFO.

16.9.9 Reset, stop, loss and window faults
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A reset empties the store (no record of its partials or overlap lines is
written and nothing is counted as lost), clears the input FIFO, the cache,
the plans, the pipelines of both lanes, the word and write registers and
the drop tokens, and the corrector takes no token while ``i_rst_n`` is
low. The RAM contents are not used after reset, because a window reads
only words that a window of its group has written since.

The head of the chain creates every token of a window that is not skipped,
whatever the slices own, so every word of a stored group is written in
every storing window. A window fault, a tag mismatch, a missing sample or
a lost channel sample of a member changes no access and reaches the
compounded line through the status: the member's window status is ORed
into the kept ``status`` when it leaves, and the last member's own status
is taken by the DMA. A stop from the input FIFO only delays tokens. A
member lost by a late, rejected or bus-error record, or by a trigger
overrun, is simply absent from the group (section 16.9.3).

16.9.10 Clocks and power
^^^^^^^^^^^^^^^^^^^^^^^^

Lane 1 (its pipeline and output register), the cache registers of lines 4
to 15, the word and write registers of the store and the kept fields of a
group run on the corrector's wide clock, the net ``wide_clk`` of
``gmb_corrector`` behind ``gmb_clock_gate``. The store's registers take
it from a second gate inside ``gmb_line_store`` on the same enable
(``o_wide_enable``), so the two gated clocks take the same edges. The
enable is high from the cycle of the plan of an 8- or 16-line window that
is not skipped until that window has left the corrector and lane 1, the
write register and the drop tokens are empty, and it is forced high in
reset. A skipped window
changes only the store content, which is on the core clock. In a
four-line transmit the wide clock takes no edge, instances 1 to 3 of the
store take none, and lane 0, the cache of lines 0 to 3 and instance 0 take
the edges of release 1.1. The input FIFO, which is wider than the released
one because a group token holds four values, runs on its own gated clock,
the net ``input_clk``, enabled in a cycle with a push, a pop or reset, so
its storage takes an edge only when a token arrives or leaves, so that the
corrector's power in a four-line transmit stays that of release 1.1. A cycle without a line pair loads no operand register of
either lane.

16.9.11 Interfaces of the corrector
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The chain delivers group tokens (section 16.4). The corrector takes the
signals in the next table from the last cascade node.

.. table:: Cascade to corrector (one group token per transfer)

   ==================== ================ ===================================================
   Signal               Width            Meaning
   ==================== ================ ===================================================
   ``valid``, ``stop``  1, 1             handshake
   ``tag``              ``tag_t``        window, sample ``n``, last (set on every group of
                                         sample ``W - 1``)
   ``group``            2                group index ``g``, 0 in a four-line bank
   ``value[j]``         4 x 27           ``V_{4 g + j}(n)``
   ==================== ================ ===================================================

Besides the released window inputs, the corrector reads at the plan of
each window the fields of ``wide_record_t`` (section 16.5.2) in the next
table, from the record of the window's identifier, and ``LINE_MODE`` of
the window's bank.

.. table:: Window inputs of 8- and 16-line banks

   ==================== ======= ============================================================
   Input                Width   Meaning
   ==================== ======= ============================================================
   ``line_mode[b]``     2       ``LINE_MODE`` of bank ``b``
   ``compound``         1       record ``mode[4]``, 0 in a four-line record
   ``diverging``        1       record ``mode[3]``, 0 in a four-line record
   ``group_size``       4       ``N_c``, 1 without compounding
   ``position``         3       ``k``, 0 without compounding
   ``sine[l]``          16 x 16 line sines 0 to 15, 0 beyond ``L``
   ==================== ======= ============================================================

The corrector reads the upper gain tables through the port in the next
table. The released table port is unchanged.

.. table:: Upper gain port (to the registers)

   =================== ===== ======= ==================================================
   Port                Dir   Width   Description
   =================== ===== ======= ==================================================
   ``o_upper_req``     out   1       read request
   ``o_upper_bank``    out   1       bank of the window
   ``o_upper_addr``    out   8       word ``65 h + k``, 0 to 194
   ``i_upper_data``    in    64      gains of group ``h + 1`` at point ``k``, one cycle
                                     after the request, held until the next request
   =================== ===== ======= ==================================================

The loss count goes to the registers through their event stage. It is
``L`` of a discarded group (8 or 16) or 2 for discarded overlap lines in
the cycle after the plan that discards, and 0 in every other cycle.

.. table:: Loss count (to the registers)

   ==================== ===== ======= ============================================================
   Port                 Dir   Width   Description
   ==================== ===== ======= ============================================================
   ``o_lost_count``     out   5       lines discarded without a record in this cycle
   ==================== ===== ======= ============================================================

Each lane drives the line stream of section 15.9 into its copy of the IQ
demodulator, with the changes of the next table, which are the lane fields
of section 16.10.4. Lane 1 is idle (valid low, every other signal held) in
a four-line bank.

.. table:: Corrector to IQ demodulator, per lane

   ==================== ======= ============================================================
   Signal               Width   Meaning
   ==================== ======= ============================================================
   ``record``           3       0 to 5 in a four-line bank (section 15.9), ``l >> 1`` in
                                8- and 16-line banks
   ``number``           4       line ``l`` of the transmit
   ``compound``         1       header ``mode[2]``
   ``diverging``        1       header ``mode[3]``
   ``contrib``          4       header ``contrib``, 0 in a four-line bank
   ``lines``            5       header ``lines``, ``L`` of the window or the kept ``L`` of a
                                flushed or dropped partial, 0 in a four-line bank
   ``incomplete``       1       header status bit ``INCOMPLETE``, valid with ``first`` and
                                again with ``last``
   ``stored``           1       stored line or partial, whose status is final at the
                                corrector, so the DMA does not take the window status
   ==================== ======= ============================================================

The last six fields form ``lane_fields_t`` of section 16.10.4, and
``number`` is a port of its own.

The two lanes are independent streams. In 8- and 16-line banks both carry
a line pair in the same cycle, and the first samples of lines ``2 i`` and
``2 i + 1`` leave in one cycle, lane 0 holding the lower line. A lane
carries at most eight records of a window and, in a flushing window, only
flushed partials.

16.10 Back-end lanes: IQ demodulator and output DMA
---------------------------------------------------

The corrector hands its line samples to the back end on two lanes (section
16.3). Each lane has its own IQ demodulator, and the output DMA takes one
token from each lane in every cycle. The DMA shares its slot allocation,
record contexts, line FIFO and write channels between the lanes. In a
four-line bank only lane 0 carries records, with the record numbers,
regions, record limit and timing of sections 10 and 15.

16.10.1 IQ demodulator lanes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The IQ demodulator is two instances of ``gmb_iq_demod``, one per lane, each
the datapath of section 15 with eight records instead of six (parameter
``NUM_RECORDS = LANE_RECORDS``). A lane takes at most one token per cycle
and never stops the corrector. Its arithmetic, emission order, fixed
latency of nine cycles to the queue and 32-entry queue are those of
sections 15.2 to 15.6, applied to the lane's own records.

A lane record number is a record of the lane in the sense of section 15.
It takes a first token only after every token of its previous record has
left the lane. In a four-line bank lane 0 uses records 0 to 5 as section
15.9 states and lane 1 receives no token. In 8- and 16-line banks line
``l`` uses record ``l >> 1`` of lane ``l mod 2``, so a lane holds at most
four records of an 8-line window and eight of a 16-line window. The records
of a window that flushes stored partials are its flushed lines, numbered by
their line in the same way, because such a window sends none of its own
lines.

The queue bound of section 15.6 holds for a lane of every mode, counted as
that section counts it. Only a last token pushes more than one entry, and
every other token pushes at most one while the queue pops one per cycle.
At ``D = 1``, which only an 8-line bank allows, a lane holds four records,
whose last tokens in consecutive cycles push 20 entries, so the queue holds
at most 18. At ``D >= 2`` the eight last tokens of a 16-line lane push four
entries each, 32 in all, and the queue holds at most 26. Eight last tokens
at ``D = 1`` would push 40 entries and overflow the queue, which is one
reason why IQ at ``D = 1`` in a 16-line bank is a record error. Every
output therefore leaves a lane at most 41 cycles after its token was
captured, as in section 15.6.

16.10.2 Lane clocks
^^^^^^^^^^^^^^^^^^^

Lane 0 is clocked exactly as section 15.7 states: its input register,
record table, token pipeline, RF ring, queue and output register run on the
free clock, and its mixer and filter registers on its gated clock
``iq_clk``.

Lane 1 (parameter ``LANE_GATE = 1``) puts the whole lane behind a lane
clock ``lane_clk`` from ``gmb_clock_gate``, and its ``iq_clk`` is gated
from ``lane_clk`` as that of lane 0 is from the free clock. The enable of
``lane_clk`` is high in a cycle in which the corrector presents a lane 1
token, or in which the lane is busy. The lane is busy while any record is
held (section 15.7), any stage holds a valid token, the queue is not empty,
the output register is valid, or either count register is nonzero. The
token valid comes from a corrector register, so the enable meets the setup
of the clock-gate cell and the gate passes the edge that captures the
token. A first token is therefore never lost. Once busy, the lane clock
runs in every cycle until the lane is idle, so the RF ring's free-running
count of section 15 still returns to its entry after eight cycles. In reset
the gate is open, as every ``gmb_clock_gate`` is. Lane 1 takes no clock edge
outside reset in a four-line transmit, and no edge between windows.

The accumulators of records 6 and 7 of a lane sit behind one more
``gmb_clock_gate``, the net ``g_upper_clock.upper_clk`` of
``gmb_iq_filter``, gated from ``iq_clk``. Its enable is high in a cycle in which the low or the high half
stage of the filter holds an IQ token of record 6 or 7, and it is forced on
in reset. A four-line IQ transmit therefore clocks the accumulators of
records 0 to 5 exactly as release 1.1 does and those of records 6 and 7
not at all. The record table entries of records 6 and 7 run on the lane's
free clock and load only with a first token of their record.

In ``gmb_top`` lane 0 is the instance ``u_iq_demod`` and lane 1 the
instance ``u_iq_demod_lane1``. Each has the nets ``lane_clk`` and
``iq_clk``, and ``lane_clk`` of lane 0 is the free clock.

16.10.3 Bank hold and counts
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``gmb_iq_events`` combines the two lanes for the registers. The bank hold
to the registers is the OR of the two lanes' holds, bit by bit, so the
shadow bank stays locked until the last token bound to the old bank has
left both lanes. The operation count per cycle is the sum of the two
lanes' registered counts (0 to 16, five bits), and the saturation count the
sum of their saturation counts (0 to 20, five bits). The sums are
combinational, so each count reaches the registers' event stage in the
cycle of section 15.6, four and nine cycles after its token's capture. A
lane that is not clocked holds both counts at zero (section 16.10.2), so it
adds nothing.

16.10.4 Line stream of a lane
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each lane takes from the corrector the stream of section 15.9 with the
changes in the next table, which are those of the corrector's lane stream
(section 16.9). The fields are valid with ``first`` but ``incomplete``,
which is valid with ``last`` as ``status`` is, and the DMA receives them
from the lane with ``open`` (``incomplete`` with ``last``).

.. table:: Fields of a lane token beyond section 15.9

   ==================== ============== ===================================================
   Signal               Width          Meaning
   ==================== ============== ===================================================
   ``record``           3              lane record, 0 to 5 in a four-line bank, ``l >> 1``
                                       in 8- and 16-line banks
   ``number``           4              line of the transmit, 0 to 15, header ``line``
   ``compound``         1              header ``mode[2]``
   ``diverging``        1              header ``mode[3]``
   ``contrib``          4              header ``contrib``, 0 in a four-line bank
   ``lines``            5              header ``lines``, ``L`` or 0 in a four-line bank
   ``incomplete``       1              header status ``INCOMPLETE``
   ``stored``           1              stored line or partial, whose status is final with
                                       its last token
   ==================== ============== ===================================================

``direction`` stays 16 bits and carries ``L (t - k) + line`` modulo
``2^16`` in 8- and 16-line banks. In a four-line bank the corrector sets
``stored`` for records 4 and 5 and clears it for records 0 to 3, and gives
``compound``, ``diverging``, ``contrib``, ``lines`` and ``incomplete`` as
zero. A lane keeps the new fields in its record table with the other header
fields, takes ``incomplete`` again with the last token as it takes
``status``, and hands them on unchanged. ``compound``, ``diverging``,
``contrib``, ``lines``, ``incomplete`` and ``stored`` form the packed type
``lane_fields_t`` of ``gmb_pkg``, and ``number`` stays a port of its own.

16.10.5 DMA lanes and regions
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The DMA takes one token from each lane in every cycle and never asserts
stop. Each lane has its own input stage, which keeps the state of the
lane's records, rounds 16-bit samples and packs them, and one packer per
lane record. Region ``r`` of the line FIFO belongs to record ``r mod 8`` of
lane ``r >> 3``, so lane 0 owns regions 0 to 7 and lane 1 regions 8 to 15.
Every region holds 42 beats. Region ``r`` covers rows ``B + 42 (r mod 8)`` to
``B + 42 (r mod 8) + 41`` with ``B = 512 (r >> 3)``. In a four-line bank
lane 0 uses regions 0 to 5 at rows 0 to 251, which are the released regions.

The line FIFO is 1,024 rows of 128 bits in four banks of 256 rows, each one
``gmb_ram_1rw`` of 256 x 128. Row ``a`` lies in bank ``a >> 8`` at address
``a mod 256``. Lane 0 writes only banks 0 and 1, and lane 1 only banks 2
and 3, so the two lanes never write one bank in the same cycle. Each lane
has the released write stage: a completed beat takes the lane's write
register and is written in the next cycle, and a carry beat waits in the
lane's carry register for a cycle without a beat of that lane. The tail
outputs of a lane's records arrive in consecutive cycles, and the two
outputs before an IQ24 last token that crosses a beat close no beat, so
the carry register is free when the lane's next carry beat arrives. A region overflows and its line is dropped
under the released rule, a beat finding 42 beats in its region or a carry
beat finding 41.

The write channel reads one beat per cycle at most, from the region of its
current burst. The read is granted when no write of either lane goes to the
bank of the read row in that cycle. A four-line transmit therefore accesses
bank 0 alone, with the writes and reads of release 1.1 in the same cycles,
and banks 1 to 3 take no clock edge.

Lane 1's input stage, its packers and its write and carry registers run on
a lane clock from ``gmb_clock_gate``, the net ``lane1_clk`` of
``gmb_output_dma``. Its enable is high in a cycle in which lane 1 presents
a token, or in which lane 1's packing stage, write register or carry
register is valid, and it is forced on in reset. Lane 0's input stage and
its packers of records 0 to 5 run on the free clock as in release 1.1. Its
packers of records 6 and 7 each have a ``gmb_clock_gate`` enabled in the
cycles in which the packer takes a token, because a packer loads its
registers only then.

The 32 contexts are clocked in four groups of eight, contexts ``8 j`` to
``8 j + 7`` on the net ``group_clk[j]`` of ``gmb_dma_contexts``, each
through ``gmb_clock_gate``. A group's enable is high in a cycle in which one
of its contexts is allocated, takes a token from its lane's packing stage,
counts a FIFO write, issues a burst or its header, takes a write response,
takes its window's final status or is published, and it is forced on in
reset. Every update of a context's registers happens in one of these
cycles, so the gating changes no value. The regions, the allocation, the
pending drop count and the write channels run on the free clock. In a
four-line transmit lane 1, banks 1 to 3 of the line FIFO, lane 0's packers
6 and 7 and the context groups without an event therefore take no clock
edge, while the registers of regions 6 to 15 and the few registers added to
the allocation take edges of the free clock and hold their values.

16.10.6 Record limit and contexts
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A record holds a context from the cycle its open token reaches the DMA
until its slot is published. The DMA has 32 contexts, allocated and
published in order as a ring. A record opening in a four-line bank
(``lines = 0``) is dropped whole when eight contexts are in use, which
is the released limit. A record of an 8- or 16-line bank is dropped when
all 32 are in use.

Thirty-two contexts let the 16 records of a window open while the 16
records of the window before it still wait for write responses. Every line
of an 8- or 16-line window has the window's length, so all of its records
open within the window's first period and close in its last period. The
next window starts no earlier than period ``W + L`` of the previous one,
within a few periods of that window's last token, and its first tokens
leave the corrector no earlier than its period ``L = 272`` (section 2.2),
so about 2,400 cycles separate the two windows. A memory that returns every
response within about 2,000 cycles completes every record in that time,
and with 32 contexts a slower memory still loses no line of the next window
to the limit. A line is lost to the limit only when the records of two
earlier windows are both unfinished, and it is then dropped and counted.

16.10.7 Slot allocation
^^^^^^^^^^^^^^^^^^^^^^^

A record takes the next ring slot and the next context when its open token
reaches the DMA. When both lanes present an open token in one cycle, lane
0's record takes the next slot and context and lane 1's record the ones
after them. Both are judged with the consumer index and the context states
at the start of the cycle, and lane 1's record also counts lane 0's
allocation as made: it needs the slot after lane 0's to be free and one
more context to be under its limit. If lane 0's record is dropped for want
of a slot or context, lane 1's record is judged for the same slot and
context as lane 0's record was. A record whose data does not fit its slot still
takes a slot and a context with ``NO_FIT``, as in release 1.1.

Because both lanes hand on a record's open token a fixed ten cycles after
its first token was captured while their queues are empty, which holds at
the start of every window, the ring order of the records of one window is
the order in which the corrector presents their first samples, lane 0
first within a cycle.

16.10.8 Header
^^^^^^^^^^^^^^

The context keeps the fields of the open token. The header of every record
is that of the interface specification, with the fields in the next table
filled from the lane token. In a four-line bank they are zero, so the
header is byte for byte that of release 1.1.

.. table:: Header fields of 8- and 16-line records

   ====== ============ ===========================================================
   Byte   Field        Value
   ====== ============ ===========================================================
   4      ``line``     ``number``, 0 to 15
   5      ``mode``     [2] ``compound``, [3] ``diverging``, beside [0] and [1]
   6      direction    ``direction`` as given
   11     ``contrib``  ``contrib``
   12     ``status``   bit 9 ``INCOMPLETE`` from ``incomplete`` of the last token,
                       bit 8 as in release 1.1
   28     ``lines``    ``lines``
   ====== ============ ===========================================================

A record with ``stored`` clear takes its window's status once the window
control marks the window final, and its header waits for that, as records 0
to 3 do in release 1.1. A record with ``stored`` set keeps the status given
with its last token and does not wait. Every other rule of the header,
``samples`` and ``length`` included, is that of release 1.1.

16.10.9 Drops and events
^^^^^^^^^^^^^^^^^^^^^^^^

A line is dropped whole, without a slot, when no slot is free or the record
limit of its mode is reached. It is dropped with a header and ``DROPPED``
when its region overflows. Each drop is one line drop event. The two lanes
can each drop a line in one cycle, so the DMA counts drops in a pending
count and sends one ``o_line_drop_event`` pulse per cycle while any is
pending. A single drop is sent in the cycle after it, as in release 1.1, and
the second drop of a cycle one cycle later. A record drops at most once and
a window has at most 16 records, whose drops are sent long before the next
window's records open, so the pending count stays below 16 and fits five
bits, which an assertion checks. Records are published and write
responses taken one per cycle, so ``o_record_done`` and
``o_bus_error_event`` keep the timing of release 1.1.

16.10.10 Bandwidth and line FIFO accesses
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A line sample takes 3, 2, ``6 / D`` or ``4 / D`` bytes in RF24, RF16, IQ24
and IQ16. With ``L`` lines a period carries ``L`` such samples, every beat
of data is written once into the line FIFO and read once, and each record
adds two header beats that do not pass the FIFO. The write channel carries
16 bytes per cycle, 144 per period. The next table gives the data of a
16-line bank per period, its share of the write data channel, and the line
FIFO accesses per period and per channel and input sample of each build.
IQ at ``D = 1`` in a 16-line bank is a record error.

.. table:: Data and line FIFO accesses of a 16-line bank per period

   ============ ======= ======= ========= ============ ==================
   Format       ``D``   Bytes   Channel   FIFO         Per channel and
                                use       accesses     sample, 64 / 128
   ============ ======= ======= ========= ============ ==================
   RF24         none    48      33.3 %    6            0.094 / 0.047
   RF16         none    32      22.2 %    4            0.063 / 0.031
   IQ24         2       48      33.3 %    6            0.094 / 0.047
   IQ24         4       24      16.7 %    3            0.047 / 0.023
   IQ24         8       12      8.3 %     1.5          0.023 / 0.012
   IQ16         2       32      22.2 %    4            0.063 / 0.031
   IQ16         4       16      11.1 %    2            0.031 / 0.016
   IQ16         8       8       5.6 %     1            0.016 / 0.008
   ============ ======= ======= ========= ============ ==================

At 40 MSPS, 48 bytes per period are 1.92 GB/s. The headers add 32 beats per
window, 1/8 beat per period at ``W = 256``. A record of ``B`` data bytes
writes and reads ``ceil(B / 16)`` beats. The line FIFO accesses of each lane
go to its own two banks, and at most 6 of the 36 accesses that the four
banks can make per period are used.

16.10.11 Reset
^^^^^^^^^^^^^^

A reset clears both lanes as section 15.7 states, every DMA record and
context, the pending drop count, both lanes' write and carry registers
and every region. Every clock gate of the back end is open in reset, so
the reset reaches every gated register. No lane accepts a token while ``i_rst_n`` is low.

16.10.12 Interfaces
^^^^^^^^^^^^^^^^^^^

``gmb_iq_demod`` keeps the ports of section 15.9 with the changes in the
next table. ``o_out_number`` and the fields of ``lane_fields_t`` are valid
with ``o_out_open``.

.. table:: Changed ports of ``gmb_iq_demod``

   ========================= ===== =================== ==============================================
   Port                      Dir   Type                Meaning
   ========================= ===== =================== ==============================================
   ``NUM_RECORDS``           param int                 records of the lane, ``LANE_RECORDS`` in the
                                                       builds
   ``LANE_GATE``             param int                 1 puts the lane behind its lane clock
   ``i_line_number``         in    4                   line 0 to 15
   ``i_line_fields``         in    ``lane_fields_t``   fields of section 16.10.4
   ``o_out_number``          out   4                   line 0 to 15
   ``o_out_fields``          out   ``lane_fields_t``   as taken with the first token
   ========================= ===== =================== ==============================================

The ports of ``gmb_iq_events`` are listed in the next table.

.. table:: Ports of ``gmb_iq_events``

   ========================= ===== ====== ==============================================
   Port                      Dir   Width  Meaning
   ========================= ===== ====== ==============================================
   ``i_bank_hold[2]``        in    2, 2   bank hold of lanes 0 and 1
   ``i_ops_increment[2]``    in    4, 4   operation counts of lanes 0 and 1
   ``i_sat_increment[2]``    in    4, 4   saturation counts of lanes 0 and 1
   ``o_bank_hold``           out   2      to the registers
   ``o_ops_increment``       out   5      to the registers, 0 to 16
   ``o_sat_increment``       out   5      to the registers, 0 to 20
   ========================= ===== ====== ==============================================

``gmb_output_dma`` takes each of its released line inputs as an array of
two, element ``k`` for lane ``k``, with ``i_line_number`` four bits wide and
``i_line_fields`` (``lane_fields_t``) added. Its ring,
window status, AXI and event ports are unchanged.

16.10.13 Package names
^^^^^^^^^^^^^^^^^^^^^^

The block of the back-end lanes in ``gmb_pkg`` holds the names in the next
table. It closes the IQ demodulation section of the package.

.. table:: Package names of the back-end lanes

   ============================ ========= ==============================================
   Name                         Value     Meaning
   ============================ ========= ==============================================
   ``HEADER_LINE_WIDTH``        4         ``number`` field, equal to ``LINE_NUMBER_WIDTH``
   ``CONTRIB_COUNT_WIDTH``      4         ``contrib`` field
   ``LINES_FIELD_WIDTH``        5         ``lines`` field
   ``IQ_EVENT_OPS_WIDTH``       5         operation count of both lanes, 0 to 16
   ``IQ_EVENT_SAT_WIDTH``       5         saturation count of both lanes, 0 to 20
   ``DMA_CONTEXTS``             32        record contexts of the DMA
   ``FOUR_LINE_CONTEXTS``       8         record limit of a four-line bank
   ``CONTEXT_GROUP``            8         contexts per context clock
   ``DMA_REGIONS``              16        line FIFO regions, eight per lane
   ``LINE_FIFO_ROWS``           1,024     rows of the line FIFO
   ``LINE_FIFO_BANK_ROWS``      256       rows of one line FIFO bank
   ``LANE_FIFO_BASE``           512       first row of lane 1's regions
   ``lane_fields_t``            type      fields of section 16.10.4 but ``number``
   ============================ ========= ==============================================

The released ``iq_header_t`` gains ``lane_fields_t`` and its ``number``
widens to ``LINE_NUMBER_WIDTH``, so the record table of a lane and the
output of the DMA input keep one header type.
