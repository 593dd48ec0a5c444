.. ============================================================================
.. verification_plan.rst  Tests, cover points and sign-off checks
.. ============================================================================

============================
Ganges-MLA Verification Plan
============================

1 Approach
==========

The block has one transaction-level reference model (``dv/model``), written
in Python from the interface and design specifications. It produces the
fixed-point output bit for bit, a double-precision output with exact delays
and band-limited interpolation, the exact delay of every channel-line sample
and the count of issued operations. The top-level testbench (``dv/tb``) runs
cocotb on Verilator with assertions on and a random initial state. It drives
the AFE streams through a transport model, the register port and a memory
model with cocotbext-axi, and compares every line record of the ring with
the model. Only the hardest units have testbenches of their own: the delay
recursion, the sample buffer with its read scheduler, the square-root and
offset generator, the registers and the output DMA. Expected values come
from the model or from an independent Python implementation, never from the
design.

2 Targets
=========

Each target of the requirements is measured by a test, as listed below.

.. table:: Targets and the tests that measure them

   ======================================================= ===============================
   Target                                                  Measured by
   ======================================================= ===============================
   No dropped or repeated sample, windows 256 to 16,384     ``test_back_to_back``
   Output bit-exact to the fixed-point model                every top-level test
   Error-to-signal at most -45 dB against the double model  ``test_one_transmit``, ``test_large_build``
   Every applied delay within 1/32 sample                   ``test_one_transmit``
   At most 0.3 SRAM accesses per channel and input sample   ``test_sram_accesses``, ``test_power_figures``, ``test_power_large``
   Issued operations equal the model's count                ``test_one_transmit``
   ======================================================= ===============================

3 Tests
=======

The top-level tests run on the small build with windows of 512 to 2,048
samples unless stated. The large build runs one full-width transmit in every
CI run.

.. table:: Top-level tests

   ============================ ===================================================================
   Test                         Checks
   ============================ ===================================================================
   ``test_one_transmit``        one transmit bit-exact, error-to-signal, delays, issued count
   ``test_back_to_back``        triggers 64 cycles after the last output, windows 256 and 16,384
   ``test_long_window``         deepest samples of a 16,384-sample window through the gain table
   ``test_trigger_cases``       trigger with the tail in the cascade, overrun, held frame start
   ``test_reset``               reset in mid-traffic, then an access on every port in the first cycle
   ``test_sram_accesses``       SRAM accesses per channel and input sample
   ``test_delay_bounds``        channels at the relative-delay bounds, no window fault
   ``test_bus_errors``          ``SLVERR`` on a data burst and on a header, ring still advancing
   ``test_last_window``         the last window of a frame ends with every header written
   ``test_mask_commit``         dead mask changed in the shadow bank mid-frame, applied at frame start
   ``test_missing_beat``        missing and extra AFE beats mid-window, counters and line status
   ``test_fifo_overflow``       DMA stall past the line FIFO, whole lines dropped and flagged
   ``test_stream_skew``         one stream one and four cycles late, bit-exact with no error
   ``test_producer_order``      producer index never passes a record still being written
   ``test_ring_full``           lines that find no free slot are dropped whole and counted
   ``test_record_errors``       late, rejected and failed records skip their transmits
   ``test_spread_limit``        four-line spread at 13 samples accepted, beyond it rejected
   ``test_large_build``         one full-width transmit on ``gmb_bf128``
   ============================ ===================================================================

The unit tests are ``test_sample_buffer``, ``test_delay_recursion``,
``test_offsets``, ``test_line_engine``, ``test_cascade_corrector``,
``test_corrector_overlap``, ``test_output_dma``, ``test_regs``,
``test_record_check``, ``test_sequencer``, ``test_window_ctrl`` and
``test_common``, all under ``dv/unit``.

The power tests in the next table attach a monitor to both clock gates of
every slice, sample their enables in every cycle and compare them with the
model's wake schedule. The recording clock must run from the cycle after the
accepted trigger to slot 1 of period ``W + 272``, in which the first beat
after recording is presented. The compute clock of a slice must start at the
tick of period ``w_k + 242`` and stop in the cycle of the handover of sample
``W - 1`` to its cascade node, which must not come before slot 7 of period
``W + 271``. A slice that never wakes must not enable it. Each slice's bank
reads (slots 0 to 7) and writes (slot 8) must equal the model's, no bank may
be enabled in a slot whose clock is off, and the slice's handover outputs
must hold while its compute clock is off. From the second cycle of a reset
the power controller's enables must be low and every gated clock must
pulse. Every power test is also bit-exact with the model and checks the
issued-operation count.

.. table:: Power tests

   ============================ ===================================================================
   Test                         Checks
   ============================ ===================================================================
   ``test_power_wake``          outer slices woken hundreds of samples into the window
   ``test_power_dead_slice``    no compute clock for a slice with every channel dead or in a rejected window
   ``test_power_drain``         trigger in the first accepted cycle after a gated window, two F-numbers
   ``test_power_reset``         reset with slices gated, register access and trigger in the first cycle
   ``test_power_figures``       shares of slice-cycles with each clock on, SRAM accesses with gating
   ``test_power_large``         one gated transmit on ``gmb_bf128``, with its figures
   ============================ ===================================================================

4 Cover points
==============

The cover points below are the events that the tests must reach. The
testbench does not count C4, C5, C9 and C10 yet, as the known-issues list
records.

.. table:: Cover points

   ===== ================================================================
   Point Event
   ===== ================================================================
   C1    missing beat on each stream while recording
   C2    extra beat discarded while recording
   C3    stream skew of -4 and +4 cycles
   C4    window advance, window fill and a zero-weight channel sample
   C5    every window shape and every filter phase issued
   C6    line FIFO region overflow, and no free ring slot
   C7    data-write error and header-write error
   C8    write to a locked shadow bank
   C9    ``COMMIT`` in the cycle of an accepted frame-start trigger
   C10   W1C in the cycle its cause sets, counter clear in the cycle it counts
   C11   trigger overrun, held frame start, trigger in the cycle recording ends
   C12   record rejected by each rule V1 to V11, record late, record read error
   C13   reset in mid-window
   C14   16-bit and 24-bit formats
   C15   slice woken mid-window (wake sample above 0)
   C16   slice never woken by the dead mask, by ``f_k`` at or past ``W`` and in a skipped window
   C17   compute clock of a draining window on across the next accepted trigger
   C18   gated clocks running in reset
   ===== ================================================================

5 Sign-off checks
=================

CI runs ``make lint``, ``make test``, ``make elab`` and the mutant rows of the
units whose own tests pass, which are all 30 rows of the table. A row passes
when its test fails on the mutated copy, when its equivalence job under
``dv/mutants/equivalence`` proves the copy equal to the design, or when it is
one of at most two rows waived in ``dv/mutants/waivers.tsv`` with a reason. Line and
branch coverage and the formal proofs join CI once they pass. Synthesis,
layout and equivalence (``make synth``, ``make pnr``) run outside CI.
