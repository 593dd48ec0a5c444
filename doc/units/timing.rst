.. ============================================================================
.. timing.rst  Synthesis timing of the units at 360 MHz
.. ============================================================================

=====================
Timing at 360 MHz
=====================

1 Design
========

Every unit is synthesized alone, and the small build as a whole, at the slow
corner of the ASAP7 libraries against ``syn/constraints.sdc``. The clock
period is 2,778 ps with 50 ps of uncertainty, and every port gets 30 % of
the period outside the block. The target is the single 360 MHz core clock
of the requirements, so every setup slack must be zero or positive.

A unit alone sees that port budget on its own ports. This is pessimistic
where an input comes from a register of a neighbouring unit, as the slot
counter, the trigger index and the ring geometry do. Such a path is marked
as a port path below and is judged again inside the small build, where it
runs from register to register.

The slack in the tables is the one that synthesis reports with ideal clocks
and wire loads taken from fan-out, before any buffering or resizing. Beside
it is the slack that synthesis estimates for the placed design, with wires,
clock tree and port buffers. The two differ in both directions, and neither
replaces the layout run.

2 Commands
==========

The figures of this document were measured by the synth target, one unit at
a time, with a file list that names every source under ``rtl/`` except the
macro models. The list of the small build holds the same sources, so each
run is repeated by

.. code-block:: sh

   make synth SYNTH_TOP=gmb_delay_gen SYNTH_LIST=rtl/gmb_bf64.f

with the unit in ``SYNTH_TOP``. The report of each run is
``build/synth/<unit>/synth.log``. The figures hold for the sources they were
measured on and must be measured again after a change to the unit.

3 Results
=========

3.1 Units
---------

The table below gives, for each unit synthesized alone by ``make synth``,
its size, its worst setup slack, its total negative slack and the slack
estimated for the placed design. Slacks are in ps.

.. table:: Units alone at 2,778 ps

   ====================== ========= ========= ========= ========== ==========================================================
   Unit                   Cells     Worst     Total     Placed     Worst path
                                    slack     negative  estimate
   ====================== ========= ========= ========= ========== ==========================================================
   ``gmb_ingress_front``     12,840     1,207         0      1,137 port ``i_afe_tvalid`` to the arrival counter
   ``gmb_sample_buffer``     19,737        33         0        166 ``e_base_r`` to ``f_quotient_r`` (read scheduler)
   ``gmb_delay_gen``         39,234        42         0         32 ``i1_fraction_r`` to ``i2_low_r`` (offset generator)
   ``gmb_line_engine``        4,277        53         0        193 port ``i_phase`` to ``select_coeff_r``
   ``gmb_slice_acc``          1,245       299         0        401 port ``i_channel`` to the partial queue
   ``gmb_slice``             78,569      -125      -387         56 ``y1_sine_r`` to ``y2_product_low_r`` (offset generator)
   ``gmb_offset_gen``        24,209        33         0         65 ``i1_fraction_r`` to ``i2_low_r``
   ``gmb_sqrt_engine``        5,009       854         0        906 stage 22 to the remainder of stage 23
   ``gmb_cascade_node``       1,577       110         0         95 input queue ``read_ptr_r`` to ``o_chain_value``
   ``gmb_corrector``          9,734       138         0        189 ``s3_x_low_r`` to ``s4_low_r``
   ``gmb_output_dma``        19,829      -180    -4,383         37 port ``i_ring_slot_shift`` to ``ctx_page_r``
   ``gmb_regs``              17,458       109         0         17 port ``i_extra_count`` to ``counter_r``
   ``gmb_window_ctrl``        4,532       802         0        691 port ``i_tick`` to port ``o_deadline``
   ``gmb_sequencer``         12,812      -208      -770          8 port ``i_tx_index`` to ``drop_r``
   ``gmb_record_check``       6,940       684         0        667 ``mul_cin_r`` to ``mul_result_r``
   ====================== ========= ========= ========= ========== ==========================================================

3.2 Builds
----------

The table below gives the two builds under ``make synth`` with
``SYNTH_TOP=gmb_bf64`` and ``SYNTH_TOP=gmb_bf128``.

.. table:: Builds at 2,778 ps

   ============= ========= ========= ========= ========== ====================================================
   Build         Cells     Worst     Total     Placed     Result
                           slack     negative  estimate
   ============= ========= ========= ========= ========== ====================================================
   ``gmb_bf64``    719,726       -41      -358          8 worst path in the read scheduler of slice 6
   ``gmb_bf128``   none      none      none      none     stopped, see section 5
   ============= ========= ========= ========= ========== ====================================================

The report of ``gmb_bf64`` lists its five worst endpoints. All five are in
the read scheduler of the sample buffer, from ``e_base_r`` to
``f_quotient_r`` in slices 0, 2, 5, 6 and 7, at -41 ps to -34 ps. The
total negative slack of -358 ps holds further endpoints that the report
does not name, so the slack of the offset generator inside the build is
known only to be above -34 ps. The estimate for the placed design puts the
worst path in the cascade node (``skid_valid_r`` to ``o_chain_value``).

4 Failing paths
===============

Four paths of the offset generator and the record check failed in earlier
runs and were cut in the RTL. The knot read now has its own stage ahead of
the difference, the 25 x 9 slope multiply is taken as two 25 x 5 partial
products that the rounding stage adds, the depth times sine multiply is cut
into three pieces of 12 bits, and the record check rotates its carry-save
accumulator by one chunk per pass so that the chunk add always reads the low
bits. ``gmb_offset_gen``, ``gmb_delay_gen`` and ``gmb_record_check`` alone
then meet the clock (section 3.1). The ``gmb_slice`` row was measured
before these changes.

Inside ``gmb_bf64`` the Y1 stage of the offset generator then failed at
-90 ps, from the channel select of the position constants through the
``n X`` and ``X^2`` multiplies. Registering the selected constants in the
issue stage alone made it worse (-106 ps), because synthesis merged the
equal bits of the two constant registers into one flop of high fan-out
ahead of the 27 x 8 multiply. The issue stage now accumulates ``n X``
(Square-Root Engine and Line Offsets, section Radicand) and registers only
the ``X^2`` constant, and the offset generator no longer appears among the
worst endpoints of the build.

The table below gives the failing paths named in the reports of
``make synth``, by unit. A port path starts at an input port of a unit
alone. Each port path listed comes from a register of another unit inside
the builds.

.. table:: Failing paths

   ===================== ========= ==================================================================
   Unit                  Slack     Path and construct
   ===================== ========= ==================================================================
   ``gmb_sample_buffer`` -41       ``e_base_r`` to ``f_quotient_r`` of the read scheduler, in
                                   ``gmb_bf64``.
   ``gmb_sequencer``     -208      port path ``i_tx_index`` to ``drop_r``, through two wrapped
                                   increments and the tag compares of four slots.
   ``gmb_output_dma``    -180      port path ``i_ring_slot_shift`` to ``ctx_page_r``, through the
                                   variable shift and add of the slot page.
   ===================== ========= ==================================================================

5 Not run
=========

The checks below were not run or did not finish.

* ``gmb_bf128`` stops in synthesis because the channel table of
  ``gmb_regs`` is an array of 4,864 bits, over the 4,096-bit limit for an
  array built from registers. No figure of the large build is given.
* Hold is not timed in synthesis, and the reset tree is left to layout.
* Layout and its timing at the slow and fast corners (``make pnr``) were
  not run.
