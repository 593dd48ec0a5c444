.. ============================================================================
.. known_issues.rst  Open faults, missing features and unmet checks
.. ============================================================================

========================
Ganges-MLA Known Issues
========================

1 Open items
============

Every feature not yet built, every failing test, every missed target and
every weakness found by a test, a probe or by reasoning is listed below, one
line each with its reason. A release has all its features and no known data
corruption or hang.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 5 40 55

   * - ID
     - Issue
     - Reason or state
   * - K1
     - The power controller is not built. Every slice runs from sample 0, no
       clock is gated and no slice sleeps outside the aperture.
     - Built after the datapath. The cascade nodes and the offset generator
       already take a wake sample, which is 0.
   * - K2
     - Wake-up initialization of the delay recursion at a depth other than 0
       is not built.
     - Needed only with the power controller.
   * - K3
     - ``make formal`` fails. ``buffer_reads`` is proved unbounded but takes
       about 9 minutes, over the 5-minute budget, and ``cascade_sum`` and
       ``record_binding`` are undecided at their 300 s limit. Neither
       ``make formal`` nor ``make coverage`` runs in CI yet.
     - The two open proofs need smaller harnesses or invariants. Coverage
       was 98.8 % of lines and 98.4 % of branches over the unit tests of an
       earlier tree and has not been measured with the top-level tests.
   * - K4
     - 360 MHz is missed by synthesis. ``make synth`` of ``gmb_bf128``
       (1,394,711 cells) gives a worst slack of -60 ps and a total of
       -503 ps, in the offset generator's knot position accumulator
       (``next_depth_x_r``), with +69 ps estimated for the placed design.
       ``make synth SYNTH_TOP=gmb_bf64 SYNTH_LIST=rtl/gmb_bf64.f`` gave
       -41 ps in the read scheduler's base-word split (``e_base_r`` to
       ``f_quotient_r``) on the tree before the accumulator.
     - Two timing passes were made on the offset generator and the record
       check. The read scheduler computes bank and row by constant
       multiplies instead of the counters of the specification, and that
       stage needs a cut. ``make pnr`` and ``make equiv`` have run on one
       small unit only, and no netlist has been simulated from X.
   * - K6
     - The read scheduler's issue backlog holds four transfers. A cascade stop
       longer than that loses a transfer and only an assertion reports it.
     - Outside specified operation, which bounds stop to a few cycles.
   * - K7
     - Record validation rule V9 is conservative: it rejects some wide
       apertures at broadside (64 channels, ``PITCH`` 1,024, F-number 0.5,
       ``W`` 2,048) whose real delays stay within 248 samples.
     - The bound is taken over all depths to avoid a square root in the
       check.
   * - K8
     - A relative delay of -248 samples is reachable only with a
       16,384-sample window and line sines beyond 45 degrees, because V9's
       aperture-edge bound is tighter than its deep bound.
     - Found by the reference model's self-tests. The -248 case of the
       delay-bound test needs such a record.
   * - K9
     - The corrector's input queue can fill when a flushing window carries
       samples that no slice owns, which needs a wake sample above 0.
     - Not reachable without the power controller. An assertion guards it.
   * - K10
     - The SRAM access count of the reference model covers the sample buffer
       only, not the line store or the line FIFO.
     - The testbench counts every RAM wrapper, which is the measured figure.
   * - K11
     - Overlap mode is tested by the corrector's unit tests only. No
       top-level test runs an overlap frame.
     - Not written yet.
   * - K12
     - A window identifier is reused four windows later, so a header held
       back by memory for more than three further windows would take the
       status of the newer window.
     - Found by reasoning. Not tested.
   * - K13
     - A ring-geometry write is allowed while ``ENABLE`` is clear and the DMA
       is idle, which can still meet a window that is in the datapath and
       has not opened its first line.
     - Found by reasoning. The host must wait for the last window's records
       before it changes the ring.
   * - K14
     - Ring geometry outside the stated ranges (fewer than 2 slots, slot
       shift outside 12 to 16) is not supported and not checked.
     - The registers store such values as written.
   * - K15
     - Cover points C4, C5, C9 and C10 of the verification plan are not
       counted by the testbench, the 16-bit format runs in one top-level
       case, and the frame-table rules run at the top level for V2 and V10
       only.
     - The rules are covered one by one by the record-check unit test.
   * - K16
     - The concurrent SVA forms of the record-binding and summation
       properties are not run in any test, and no SVA has run in the
       four-state simulator.
     - Only the buffer property's SVA runs, in its unit test harness.
   * - K17
     - The delay generator's unit test runs slices other than 0 and 15 of
       the large build, and every slice of the small build, on 256-sample
       windows only.
     - Cut to keep the unit test near 90 s. The top-level tests run every
       slice over whole windows.
   * - K18
     - The OpenSTA ``report_power`` figure from one simulated transmit is
       not recorded.
     - It needs the layout run of the full design.

   * - K19
     - Mutants M013 and M015 of the record check are waived as equivalent by
       reasoning: each changes the reset value of a flag that is rewritten at
       every check start before it is read.
     - A sequential equivalence proof of the two was started and did not
       finish, so the reasoning stands in for it.
   * - K20
     - A CI run takes about 35 minutes, over the ten-minute aim: ``make
       test`` alone took 21 minutes, most of it in compiling and running the
       small and large top levels.
     - Measured by one run of ``.ci/run`` on a clean clone.
