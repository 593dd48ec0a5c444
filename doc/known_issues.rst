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
   * - K3
     - The proofs hold at reduced sizes. ``buffer_reads`` covers windows of
       up to 1,024 samples, and ``record_binding`` runs at a read lag of 8
       and a deadline of 4 periods with narrowed fields.
     - Each size and its reason is given in the formal unit document. The
       buffer proof also passes at the design sizes but takes 327 s of
       processor time, over the five-minute budget of a job.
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
   * - K10
     - The SRAM access count of the fixed-point model covers the sample
       buffer only, not the line store or the line FIFO, and counts the
       buffer writes of a whole window in every slice, also in a slice that
       never wakes and stops recording at period 242. The power part of the
       model counts those writes per slice.
     - The testbench counts every RAM wrapper, which is the measured figure.
   * - K15
     - At the ports the C10 sweep of the register races cannot tell the
       same-cycle outcome from a design whose event comes a cycle later and
       whose clear wins.
     - That rule is checked by the register unit test ``test_regs`` only.
   * - K17
     - The delay generator's unit test runs slices other than 0 and 15 of
       the large build, and every slice of the small build, on 256-sample
       windows only.
     - Cut to keep the unit test short. The top-level tests run every slice
       over whole windows, and the depth-start test covers wake samples
       over the whole 16,384-sample range.
   * - K18
     - The ``report_power`` figures of the units (``make power``) match only
       the ports of each unit to the activity file, 0.21 % to 7.1 % of the
       pins, so most of each figure is the timer's propagated estimate.
       Unpacked-array ports such as ``i_z`` of the slice accumulator are not
       matched either.
     - The routed netlists keep no internal RTL net names. The figures are
       given as estimates, not targets.
   * - K21
     - Mutant M035 of the power controller (the load condition of the wake
       index inverted) is waived by reasoning, not proved equivalent.
     - The index is compared only while a wake is pending, which holds only
       while a window records, so the mutant is equivalent under the block's
       own time base. The controller alone takes that time base as a free
       input, so no proof of it alone can hold, and a job with the window
       control and the ingress front as its environment had no answer after
       12 minutes. It is the one waiver of the mutant table.
   * - K22
     - A transfer lost to a full issue backlog leaves the slice accumulator
       one channel short. If it is channel 7 of the last sample, the last
       handover never comes and the slice's compute clock stays on.
     - Found by reasoning. Outside specified operation, because the head
       pacing keeps the backlog from filling. An overflow is counted as a
       window fault.
   * - K23
     - The stress cases hold no stop on the chain on purpose, so the margin
       of ``19 - k`` cycles before a hold at the corrector stops the line
       engines of slice ``k`` is derived, not measured. The large build's
       overlap case wakes no slice above 9, and the handover of its slice 10
       is not measured because that slice is the dead one.
     - The stress cases measure every node of both builds at the worst
       specified traffic: no stop on the chain or at the line engines, and a
       handover hold of ``k - 9`` cycles at slices 11 to 15 of the large
       build, as the design specification gives.
   * - K25
     - The power tests check gated slices for RAM enables and for changes of
       the slice's outputs to its cascade node, not every register of the
       slice.
     - Found while writing the power tests. The stop of the compute clock
       after the last handover is checked against the bound of the design
       specification (section 12.2).
   * - K27
     - Layout covers sixteen units alone and the slice whole, not either
       build. The layout of ``gmb_bf64`` whole was stopped in global
       placement after 23 minutes, when the shared machine ran short of
       memory (``make pnr SYNTH_TOP=gmb_bf64 NPROC=3``). Six units
       (``gmb_power_ctrl``, ``gmb_window_ctrl``, ``gmb_line_store``,
       ``gmb_sequencer``, ``gmb_record_check``, ``gmb_line_engine``) and
       the sample buffer were not laid out again on the current sources,
       and the six were not timed with every arc of the fast ``XNOR2x2`` and
       ``XOR2x2`` cells (``make pnr-fast-hold``). ``make pnr`` has not run
       all seventeen units in one call.
     - The delay generator and the slice are laid out with their parts kept
       and proved part by part (``make pnr SYNTH_TOP=gmb_delay_gen``,
       ``make pnr-equiv SYNTH_TOP=gmb_slice``), bits that no reader across
       a kept border uses held at 0 on both sides. The six units ended at
       6.25 ps or more of fast-corner hold, above the 6.2 ps by which the
       skipped arc can be faster. No DRC or LVS beyond the router's own
       check was run, because the kit has no sign-off deck and the memory
       macros have no GDS view.
   * - K32
     - The part-by-part equivalence of the builds (``make equiv
       SYNTH_TOP=gmb_bf64``, 65 parts, and ``make equiv
       SYNTH_TOP=gmb_bf128``, 105 parts, each in one run on the current
       tree) proves every ``gmb_sync_fifo`` only from two cycles of reset,
       not from any power-up state as the other parts are. It covers the
       syntheses of the parts, not the flat netlist of ``make synth``.
     - The delay generator's output queue has 24 entries, and a read pointer
       that powers up past them reads outside the storage, where the RTL
       gives x. Its check from any power-up state ended with no answer. Both
       builds pass, the glue (wiring, slice clock gates and their enables,
       and the top's sum of the issue counts) included.
   * - K29
     - The specification gives no bound on the time from a record's last
       read beat to its armed slot, so the memory latency that a system must
       meet for a demand fetch is not stated. At the top level of the small
       build a record whose last beat came 505 cycles before the deadline
       tick was armed and one at 504 was late (``test_review_cases``).
     - A check takes 218 to 534 cycles (unit document of the control units),
       and a demand record can wait behind the checks of other slots. The
       test bounds the armed side by its own 1,024 cycles.
   * - K30
     - No test drives a trigger that arrives while a window records and
       ``ENABLE`` is clear, which the interface specification ignores without
       counting it.
     - Found while writing the top-level cases.
   * - K31
     - ``gmb_power_ctrl`` and ``gmb_delay_gen`` are laid out for 128
       channels and ``gmb_ingress_front`` for eight streams, their default
       parameters, so the small build's activity covers only part of their
       ports. The fakeram Liberty models charge every clock edge of a macro,
       selected or not, so the memory figures do not show the deselection
       of idle SRAMs, and they make up most of the corrector's figure.
     - Limits of the power figures, found while taking them.
   * - K33
     - The output DMA's input stage reads its packers' emit with a record
       index that has no reset, so a four-state simulation from X shows the
       line FIFO's write controls unknown after reset (design review T2).
     - The read has no effect in hardware. Qualifying it by the stage valid
       moved the offset interpolator path of ``gmb_bf64`` (``i1_fraction_r``
       to ``i2_low_r``, slice 4) to -16.6 ps in ``make synth
       SYNTH_TOP=gmb_bf64``, so the measured form is kept until that path
       has margin.
