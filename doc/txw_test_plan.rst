===============================================
Reuss-FHC Transmit-Window Scheduler Test Plan
===============================================

1 Testbench
===========

The scheduler is verified by cocotb testbenches that drive the ports of
``fhc_txw_top`` and check every result against the Python model in
``dv/model/txw_model.py``. The model is written from the scheduler
specification and never reads the RTL. It holds a time model, which derives
alignment cycles, lock, the linear and hierarchical time, time jumps and
holdover from the logged PPS edges and register writes, and a scoreboard,
which classifies every transferred request, computes its target, open and
close times and checks the release stream and the counters against them.

Three top-level suites run on both simulators. ``txw_top`` uses the default
configuration, ``txw_scaled`` a configuration with short symbols and a
second of 18,240 cycles for PPS, holdover, wrap and long-disable cases, and
``txw_small`` two classes with a queue depth of 8. The ``txw_top`` suite
also binds ``fhc_txw_release_sva.sv``, the simulation form of the release
proofs of ``make formal``, and ``fhc_txw_counter_sva.sv``, which checks
every counter read against the events counted since the last clear. The
timer, the class
queue, the release unit and the registers also have unit suites under
``dv/tests/txw_unit``, each checked by its own model written from the
specification. ``txw_gls`` runs the synthesized netlist (``make gls
TOP=fhc_txw_top``).

2 Features and tests
====================

The table below lists each feature with the suite and modules that
exercise it.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Feature
     - Suite
     - Modules
   * - Register map, reset values, unmapped addresses, access in the first
       cycle after reset
     - txw_top, txw_small, txw_unit/regs
     - ``test_txw_regs``, ``test_txw_small``, ``test_txw_regs`` (unit)
   * - PPS alignment latency, frame numbering, lock
     - txw_scaled, txw_unit/timer
     - ``test_txw_time``: ``test_pps_latency``; ``test_txw_timer``
   * - Zero drift and symbol ticks on the table cycles
     - txw_scaled, txw_unit/timer
     - ``test_txw_time``: ``test_zero_drift``, ``test_sfn_wrap``
   * - Tolerance band, time jump, seconds step
     - txw_scaled
     - ``test_txw_time``: ``test_pps_jitter``, ``test_time_step``;
       ``test_txw_seconds``
   * - Holdover and resynchronization
     - txw_scaled
     - ``test_txw_time``: ``test_holdover``, ``test_resync``
   * - RESYNC with its effect cycle in each cycle from PPS edge E to one
       cycle after the alignment cycle, where the edge would jump and
       where it would be absorbed
     - txw_scaled
     - ``test_txw_pps_window``: ``test_resync_around_edge``
   * - PPS_DELAY, FRAME_OFFSET and PPS_TOLERANCE written 6 cycles before
       edge E and 2 cycles after the alignment cycle
     - txw_scaled
     - ``test_txw_pps_window``: ``test_settings_outside_guard``
   * - PPS_DELAY, FRAME_OFFSET and PPS_TOLERANCE written in each cycle from
       E - 4 to the alignment cycle (PPS_DELAY and PPS_TOLERANCE raised and
       lowered), with the timer locked, and unlocked for PPS_DELAY and
       FRAME_OFFSET. Each trial must match the model with the old or the
       new value at E and the new value at the next edge
     - txw_scaled
     - ``test_txw_pps_window``: ``test_delay_in_guard``,
       ``test_frame_offset_in_guard``, ``test_tolerance_in_guard``
   * - PPS_DELAY, FRAME_OFFSET and PPS_TOLERANCE written in each cycle from
       E - 6 to two cycles after the alignment cycle, at PPS_DELAY 8 and 21,
       with the timer locked and with edge E ending a holdover. The old and
       new values differ between an absorbed edge and a time jump. Each trial
       must match the model with either value at E inside the guarded
       cycles, with the value that the scheduler specification (Section 4.1)
       names outside them, and with the new value at the next edge
     - txw_scaled
     - ``test_txw_pps_guard``: ``test_delay_sweep``,
       ``test_frame_offset_sweep``, ``test_tolerance_sweep``
   * - PPS_TOLERANCE widened from 1 to 10 in each cycle from R + S - 3 to
       R + S + 5, where R is the last alignment cycle, S a second and
       R + S + 5 the alignment cycle of an edge with a phase error of 5.
       HOLDOVER, MISSING_PPS and irq must follow the write as it was made
       (scheduler specification, Section 4.4), and the alignment either
       value as a whole
     - txw_scaled
     - ``test_txw_holdover_tolerance``: ``test_tolerance_at_holdover_edge``
   * - PPS_TOLERANCE lowered from 300 to 1 in cycle R + S + 100 with no
       edge. HOLDOVER and MISSING_PPS must be set in the second cycle after
       the write's effect cycle, and a write that raises the tolerance to
       1,000 after that cycle must leave HOLDOVER set and raise no second
       MISSING_PPS
     - txw_scaled
     - ``test_txw_holdover_tolerance``: ``test_tolerance_lowered_late``
   * - ``tai_seconds`` changing in each cycle from E - 6 to E + 9, inside,
       on and outside its hold window
     - txw_scaled
     - ``test_txw_pps_window``: ``test_seconds_hold_window``
   * - Exact opening, burst rate, intake rate
     - txw_top, txw_unit/release
     - ``test_txw_release``: ``test_exact_opening``,
       ``test_burst_and_intake``
   * - Late policies and deadline order
     - txw_top, txw_unit/release
     - ``test_txw_release``: ``test_late_send_ranks_first``,
       ``test_late_drop_and_send``
   * - Long disable with requests queued
     - txw_scaled, txw_unit/release
     - ``test_txw_disable``: ``test_disabled_seconds``
   * - Invalid, order and unlocked drops
     - txw_top
     - ``test_txw_release``: ``test_intake_drops``
   * - Field limits and one-cycle windows at the wrap of P
     - txw_top
     - ``test_txw_intake``: ``test_field_limits``, ``test_windows_at_wrap``
   * - Flush at every offset around a release
     - txw_top
     - ``test_txw_flush``: ``test_flush_offsets``
   * - Enable, idle, status and counter rules
     - txw_top
     - ``test_txw_release``: ``test_enable_toggles``; ``test_txw_status``
   * - Integrity under 50% backpressure, flushes and enable toggles
     - txw_top, txw_small
     - ``test_txw_random``: ``test_random_integrity``; ``test_txw_small``
   * - Reset in mid-traffic
     - txw_top
     - ``test_txw_random``: ``test_reset_in_traffic``; ``test_txw_status``
   * - Queue fill, stall and flush
     - txw_unit/queue, txw_small
     - ``test_txw_queue``, ``test_txw_small``
   * - LEVEL within 4 cycles of a transfer, until 5 cycles before a
       presentation, and clear of presented and flushed requests
     - txw_top
     - ``test_txw_level``: ``test_level_bound``
   * - Counter reads and wrap past 2^32, proved for the scheduler's and the
       engine's register units
     - formal, txw_top
     - ``counters.sby`` tasks ``txw`` and ``engine``;
       ``fhc_txw_counter_sva.sv`` in every test of txw_top

3 Coverage
==========

At least 90% of the line points and 90% of the branch points of the files
of ``rtl/fhc_txw.f`` other than the package must be hit, and every cover
point of Section 4 must be hit. ``make coverage`` measures the scheduler
with the engine, each over its own file list, suites and exclusions
(``dv/cover/txw_exclusions.txt``), in the way the engine's test plan
describes.

4 Cover points
==============

The cover points are ``cover property`` statements in
``dv/cover/fhc_txw_cover.sv``, bound into ``fhc_txw_top`` on its ports and
on the nets that join its units. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - Meaning
   * - ``c_release_on_time``
     - A request taken with the late flag clear
   * - ``c_release_late``
     - A request taken with the late flag set
   * - ``c_release_back_to_back``
     - Two requests of one class taken in consecutive cycles
   * - ``c_release_held``
     - A presented request held by TREADY low
   * - ``c_four_heads``
     - Every class queue shows a head while releases are allowed
   * - ``c_drop_late_policy``
     - A late head dropped by its class's policy
   * - ``c_drop_late_disabled``
     - A late head dropped while CTRL.ENABLE is clear
   * - ``c_drop_late_while_held``
     - A late head dropped while the output holds a beat
   * - ``c_drop_invalid``, ``c_drop_order``, ``c_drop_unlocked``
     - Each intake drop
   * - ``c_queue_full_stall``
     - The request stream stalled by a full queue
   * - ``c_queue_full_pop``
     - A full queue releasing its head
   * - ``c_flush_register``, ``c_flush_resync``, ``c_flush_time_jump``
     - Each source of a flush
   * - ``c_flush_queued``
     - A flush with requests queued
   * - ``c_flush_intake_busy``
     - A flush with requests in the intake
   * - ``c_flush_output_held``
     - A flush while the output holds a beat
   * - ``c_lock``
     - LOCKED rising
   * - ``c_pps_error_absorbed``
     - A nonzero phase error within the tolerance
   * - ``c_holdover``
     - Entry into holdover
   * - ``c_holdover_release``
     - A release during holdover
   * - ``c_sfn_wrap``
     - The linear time wrapping at P
   * - ``c_irq``
     - The interrupt asserted
