.. ============================================================================
.. timing.rst  Synthesis timing of the units and builds at 360 MHz
.. ============================================================================

=====================
Timing at 360 MHz
=====================

1 Design
========

Both builds, and every unit alone, are synthesized at the slow corner of the
ASAP7 libraries against ``syn/constraints.sdc``. The clock period is
2,778 ps with 50 ps of uncertainty, and every port gets 30 % of the period
outside the block. The target is the single 360 MHz core clock of the
requirements, so every setup slack must be zero or positive. The SDC holds
one exception, the false path from ``i_rst_n``, whose reason is given there.

A unit alone sees the same 30 % budget on its own ports. This is
pessimistic where an input comes from a register of a neighbouring unit. A
path that starts at a port of a unit alone is called a port path below, and
it is judged again inside the builds, where it runs from register to
register or from a port of the block.

The slack in the tables is the one that synthesis reports with ideal clocks
and wire loads taken from fan-out, before any buffering or resizing. Beside
it is the slack that synthesis estimates for the placed design, with wires,
clock tree and port buffers. The two differ in both directions, and neither
replaces the layout run.

2 Commands
==========

The figures of this document were measured by the synth target. The large
build is the default top and the small build is named with its list:

.. code-block:: sh

   make synth
   make synth SYNTH_TOP=gmb_bf64 SYNTH_LIST=rtl/gmb_bf64.f

A unit is synthesized alone with the small build's list, which holds every
source the unit needs, for example:

.. code-block:: sh

   make synth SYNTH_TOP=gmb_sequencer SYNTH_LIST=rtl/gmb_bf64.f

The report is ``build/synth/<top>/synth.log``. Its last timing report lists
every failing endpoint with its start point, one line each. All runs below
used two threads (``NPROC=2``), which changes the run time but not the
netlist. ``gmb_bf64`` took 3.1 GB of memory and about 6 minutes, and
``gmb_bf128`` 5.5 GB and about 11 minutes, on a shared machine. The figures
hold for the sources that this document is committed with and must be
measured again after a change.

3 Results
=========

3.1 Builds
----------

The table below gives the two builds. Slacks are in ps.

.. table:: Builds at 2,778 ps

   ============= ================================================== ========= ======= ======== ========== ====================================================
   Build         Make target                                        Cells     Worst   Total    Placed     Worst path
                                                                              slack   negative estimate
   ============= ================================================== ========= ======= ======== ========== ====================================================
   ``gmb_bf64``  ``make synth SYNTH_TOP=gmb_bf64                      761,791    19.9        0         23 line engine ``filter_weight_r`` to
                 SYNTH_LIST=rtl/gmb_bf64.f``                                                              ``scale_product_r``, slice 5
   ``gmb_bf128`` ``make synth``                                     1,476,777    20.0        0         46 sequencer ``state_r`` to record check
                                                                                                          ``xm_valid_r``
   ============= ================================================== ========= ======= ======== ========== ====================================================

Both builds meet the clock, measured on the same tree with the split
registers, DMA and read scheduler. The margin is small and moves with
changes elsewhere in the build: with one extra gate in the output DMA's
input stage the small build missed by 16.6 ps (total -33.5 ps, 762,175
cells) on the offset interpolator path ``i1_fraction_r`` to ``i2_low_r`` of
slice 4, and the large build kept +6.7 ps, so that change was taken back. The large build once missed it by 44 ps
on 38 endpoints, from port ``i_axil_awaddr`` through the write decode to the
channel table of the register banks (section 4), before the channel word was
written one cycle after the host write, from registers.

3.2 Units
---------

The table below gives, for each unit synthesized alone by
``make synth SYNTH_TOP=<unit> SYNTH_LIST=rtl/gmb_bf64.f``, its size, its
worst setup slack, its total negative slack, the slack estimated for the
placed design and its worst path. Slacks are in ps. A worst path that starts
at an input (``i_``) is a port path. The rows of ``gmb_delay_gen`` and
``gmb_slice`` were measured flat. ``make synth`` now keeps their parts as
modules for the layout (``SYNTH_KEEP``), and ``SYNTH_KEEP=`` on the command
line gives the flat form again.

.. table:: Units alone at 2,778 ps

   ======================== ========= ========= ========= ========== ==================================================================================
   Unit                     Cells     Worst     Total     Placed     Worst path
                                      slack     negative  estimate
   ======================== ========= ========= ========= ========== ==================================================================================
   ``gmb_regs``                18,329      70.8         0   not read not read (``SYNTH_LIST=rtl/gmb_bf128.f``)
   ``gmb_regs_banks``          12,682       262         0         30 port ``i_read_channel_index`` to ``o_read_channel_value``
   ``gmb_regs_events``          3,504       264         0        478 port ``i_record_late_event`` to ``counter_r``
   ``gmb_window_ctrl``          4,567       802         0        693 port ``i_tick`` to ``o_deadline``
   ``gmb_sequencer``           12,919        72         0        229 ``want_valid_r`` to ``ar_addr_r``
   ``gmb_record_check``         6,913       683         0        648 multiplier ``sum_r`` to ``result_r``
   ``gmb_ingress_front``       12,854     1,178         0      1,117 port ``i_afe_tvalid`` to ``count_r``
   ``gmb_sample_buffer``       21,104       611         0        532 port ``i_dly_tag`` to ``o_dly_stop``
   ``gmb_read_scheduler``       9,395     102.3         0   not read not read (``SYNTH_LIST=rtl/gmb_bf128.f``)
   ``gmb_delay_gen``           41,737        94         0        211 offset interpolation ``i1_fraction_r`` to ``i2_low_r``
   ``gmb_offset_gen``          25,132       262         0        272 radicand ``y1_depth_x_r`` to ``y2_product_low_r``
   ``gmb_sqrt_engine``          5,117       804         0        852 stage 23 to the remainder of stage 24
   ``gmb_line_engine``          4,277        53         0        193 port ``i_phase`` to ``select_coeff_r``
   ``gmb_slice_acc``            1,245       299         0        401 port ``i_channel`` to the partial queue
   ``gmb_slice``               83,289       138         0        293 offset interpolation ``i1_fraction_r`` to ``i2_low_r``
   ``gmb_cascade_node``         1,430       340         0        404 port ``i_chain_value`` to ``o_chain_value``
   ``gmb_corrector``            9,692       116         0        110 ``s3_x_low_r`` to ``s4_low_r``
   ``gmb_line_store``           1,578       703         0        641 port ``i_partner_sample`` to ``o_partner``
   ``gmb_output_dma``          20,356     129.2         0   not read not read (``SYNTH_LIST=rtl/gmb_bf128.f``)
   ``gmb_dma_planner``          3,845      65.9         0   not read not read (``SYNTH_LIST=rtl/gmb_bf128.f``)
   ``gmb_dma_writer``           3,332       951         0        876 port ``i_axi_awready`` to ``o_issue_ready``
   ``gmb_dma_packer``             667       119         0        110 port ``i_first`` to ``o_emit``
   ``gmb_power_ctrl``           3,559       231         0        366 port ``i_fnumber`` to ``scale_r``
   ======================== ========= ========= ========= ========== ==================================================================================

4 Failing paths
===============

No path fails in a run of section 3. The port paths of ``gmb_regs`` (-22 ps
from ``i_record_bus_error_event``) and ``gmb_dma_planner`` (-66 ps from
``i_region_head``) were cut by an event register stage at the port of the
registers and by forming each context's next burst before the region head
selects it. The rows of the four units split or cut this way were measured
after the change with ``SYNTH_LIST=rtl/gmb_bf128.f``, and their placed
estimate was not read.

The paths below failed in earlier runs and were cut in the RTL. The table
gives each earlier slack and the worst slack of the same unit or build in
section 3, where the path no longer fails.

.. table:: Paths cut since the earlier runs

   ==================== ============================================================= ========= =========
   Unit                 Path                                                          Earlier   Now
   ==================== ============================================================= ========= =========
   ``gmb_bf128``        offset generator, knot position accumulator                   -60       -44
   ``gmb_bf64``         read scheduler, ``e_base_r`` to ``f_quotient_r``              -41       20
   ``gmb_slice``        offset generator, ``y1_sine_r`` to ``y2_product_low_r``       -125      138
   ``gmb_output_dma``   port ``i_ring_slot_shift`` to ``ctx_page_r``                  -180      363
   ``gmb_sequencer``    port ``i_tx_index`` to ``want_valid_r`` and ``drop_r``        -208      72
   ==================== ============================================================= ========= =========

The sequencer wrapped the trigger index twice and compared the result with
the tags of four slots in the cycle after the trigger. It now registers the
tags of the transmit and its two successors in that cycle, taking both
wraps side by side, and matches them against the slots in the next cycle.
Binding therefore comes two cycles after the trigger, which is far ahead of
the record deadline.

5 Not run
=========

The checks below were not run.

* Hold is not timed in synthesis, and the reset tree is left to layout.
* Layout and its timing at the slow and fast corners (``make pnr``) were
  not run for either build.
* The equivalence of the build netlists with the RTL (``make equiv``) was
  not run.
