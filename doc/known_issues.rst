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
     - The proofs hold at reduced sizes. ``buffer_reads`` and
       ``buffer_faults`` cover windows of up to 1,024 samples, and
       ``record_binding`` runs at a read lag of 8 and a deadline of 4
       periods with narrowed index, period and frame widths.
     - Each size and its reason is given in the formal unit document. At
       the design sizes both buffer jobs passed in runs of their own, but
       ``buffer_reads`` took 301 s of processor time, over the five-minute
       budget of a job.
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
       buffer only, not the line store or the line FIFO.
     - The testbench counts every RAM wrapper, which is the measured figure.
   * - K17
     - The delay generator's unit test runs slices other than 0 and 15 of
       the large build, and every slice of the small build, on 256-sample
       windows only.
     - Cut to keep the unit test short. The top-level tests run every slice
       over whole windows, and the depth-start test covers wake samples
       over the whole 16,384-sample range.
   * - K18
     - The ``report_power`` figures of the units (``make power``) take from
       the activity file only the ports of each unit and the pins of its
       clock-gate cells, 0.21 % to 2.22 % of the pins of the units measured
       on the sources of release 1.1 (7.1 % at most in release 1.0), so
       most of each figure is the timer's propagated estimate. The data pins of registers behind
       a stopped clock gate also keep an estimated activity, so the IQ
       demodulator's RF figure is an upper estimate. Unpacked-array ports
       such as ``i_z`` of the slice accumulator are not matched either.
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
       12 minutes.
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
       specification (section Wake schedule).
   * - K27
     - Layout covers the seventeen units of ``make pnr``, the slice among
       them, each alone, not either build whole, so the wires between units
       and slices are timed only by the placed estimate of synthesis (Timing
       at 360 MHz, section Builds). The reset from the block pin is likewise
       timed only by the estimate of ``make synth-reset`` (Timing at 360 MHz,
       section Reset).
     - The builds are far over 40,000 cells. Every unit of ``PNR_UNITS`` was
       laid out on these sources by ``make pnr``, in three calls (Layout of
       the Units, section Results). No DRC or LVS beyond the router's own
       check was run, because the kit has no sign-off deck and the memory
       macros have no GDS view.
   * - K31
     - ``gmb_power_ctrl`` and ``gmb_delay_gen`` are laid out for 128
       channels and ``gmb_ingress_front`` for eight streams, their default
       parameters, so the small build's activity covers only part of their
       ports. The fakeram Liberty models charge every clock edge of a macro,
       selected or not, so the memory figures do not show the deselection
       of idle SRAMs, and they make up most of the corrector's figure.
     - Limits of the power figures, found while taking them.
   * - K32
     - The part-by-part equivalence of the builds (``make equiv
       SYNTH_TOP=gmb_bf64``, 68 parts, and ``make equiv``, 108 parts)
       covers the syntheses of the parts, not the flat netlist of ``make
       synth``, and proves every ``gmb_sync_fifo`` only from two cycles of
       reset, not from any power-up state as the other parts are.
     - The whole build does not decide within the memory of this machine
       (Netlist Sign-off Runs, section Equivalence). The FIFO reads zero for
       a read pointer past its storage, and its check from any power-up
       state has not been tried since.
   * - K35
     - A slice that pauses its recording still records periods 0 to 241 of
       every window, although it never reads those words, and it records
       from ``R_k = w_k - 264`` although it issues nothing before
       ``f_k = w_k + 16``.
     - Found by reasoning. The wake samples are known only after the record
       deadline of period 240, so the stop cannot come earlier. Taking the
       lead from ``f_k`` would save 16 recording periods per paused slice.
       It is kept from the wake sample, which leaves a spare of 23 samples
       instead of 7 against any fault in the wake computation.
   * - K37
     - After a transfer is lost, every later channel sample of the slice is
       lost until the lost ones have left. Inside a window they leave at a
       net one per period (one per cycle against eight due per nine cycles),
       so a stop of ``S`` cycles in mid-window faults about ``8 S / 9``
       further periods of that slice, or the rest of the window.
     - Found by reasoning. The data of a faulted window is not specified.
       After the window's last slot the lost transfers leave at one per
       cycle, and whatever is left at the next window's publish is
       abandoned, so no slice carries them into the next window (K53 gives
       the condition for a clean next window).
   * - K46
     - Cover point C24 cannot be reached at the top level. At the wake the
       oldest word that the ring still holds starts at or after
       ``R_k = w_k - 264``, so every read that the check against the resume
       point faults is also faulted as overwritten, and the fault counter
       and line status cannot show which check fired.
     - Found by reasoning and by the model's self-test of the read margin.
       C24 is hit by the unit case ``resume_point`` of ``test_sample_buffer``.
   * - K47
     - ``test_resume_delay_bound`` reaches a relative delay of about -220
       samples at the first issued sample of the outer slices, not -248.
     - The test runs W = 4,096 to bound its run time. Closer figures need
       longer windows (see the verification plan, Tests), and -248 itself is
       not reachable at a first issued sample (K8).
   * - K53
     - A window whose samples were not due under a stop can still fault
       after a long stop. The chain carries the older window's remaining
       tokens at one per cycle ahead of the newer window's, and while a
       slice drains lost transfers its node takes them at one sample per
       eight cycles. The next window is clean when, after the abandonment,
       fewer older tokens are left than the 297 cycles from the publish to
       its pace, roughly when fewer than 600 lost transfers of a slice are
       left at the publish. A stop that ends at the last slot of a long
       window (the review's 8,122 cycles in a window of 1,024 samples) leaves
       about 3,600 tokens behind, so the next window faults.
     - Found by reasoning. ``test_power_stop_over_windows`` accepts a
       window after the stop only bit-exact or with ``WINDOW_FAULT`` on
       every record, and requires the last window to be bit-exact. In its
       run every window after the stop was bit-exact, so the faulted case is
       not exercised. The head must create every token for the corrector and
       the DMA, so only a faster drain of lost transfers (a whole sample per
       cycle) would shorten the lag, and it is not built.
   * - K54
     - The buffer proofs and the unbounded proof ``cascade_sum`` tie the
       abandonment low. Only the bounded job ``cascade_abandon`` leaves it
       free, within the rule of the specification, and only for 16 steps
       from reset (K68). The compute-clock bound of review finding L2 is
       checked in simulation only.
     - The simulation checkers (the bound sum-node checker and the
       assertions of the read scheduler, the node and the power controller)
       follow the abandonment in the top-level tests.
       ``test_power_short_stop`` checks the L2 bound for every woken slice
       after 18-cycle stops that end before the last slot, one of them with
       transfers still in the backlog there, and after one over the last
       handover.
   * - K68
     - The abandonment is proved by the bounded job ``cascade_abandon``, a
       run of 16 steps from reset, and not by an unbounded proof. The
       unbounded ``cascade_sum`` ties it low on both nodes. The bound holds
       the abandonment case up to a newer window's watched output (step
       10), but two full windows of four samples do not fit in it (a cover
       run did not reach them in 19 steps).
     - The harness of ``cascade_abandon`` binds to the ports of the cascade
       node only, so that it holds for any node with the same behaviour.
       Without helpers on the node's internal registers, k-induction of
       depth 8 failed in its induction step. An unbounded run with ABC's
       property-directed reachability, on the node before its queue entries
       carried their own ownership, proved three of the ten assertions and
       was stopped after 60 minutes with seven undecided. Each further step
       of the bounded run costs about twice the processor time of the one
       before (16 steps took 39 s in ``make formal``).
   * - K69
     - The progress checker of abandoned windows in simulation
       (``gmb_fv_abandon_progress.sv``) follows a window only at the node
       of the slice that abandoned it. A token of that window that waits at
       another node is seen only by the cycle watchdog of the case, and the
       checker acts only in top-level cases in which a window is abandoned.
     - Another node may still own tokens of the window, so the abandonment
       alone gives no bound there.
   * - K66
     - The processor-time budget of a proof job (five minutes) is checked by
       no run. Each job stops only at its wall-clock limit of 600 s, and
       ``buffer_reads`` took 268 s of wall clock for 103 s of processor time
       in a whole ``make formal`` at a load average of about 22.
     - The limit of SymbiYosys is a wall-clock timeout. It was raised from
       300 s to 600 s so that the load of the tests beside the proofs in CI
       cannot end a proof that needs less than half its budget. The
       processor time of each job is given in the formal unit document.
   * - K60
     - The readies and valids that the reset gates have no register
       between ``i_rst_n`` and their port. ``o_afe_tready``,
       ``o_axi_bready`` and ``o_axi_rready`` are ``i_rst_n`` itself, and the
       register port's readies and valids, ``o_axi_arvalid`` and ``o_irq``
       pass it through one gate, so the rule that every port is registered
       at both ends does not hold for these paths. ``make synth`` leaves the
       reset untimed. ``make synth-reset`` times these paths from the block
       pin through the buffer tree of its estimate, with 825.3 ps in
       ``gmb_bf64`` and 782.6 ps in ``gmb_bf128`` at the slow corner, and
       with no negative hold slack at the fast corner.
     - The interface requires every ready to be low while ``i_rst_n`` is
       low and high in the first cycle after it, which a register cannot
       give. The gates sit in ``gmb_ingress_front``, ``gmb_output_dma``,
       ``gmb_sequencer`` and ``gmb_regs``, which ``make pnr`` laid out
       alone on these sources. Their layout times the reset from placement
       on, so these paths had the 40 % of the period left by the port
       budgets, and all four units met setup and hold at both corners
       (Layout of the Units, section Results).
       Neither build was laid out whole (K27), so the paths from the
       block's reset pin to its ports are timed only by that estimate, not
       after layout.
   * - K62
     - The event timing of the interface (section Event timing) is checked
       at the top level on the small build only, with one read per event
       (``test_event_timing``). Its write responses come at most one per
       eight cycles, so a producer index that passes several complete slots
       in consecutive cycles, and ``RECORD_DONE`` at an ``IRQ_MOD_COUNT``
       above 1, are not checked for their cycle.
     - The register port takes one read in three cycles, and the responses
       are spaced so that the reads placed around one response never meet
       those of the next. The cycles of the write-response sources follow
       the path through the output DMA and the registers, which the output
       unit document does not give cycle by cycle.
   * - K63
     - A register host that is not reset with the block and completes a
       write whose address or data was taken before the reset pairs that
       half with the next write, which then goes to the wrong address or
       carries the wrong data.
     - The block discards a held half at reset and cannot tell it from a
       new write. The interface requires the host to be reset with the
       block.
   * - K70
     - ``make power`` has figures of both transmits for six units only, and
       the other units keep release 1.0's RF figures. Only ``gmb_bf64`` has
       been run as a netlist with an IQ transmit.
     - ``make power`` was not run after the units were laid out on these
       sources. The netlist run of the large build was not tried.
   * - K72
     - The DMA keeps one carry beat at a time. It relies on the IQ
       demodulator handing the tail outputs of a record on in consecutive
       cycles, so a stream that put a beat-completing token of another
       record between the tail outputs of an IQ24 record ending past a beat
       could lose a carry beat.
     - The demodulator emits a record's tail outputs in consecutive cycles
       by design. The assertion ``a_carry_register_free`` checks the rule
       in simulation only.
   * - K73
     - The operand-register rule of the IQ demodulator is asserted for the
       mixer's four stages and the filter's coefficient and partial-product
       stages only (``a_phase_held``, ``a_lookup_held``, ``a_parts_held``,
       ``a_mixed_held``, ``a_coeff_held``). Filter stages 1 to 3 and 6 to 8
       carry no such assertion.
     - These are the multiplier operand registers, whose toggling costs the
       most. Each assertion failed on a planted copy that cleared its
       register in a cycle without a token of its stage.
   * - K74
     - The proof ``iq_sum`` is an unbounded proof by k-induction (depth 2),
       but only at its reduced size: two records, ``D`` of 1 or 2 and ``W``
       of ``4 D`` or ``5 D``. The mixer, the coefficient fetch, the term
       multipliers and the output queue are outside the proof, only one
       sample per run has a nonzero term, and no record is dropped. Five of
       its helper assertions tie the harness to the checker and exist only
       in the proof.
     - The terms of stage 6 are cut points whose values the harness
       assumes. The simulation checker ``gmb_fv_bind_iq`` carries the other
       helpers and recomputes every slot and output from the model terms in
       every simulation of the unit.
   * - K75
     - In IQ24 at ``D = 1`` and ``W = 10,912``, a no-overlap window that
       flushes two stored lines (six records) makes 0.3190 SRAM accesses per
       channel and input sample, over the target of 0.3 (``make test``,
       ``test_iq_sram_six_records``).
     - The target is stated for four lines. With four records
       ``test_iq_sram_accesses`` measures 0.2556 at ``W = 1,024``, 0.2923 at
       10,912 and 0.2939 at 16,384. The flushed lines add their line-store
       reads and their IQ24 bytes, which double the line FIFO traffic. The
       case is listed as an expected failure. No design change was tried.
   * - K76
     - ``TAG_ERROR`` in the status of an IQ record is not tested at the top
       level.
     - A tag mismatch is an assertion failure of the cascade, which stops
       the simulation, so no top-level stimulus reaches it. Q saturating
       alone is tested by ``test_iq_saturation_q`` and I by
       ``test_iq_saturation``.
   * - K83
     - 8- and 16-line acquisition and compounding do not run end to end. The
       registers, the sequencer and wide record check, the offset generator
       (8 and 16 lines, transmit term, three root engines), the power
       controller's group enables, the buffer's group windows, the slice
       accumulator's and cascade's group tokens, the corrector with two
       lanes and the compounding store, both IQ lanes and the two-lane DMA
       are built and pass their unit tests. The slice still holds four line
       engines without the group clock gates, the delay generator still
       hands the read scheduler four lines without the fill flag or the
       minimum aperture depth of sample 8, and the top level ties the slices
       to four lines. Every case of ``test_top_multiline.py``,
       ``test_top_compound.py`` and ``test_top_multiline_large.py``
       therefore fails.
     - The cases are listed as expected failures until the slice and the delay
       generator take 16 lines. Their expected records, counters and figures
       were run in the model alone. In an 8- or 16-line bank the head makes
       the group tokens of the bank while the slices hand over one per
       sample, so such a window stops at the cascade's tag assertion.
   * - K84
     - The negative relative-delay bound of -248 samples is not reached by
       the 8- and 16-line cases. At 2,048 samples neither the steepest
       record nor a diverging record at the transmit-term floor of V19
       reaches it, and ``test_multiline_delay_bounds`` logs the values
       reached.
     - As in K8, the bound is reached only by deep windows. The diverging
       transmit term grows towards ``a_l - |V|`` only where the depth is
       large against ``|V|``, which is at least 1,024 sample depths.
   * - K85
     - The Interface Specification defines the last output of a window by
       its records, and a compounding member that stores its lines writes
       none. ``test_compound_back_to_back`` triggers after such a member in
       the cycle in which its window stops recording.
     - That is the earliest accepted trigger, so it is at least as close as
       64 cycles after a last output would be. The rule should state the
       case.
   * - K90
     - Rule D4 admits narrow diverging line spans, line sines within about 0.15 of
       the transmit axis at F-number 4 (about 9 degrees either side) and
       0.038 at F-number 2. Virtual sources nearer than 2,048 sample depths
       are rejected, and used diverging zones cannot take knot spacings of
       32 or more.
     - The rules keep the 1/32-sample target with the shared knots of eight
       channels. A knot per channel at its aperture entry, which would widen
       the span, was not taken, because it breaks the shared knot depths and
       the root budget of a knot.
   * - K91
     - On the large build the four-line chain holds the handover of slice ``k`` for
       ``max(0, k - 12)`` cycles, so the compute clocks of slices 10 to 15
       stop 1 to 3 cycles earlier than in release 1.1. No test counts those
       edges.
     - Follows from one group token per sample. The power tests of both
       builds pass, and the README gives their figures on these sources.
   * - K92
     - The slack of a build moves by up to about 200 ps between draws of
       the netlist. A copy of earlier sources without the line store's
       per-part address selects gave -222.0 ps in the small build, on the
       wide check's serial multiplier (``make synth SYNTH_TOP=gmb_bf64
       SYNTH_LIST=rtl/gmb_bf64.f``), where those sources gave 129.6 ps, and
       the large build went from 65.0 ps to -11.4 ps on the line unit's
       partial product after changes in other units (K104). Four files pass the split
       guide of about 600 lines of logic: ``gmb_corrector``,
       ``gmb_group_windows``, ``gmb_offset_gen`` and
       ``gmb_record_check_wide``.
     - Found while cutting the line unit's product. Synthesis builds each
       sum as small as its own placed estimate allows, and the ideal-clock
       slack counts unbuffered fan-out, so a path with a wide fan-out can
       fall under 50 ps after an unrelated change. The small build meets
       the clock with more than 50 ps and the large build with 46.2 ps
       (K104, Timing at 360 MHz, section Builds).
   * - K93
     - Four-line power is not measured again. In a four-line transmit the registers
       of DMA regions 6 to 15, lane 0's record entries 6 and 7 and the DMA
       allocator take free-clock edges while they hold, the issue walks of
       root engines 2 and 3 and the transmit-term and cosine stores of a
       16-line build run on the compute clock, and the corrector's input
       FIFO is wider. The compounding store grows from 10 to 40 macros. The
       depth floor moves the wake of the centre slices of a four-line bank
       from sample 0 to 16, which shortens their compute clock. The
       corrector's power figures were measured on the sources of release
       1.1, with the line store inside ``gmb_corrector``, and
       ``gmb_artifact_corrector`` of ``POWER_UNITS`` has no figure of its
       own.
     - ``make activity`` and ``make power`` were not run. The gated clocks of lane
       1, line groups 1 to 3 and root engines 2 and 3 are checked to take no
       edge in a four-line transmit only by unit tests (``test_iq_lanes``,
       ``test_output_dma_lanes``, ``test_power_ctrl``).
   * - K94
     - The group windows of 8- and 16-line banks depart from the clocking of
       section 16.8.1 (see K87), and line mode 3 is taken as two groups by
       the buffer. The cascade proofs hold for one group only. The stop
       bounds and queue use of 16.8.4 at ``G`` of 2 and 4 are derived, not
       measured.
     - Unit tests cover ``G`` of 2 and 4 (``test_group_windows``,
       ``test_cascade_corrector``). The proof harnesses were not widened. The chain pace at the corrector takes the line mode of the newest window, so after a change of line mode the tail of the older window is paced at the newer window's rate.
   * - K95
     - Untested cases of the new units: in the corrector the loss-count and window-
       done timing, the upper-port bank choice across two banks, a dropped
       16-line IQ group, a stop from the input FIFO, a reset during the drop
       sequence and a window fault inside a group; in the wide-bank DMA bus
       errors, ``NO_FIT``, ring wrap with two allocations in one cycle,
       reset mid-window and dropped-partial tokens; in the registers a host
       table read that meets corrector reads of both tables in one cycle.
     - Named by the design work of each unit. The unit tests cover the normal
       operation of each mode.
   * - K96
     - ``test_sequencer_wide`` keeps its diverging records valid. With records that
       the final source limit of rule V18 rejects (a source nearer than
       2,048 sample depths), the harness met the sequencer assertion
       ``a_release_bound``.
     - Seen once when the limits changed, not analysed. The assertion fires when a
       slot is released that is not bound and armed, which the harness may
       do for a skipped window.
   * - K97
     - No mutant rows are drawn over the new logic yet. Rows M004, M006, M008,
       M011, M024, M025, M053 and M054 left the table because their lines
       are gone, and with M053 its waiver.
     - The draw over the changed units is part of the closure of the feature.
   * - K99
     - The time of ``.ci/run`` on 2 cores was not measured and may pass the
       120-minute limit there. On 8 cores, shared for about half the run
       with another run of two threads, the whole run took 3,060 s, above
       the half hour that CI aims at (Ganges-MLA Verification Plan, section
       CI step times). ``make test`` takes 1,984 s of it, and 41 of its
       cases are the expected failures of multi-line acquisition, each of
       which runs to its first failing check or to the watchdog.
     - The expected failures stay in the run, as every failing test does. Their
       time falls once the slice and delay generator take 16 lines and they
       pass.
   * - K102
     - A reset of exactly one clock edge, released after that edge, trips
       assertions on the four-state simulator at that edge: 195 in
       ``test_top`` case ``stream_late_4`` started from X, among them
       ``a_controls_known`` of the bank RAMs, FIFO count checks and
       ``a_engines_in_lockstep`` of the slices, and in copies of
       ``test_top_resume`` case ``resume_reset`` also ``a_delay_in_time``,
       ``a_engine_hold``, the skid slice's ``a_output_held`` and
       ``a_fixed_latency`` of the IQ demodulator. The hold properties of
       the slice's interfaces now take the sampled reset (finding H1), and
       of the properties named here ``a_fixed_latency`` still fails in the
       copy of ``resume_reset``. By reasoning, the cascade node's
       ``a_chain_hold`` and the offset generator's ``a_stop_holds`` can fail
       in the same way.
     - The design is right: no failure follows the reset edge and the
       data after it are exact. The properties sample values of the reset
       cycle in an attempt that ``disable iff`` no longer disables once the
       reset has risen (Ganges-MLA Design Review, section Review of the
       reset of internal handshakes, finding H2). They must be disabled in
       the cycle after a reset edge. No test of the suite holds the reset
       for one edge on the four-state simulator.
   * - K103
     - The minimum delays of a port do not add up across a border between
       units laid out apart, except on the ports of the border budgets. A
       driver is held only to a minimum output delay of -20 ps, so its
       output may change 20 ps after the edge, while the receiver's hold
       repair assumes the 150 ps of the minimum input delay.
     - Joined, a registered output reaches its receiver no earlier than
       the driver's clock insertion and clock-to-output delay at the fast
       corner, which the constraints take as about 150 ps. A unit with a
       shallower tree can leave the receiver short of hold by the
       difference. The ports of the border budgets hold their value for
       150 ps (Layout of the Units, section Constraints). No joined layout
       times hold at the other borders.
   * - K104
     - The large build has 46.2 ps of setup slack with ideal clocks in
       ``make synth``, less than the 50 ps that each build is held to
       (Timing at 360 MHz, section Design). Its worst path is the
       partial product stage of the wide check's line unit, from
       ``digits_low_r[3]`` to ``partial_low_r[32]``.
     - The digit selects were taken out of that stage, but the path gained
       only 57.6 ps, because synthesis spent most of the time saved on a
       smaller adder (Timing at 360 MHz, section Line unit in the large
       build). A second copy of each digit register, to halve its fan-out,
       was synthesized in the wide check alone and not in a build.
   * - K88
     - The slice drives the buffer's group clocks with zero and its fill
       flag low.
     - The slice builds four lines and its delay generator has no fill
       output yet, so the four-line buffer takes neither. The line mode is
       connected.
   * - K87
     - The group windows of 8- and 16-line banks depart from the clocking
       of the engine groups. The windows and step registers of group 0 in
       these banks are kept apart from the four-line windows and run on the
       clock of group 1, not only its next words. The request and issue
       registers of lines 4 to 15 in ``gmb_read_issue`` run on the compute
       clock. A tracking window that meets a request with neither a weight
       nor the fill flag is left unchanged instead of following its delays.
     - The clock split of the engine groups was not built into the read
       side, which costs a second set of group-0 windows. A request of that
       kind does not occur, because the fill flag stays set once it rises.
       The stage depths follow the four-line scheduler, and no target of
       the tree synthesizes an 8- or 16-line buffer. The ``buffer_reads`` and
       ``buffer_faults`` proofs cover the four-line bank alone, and an
       8-line build has been linted but not simulated.
