=====================================
Reuss-FHC Design Review Findings
=====================================

1 Scope
=======

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it
and reported faults they could show. A second reading of the plan found
two more cases. Each row below gives the failing case, its severity, the
fix now in the specification or the reason for none, and the test or run
that covers it. Test names refer to the cocotb suites under ``dv/tests``.

2 Findings
==========

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A PRB header waits in the packer until 32 bytes gather. Back-to-back
       4-byte QPSK records wait 14 cycles, records every 4 cycles wait 28,
       and a source pause in mid-section leaves the header waiting without
       bound, over the 48-cycle limit.
     - High
     - Age-based flush: once the oldest header in the packer has waited
       the flush timeout (reset value 8), the bytes go out as a partial
       beat. A flush beat needs a FIFO entry beyond all reservations.
     - ``top/test_modcomp.py``: ``test_latency_qpsk_back_to_back``,
       ``test_latency_qpsk_sparse``, ``test_latency_source_pause``
   * - DR-2
     - An exponent from the one's-complement leading-zero count is not the
       smallest that fits: 12 components at -257 and 12 at +2 give e = 2 at
       W = 8, but e = 1 fits. With mask {BFP 8, BFP 9} and B = 15 the
       design and a model of the definition choose different candidates.
     - High
     - Exponent defined as the smallest e at which every component rounds
       into range, from max and min trees with a carry check on the max and
       a borrow check on the min.
     - ``top/test_framing.py``: ``test_negative_peak_bfp``;
       ``unit/prb_exponent`` random peaks near powers of two
   * - DR-3
     - Framing faults misalign descriptors and sections for good: a missing
       TLAST discards the next section, a count-0 descriptor eats the next
       section, and a master resuming mid-section after a reset joins the
       tail to the next descriptor.
     - High
     - First-beat mark in TUSER bit 0, count-0 descriptors dropped at the
       queue head, a mark ends any discard and closes an open section,
       discard until a mark after reset.
     - ``top/test_framing.py``: one test per error case, such as
       ``test_tlast_missing`` and ``test_count_zero``;
       ``top_regs/test_idle_reset.py``: ``test_resume_after_reset``
   * - DR-4
     - A reset cuts the egress packet without TLAST, and a receiver that
       was not reset merges it with the next packet.
     - Medium
     - None in the design. The reset is the ARESETn of all four interfaces,
       so the egress slave is reset too; the specification says that data
       in flight is discarded.
     - ``top/test_framing.py``: ``test_reset_mid_section``;
       ``top_regs/test_idle_reset.py``: ``test_reset_mid_traffic``
   * - DR-5
     - The modulation step never reaches the wire, so two 16-QAM sections
       of one stream with h = 2048 and h = 1500 give identical bytes.
     - Medium
     - The section header grows to 6 bytes and carries the step.
     - ``top/test_modcomp.py``: ``test_two_steps_decode``
   * - DR-6
     - Reserving 3 beats per PRB caps the PRBs in flight at about 19, so a
       pipeline longer than about 38 cycles throttles admission.
     - Medium
     - Reservation by place in the section: 1, 2 or 3 beats, 2 for a
       one-PRB section, at most 2P + 1 in all.
     - ``top/test_framing.py``: ``test_one_prb_passthrough_rate``;
       ``top/test_traffic.py``: ``test_full_load``
   * - DR-7
     - A fallback PRB would increment two counters through one shared
       increment path, so one count is lost.
     - Medium
     - Five disjoint categories, one increment per PRB.
     - ``top_regs/test_stats.py``: ``test_mixed_categories``
   * - DR-8
     - The candidate payload delay line is about 8,900 bits, over the
       4,096-bit limit for one flip-flop array.
     - Medium
     - Pipeline registers beside the check pipeline.
     - ``make synth``: the report lists no memory over 4,096 bits in
       flip-flops
   * - DR-9
     - Idle reads 1 while descriptors wait in the queue, so "clear enable,
       wait for idle, reset" loses them.
     - Low
     - Idle includes the descriptor queue and both skid buffers.
     - ``top_regs/test_idle_reset.py``:
       ``test_idle_with_descriptor_queued``

3 Second reading
================

The cases found by a second reading of the plan are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - SR-1
     - One lost first-beat mark puts every later section on the wrong
       descriptor: with D1, D2 and D3 queued and S1 unmarked, S2 joins D1
       and so on, with matching counts and no error. A reset with
       descriptors queued does the same once the masters resume.
     - High
     - A 4-bit section tag on the descriptor and on the marked beat. Equal
       tags pair; a descriptor behind the section is dropped and counted,
       a section behind the descriptor is discarded and counted.
     - ``top/test_framing.py``: ``test_missing_first_mark``;
       ``top_regs/test_idle_reset.py``: ``test_resume_after_reset``
   * - SR-2
     - Idle can read 1 while a section is open and its packet unfinished,
       when the source pauses after a flush. Software that waits for idle
       and resets loses the rest of the section.
     - Medium
     - Idle also requires that no section is open (including zero fill
       and discard) and that the packer, its output buffer, the FIFO and
       the output register are empty.
     - ``top_regs/test_idle_reset.py``: ``test_idle_during_source_pause``,
       ``test_software_reset_sequence``

4 Findings during design
========================

The cases found while the design was built and integrated are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DD-1
     - The ingress accepted up to 10 descriptors ahead of their samples
       (8 queued and 2 in the input buffer). With both masters following
       TREADY, egress backpressure filled the FIFO and the descriptor
       port, and a reset then discarded 10 descriptors, 11 when the
       master dropped the one on its port. The next marked beat met a tag
       distance of 5 to 7, so descriptors were dropped as orphans until
       every later section was paired with the descriptor 16 sections on,
       and the sample port hung at the end waiting for descriptors
       already used. The first specification only limited the descriptor
       source to 8 sections ahead, which the port did not enforce.
     - High
     - The descriptor queue holds 5, so the queue and the input buffer
       hold at most 7, the limit 2**(tag width - 1) - 1 that elaboration
       checks. A reset then loses at most 8 descriptors, with the one a
       master may drop, and every later section meets its own descriptor
       or is discarded as an orphan section (Sections 2.3 and 6.2). The
       single tag limit kept after the queue change covered only lost
       marked beats, so Section 6.2 now also states the limit on lost
       descriptors (8 in a row, counting those a reset discards).
     - ``top/test_reset_window.py``: ``test_reset_window_reoffer_a`` to
       ``_c``, ``test_reset_window_drop_a`` to ``_c``;
       ``top/test_review.py``: ``test_descriptors_ahead``;
       ``top_regs/test_idle_reset.py``: ``test_resume_after_reset``;
       ``make formal`` credit proofs at the queue depth of 5
   * - DD-2
     - With CTRL.ENABLE clear, the input skid buffer takes the waiting
       marked beat and one more before TREADY drops, where the first
       specification had TREADY low at once.
     - Low
     - The specification allows at most two waiting beats in the input
       buffer, processes none of them before the section starts and keeps
       STATUS.IDLE at 0 meanwhile.
     - ``top_regs/test_stats.py``: ``test_global_enable_mid_section``
   * - DD-3
     - The first full synthesis missed the clock by 144.5 ps at the slow
       corner, on the reciprocal multiply of the modulation compressor and
       on the level times step multiply of the inline check.
     - Medium
     - The reciprocal multiply is split into two partial products summed in
       the next stage, and the multiply by the step moved one stage later.
     - ``make synth``: worst setup slack +36.7 ps before layout
   * - DD-4
     - Started from unknown values, the netlist kept egress TKEEP and TLAST
       unknown after reset until the first egress beat, because the output
       register held only data and had no reset.
     - Low
     - TKEEP and TLAST are reset with the valid bit.
     - ``make gls``: ``test_reset_from_x``
   * - DD-5
     - A STREAM_CFG write that completes in the cycle a marked beat is
       accepted reaches its section, because pairing happens a cycle later
       behind the input buffer, while the model read the register at
       acceptance. The specification had not said which comes first.
     - Low
     - The specification states that a write completed before the marked
       beat's cycle applies, and that in that cycle or while the beat waits
       in the input buffer the order is free.
     - ``top/test_review.py``: ``test_budget_write_at_section_start``
   * - DD-6
     - A reset of one cycle from a random start fired the energy-sum,
       expander and mu-law lane assertions (a_no_wrap, a_err_bound,
       a_over_zero, a_code_error, a_code_saturated) in the first cycles
       after the release, because they read datapath registers that have
       no reset. The outputs were right, but every Verilator run of the
       engine's top-level and system suites stopped there.
     - Low
     - Each of those checks waits until every stage behind it has been
       loaded since the reset ended. The engine's top-level environment
       and both system testbenches now reset for one cycle from the random
       start.
     - Every test of ``top``, ``top_regs``, ``ru_sys_dl`` and
       ``ru_sys_ul``
   * - DD-7
     - The specification did not give the cycle in which a counter counts
       its event, so the register test skipped any read in the cycle after
       an event.
     - Low
     - Section 7.3 gives the first cycle that includes the event in port
       terms: A + 21 for a statistics counter, with A the cycle in which
       the ingress acts on or produces the PRB's beat B, and A + 2 for an
       error counter, with A the cycle in which the ingress acts on the
       cause. That is the third cycle after the check result for a
       statistics counter, and the third after the port transfer for an
       error counter when the ingress acts at once.
     - ``top_regs/test_registers.py``: ``test_counter_read_timing``; the
       statistics read checker bound into every ``top_regs`` test
   * - DD-8
     - With the descriptor queues at depths of 5 and 7, a queue pointer
       past the last slot read X in the RTL and a defined value in the
       netlist. Such a pointer cannot follow a reset, but the netlist
       proofs start from any state, so the proofs of the ingress, the
       engine top and the applicator's layout ended with no answer.
     - Low
     - The FIFO reads slot 0 for a pointer past the last slot when its
       depth is below a power of two. Depths that are a power of two keep
       the plain indexed read.
     - ``make pnr`` (``fhc_ingress``), ``make pnr-top``, ``make pnr-bfw``:
       netlist proved equal to the RTL

5 Transmit-window scheduler
===========================

5.1 Plan review
---------------

The scheduler plan was reviewed before design work by a reviewer who had
only the requirements and the plan. The faults found, and the fixes now in
the scheduler specification, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - TXW-1
     - A request that waits more than P/2 reads as a future request. With
       ENABLE cleared for 6 s, a queued class 0 DROP head is 2,395,309,152
       cycles past its close, reads as not yet passed, waits another 3.7 s
       while its full queue stalls every class, then leaves flagged on time.
     - High
     - Late heads are handled whenever LOCKED is set, whatever ENABLE and
       TREADY are, and are dropped while ENABLE is clear. Out-of-order
       requests are dropped at the intake, a time jump or a resync
       flushes, and requests that arrive while unlocked are dropped.
     - ``txw_scaled/test_txw_disable.py``: ``test_disabled_seconds``;
       ``txw_unit/release`` TXW-1 case
   * - TXW-2
     - The one-cycle uncertainty of the asynchronous PPS edge raises
       TIME_JUMP and steps the timer, which repeats or skips a cycle of air
       time and lets a looked-ahead release rise a cycle early.
     - Medium
     - Phase errors within PPS_TOLERANCE (reset value 1) are recorded only.
       Jumps are decided from the folded linear difference, never from
       frame fields.
     - ``txw_scaled/test_txw_time.py``: ``test_pps_jitter``,
       ``test_time_step``
   * - TXW-3
     - Late SEND heads rank last in the arbiter: a class 0 head closed at
       990 with now at 1,000 has the largest distance, so 64 on-time class 1
       heads go first under 50% TREADY and class 0's next request goes late
       too.
     - Medium
     - Close times are ordered among themselves (a before b when
       (b - a) mod P < P/2), so late heads rank first, oldest first.
     - ``txw_top/test_txw_release.py``: ``test_late_send_ranks_first``
   * - TXW-4
     - The release loop does not fit one cycle: a modulo select, two levels
       of 32-bit compares across four heads and the pop come to about
       3.9 ns against 2.713 ns.
     - Medium
     - The pairwise order of close times and the window flags are computed
       ahead for the prefetched entries, so the loop is a select on stored
       bits.
     - ``txw_top/test_txw_release.py``: ``test_burst_and_intake``;
       ``make synth TOP=fhc_txw_top``
   * - TXW-5
     - Flush and IDLE miss the release pipeline: a head popped two cycles
       before its opening still rises on TVALID after a flush, or is
       dropped uncounted, and a request with symbol 14 in the intake at a
       flush is counted as flushed.
     - Low
     - A flush takes every request not yet presented and counts it in its
       class. Validity is decided before any count. IDLE includes the
       release pipeline.
     - ``txw_top/test_txw_flush.py``: ``test_flush_offsets``

5.2 Findings during design
--------------------------

The cases found while the scheduler was specified and built are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - TD-1
     - A phase error folded into half a second cannot see a step of the
       seconds value. With TAI one second ahead at an alignment, the frame
       to be loaded is 100 frames on, the error folds to 0, nothing is
       stepped and every release after it is a second off.
     - High
     - The phase error is folded into half the SFN period, so a seconds
       step is a time jump.
     - ``txw_scaled/test_txw_seconds.py``: ``test_seconds_step``
   * - TD-2
     - A request transferred before a flush but still in the input buffer
       or intake pipeline is not in any queue, so a flush that empties
       only the queues lets it through on the new time line.
     - Medium
     - Each request carries the flush epoch of its transfer cycle. Every
       request transferred before the flush cycle is flushed, and the
       class's order reference is cleared for the requests after it.
     - ``txw_top/test_txw_flush.py``: ``test_flush_offsets``
   * - TD-3
     - With RESYNC written one cycle after the release has chosen a head,
       that head is presented in the flush cycle while LOCKED already
       reads 0, against the rule that nothing is presented while unlocked.
     - Low
     - The specification makes the flush cycle the one exception: a
       request chosen in the cycle before may be presented then, and
       completes.
     - ``txw_top/test_txw_flush.py``: ``test_flush_offsets`` (the
       flush-cycle rule with CTRL.FLUSH at every offset);
       ``txw_scaled/test_txw_time.py``: ``test_resync``
   * - TD-4
     - With TREADY held low for more than P/2, a late head of a LATE_SEND
       class and the heads behind it read as future requests again.
     - Low
     - None in the design. The specification limits TREADY low to under
       P/2 while a LATE_SEND class holds requests.
     - None: a limit on the integrator, stated in the specification
   * - TD-5
     - A PPS_TOLERANCE write at an edge that ends a holdover (tolerance 1
       written to 10 with its effect one or two cycles before the holdover
       cycle) entered holdover with the old value and absorbed the edge
       with the new one. The specification did not say which value places
       the holdover cycle, nor that the two can differ.
     - Low
     - Section 4.4 states that the holdover decision in cycle c uses the
       PPS_TOLERANCE in force in cycle c - 2, and Section 4.1 that HOLDOVER
       and MISSING_PPS follow it alone, apart from the alignment's value.
     - ``txw_scaled/test_txw_holdover_tolerance.py``:
       ``test_tolerance_at_holdover_edge``, ``test_tolerance_lowered_late``;
       ``txw_scaled/test_txw_pps_guard.py`` (the three registers swept
       around an edge at two delays, locked and ending a holdover)

6 Beamforming weight applicator
===============================

6.1 Plan review
---------------

The applicator plan was reviewed before design work by a reviewer who had
only the requirements and the plan. The faults found, and the fixes now in
the applicator specification, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - BFW-1
     - Two result slots reserved at the start of a pass miss the reduced
       layer rate. With L = 6 back to back and a 6-cycle pipeline, pass
       p + 2 starts at cycle 18 rather than 12, one PRB every 18 cycles
       against 12. A slot is held L + D + 6 cycles, so every L below about
       6 + D misses.
     - High
     - A result slot is reserved when the pass's last-layer step issues,
       the only step that writes it, and the egress has three slots, which
       hold up to D = 11. The specification states D = 7.
     - ``bfw_top/test_bfw_rate.py``: ``test_full_rate``,
       ``test_reduced_layers`` (L = 1, 6, 8 and 16 with the output ready)
   * - BFW-2
     - A mark at a PRB boundary leaves the output section without TLAST.
       With count 4 and L = 2, beats 0 to 7 arrive without TLAST and the
       next beat is a new mark. PRB 1 has left without last-of-section and
       no more PRBs follow, so the next section runs on as part of it.
     - Medium
     - A short section is filled with zero samples to its PRB count, so
       every output section holds exactly its PRB count and ends with
       TLAST.
     - ``bfw_errors/test_bfw_framing.py``: ``test_sample_framing`` (a mark
       at a PRB boundary, mid-PRB and mid-layer, each followed by good
       sections)
   * - BFW-3
     - CLEAR_BEAMS and a staged weight write meet at one PRB boundary with
       no rule. Beam 5 is staged at cycle 100 and CLEAR_BEAMS written at
       110, and at the boundary at 131 the write sets valid[5] while the
       clear clears it.
     - Low
     - The CLEAR_BEAMS write discards a staged beam and counts it, the
       clear applies at the next PRB boundary, and the weight port holds
       TREADY low until it has, so outcomes follow acceptance order.
     - ``bfw_errors/test_bfw_beams.py``: ``test_clear_staged_beam``,
       ``test_clear_edges``
   * - BFW-4
     - The descriptor error rules contradict each other for L = 0 with
       start + count = 300, or L = 20 with count 0. One rule drops the
       descriptor without taking beats, the other discards its section.
     - Low
     - L or count zero is dropped at the queue head without taking a
       section, before every other check. Other invalid descriptors take
       and discard their section.
     - ``bfw_errors/test_bfw_framing.py``: ``test_descriptor_errors``
   * - BFW-5
     - The unloaded-beam counter had two units: for one PRB with L = 1 and
       an unloaded beam, one count per PRB and layer, or two per step.
     - Low
     - Counted once per PRB and layer.
     - ``bfw_errors/test_bfw_beams.py``: ``test_unloaded_count``

6.2 Findings during design
--------------------------

The cases settled while the applicator was specified and built are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - BD-1
     - The plan asks for sums that saturate at every shift, but the largest
       sum is 2^35, so no output can saturate for S of 6 or more.
     - Low
     - The specification states that saturation is possible only for
       S = 5 or less. Tests saturate at every reachable shift and check
       the largest sums at all 16.
     - ``bfw_top/test_bfw_arith.py``: ``test_arithmetic``;
       ``bfw_unit/lane``
   * - BD-2
     - The specification bounded a sticky bit to two cycles after its
       event, which is internal, so no test could check it. An unmarked
       beat sets its bit four cycles after it is accepted at the port,
       through the input buffer and the event registers.
     - Low
     - The bound is now given from the port transfer that completes the
       event, four cycles for every sticky bit and for irq.
     - ``bfw_errors/test_bfw_regs.py``: ``test_sticky_and_irq``
   * - BD-3
     - A sample beat that waits in the two-beat input buffer, behind a zero
       fill or with both PRB slots full, raised its sticky bit and irq when
       the ingress took it, 67 and 210 cycles after its port transfer
       against a bound of four cycles. Flagging the event at the transfer
       would need a second copy of the pairing and framing state, because
       the outcome of a waiting beat depends on the beat and descriptors
       ahead of it.
     - Low
     - The bound of the six sample-port events counts only the cycles in
       which s_axis_iq_tready is high, and the ingress holds
       s_axis_iq_tready low in every cycle that the head beat waits, so
       the wait is visible at the port and the bound is met exactly.
     - ``bfw_probe/test_bfw_probe_events.py``:
       ``test_unmarked_behind_fill``, ``test_short_behind_full_slots``,
       ``test_events_under_backpressure`` (50% output backpressure)
   * - BD-4
     - A weight transfer whose last beat came in the cycles just before a
       CLEAR_BEAMS access phase, with the sequencer idle, was written at
       the boundary of the access cycle, while the clearing rule said that
       a transfer not yet written is discarded without saying when.
     - Low
     - The clearing rule counts a transfer as not yet written when the
       clear applies, and a write and a clear on one PRB boundary as a
       transfer not yet written.
     - ``bfw_table/test_bfw_table_race.py``: ``test_clear_sweep_idle``,
       ``test_clear_sweep_held``
   * - BD-5
     - The shared scoreboard let a PRB read the table from before a weight
       write whose last beat came 1 to 7 cycles before the PRB's last
       sample beat, where the write timing rule requires the new table. A
       design that missed such writes would have passed every suite.
     - Medium
     - The scoreboard takes its lower bound from the write timing and
       clearing rules and its upper bound from the output latency D. A
       model self-test refuses 19 of 19 recorded PRBs given the older
       table, all of which the earlier scoreboard accepted.
     - Every applicator suite; ``bfw_table/test_bfw_table_race.py``:
       ``test_rewrite_every_prb_l16``, ``test_rewrite_every_prb_l1`` and
       their backpressure variants; ``bfw_small/test_bfw_small_rewrite.py``
   * - BD-6
     - The descriptor port accepted while its 8-deep queue had room. With
       the queue full and a ninth descriptor waiting on the port, a reset
       and a master that dropped that descriptor lost nine descriptors.
       The tag distance of the next section was then 7, every later
       section was paired with the descriptor 16 sections on, and the
       sample port hung at the end. Ten descriptors queued up front and a
       reset in mid-traffic did the same. The window stated for the
       descriptor source (8 sections ahead) was not enforced by the port.
     - High
     - The queue holds 7 in every shipped configuration, and elaboration
       refuses a depth above 2**(tag width - 1) - 1. A reset then loses
       at most eight descriptors whether the master offers its waiting
       descriptor again or drops it, so every later section meets its own
       descriptor or is discarded as an orphan section. The single tag
       limit kept after the queue change covered only lost marked beats,
       so Section 7.2 now also states the limit on lost descriptors (8 in
       a row, counting those a reset discards).
     - ``bfw_top/test_bfw_reset_window.py``: ``test_reset_full_queue_again``,
       ``test_reset_full_queue_drop``, ``test_reset_full_queue_front``;
       ``formal/bfw`` task ingress (queue bound);
       ``bfw_probe/test_bfw_probe_edges.py``: ``test_full_queues_held_output``

7 RU decompressor and uplink combiner
=====================================

7.1 Plan review
---------------

The RU plan was reviewed before design work by a reviewer who had the
requirements, the plan and the engine specification's encoding, wire
format, flush and tag sections. The downlink's record lengths, field order,
validity rules and expansions matched the engine's. The faults found, and
the fixes now in the RU specification, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RU-1
     - A section whose masked sources are all silent is never retired.
       Descriptor N masks source 3 only, N + 1 masks sources 0 and 1, and
       source 3's link is down. The window counted only while one masked
       source had a beat and another had not, so it never started, and
       sources 0 and 1 filled their FIFOs until source 3 returned. A mask
       bit above the source count blocked until reset.
     - High
     - The window also runs while some masked source blocks and any
       source, masked or not, has a beat waiting. Mask bits at or above
       the source count make the descriptor invalid.
     - ``ru_ul/test_ru_ul_review.py``: ``test_ru1_link_down``,
       ``test_ru1_sources_stop_mid_section``;
       ``ru_small/test_ru_small.py``: ``test_small_uplink_counter_wrap``
       (mask bits above the source count, invalid)
   * - RU-2
     - A late source was absent for one section only, so a dead source
       cost a window on every section. With four sources masked, source 2
       down, 273-PRB sections and WINDOW 512, each section took 1,058
       cycles for 546 beats, 52% of the rate.
     - High
     - A source made absent by the window stays absent, without a wait,
       for every later section that becomes active while its FIFO head is
       empty, until a beat reaches its head. Then the ID rule pairs it.
     - ``ru_ul/test_ru_ul_review.py``: ``test_ru2_dead_source`` (one
       output beat a cycle after the first window, then the source returns)
   * - RU-3
     - Dropped sections break the tag pairing of an engine downstream.
       Sections N to N + 15 mask only source 3, whose link loses the
       symbol. All 16 were dropped, so the next section carried the tag of
       N and an engine fed by the uplink output mispaired every later
       section.
     - High
     - Every valid descriptor produces its section at its PRB count, as
       zeros with a TUSER fill flag when every masked source is absent,
       and counted. rst_n is the ARESETn of the outputs, so their slaves
       are reset with the block.
     - ``ru_ul/test_ru_ul_review.py``: ``test_ru3_sixteen_lost_sections``,
       ``test_ru3_sixteen_absent_by_window``;
       ``ru_sys_ul/test_ru_sys_ul.py``: ``test_sys_sixteen_zero_sections``
   * - RU-4
     - Records queued in the byte window broke the 24-cycle downlink
       latency. In a long section of 4-byte modulation records the window
       stays full and takes a beat when 16 records are left, so that
       beat's eighth record was cut 46 cycles after the beat.
     - Medium
     - The bound runs from the later of the completing beat's acceptance
       and the previous record's last output beat, so records that arrive
       together leave one every two cycles and any further wait is not
       allowed.
     - ``ru_dl/test_ru_dl_rate.py``: ``test_ru4_latency_every_record``
       (every record of every size at full load)
   * - RU-5
     - Skew beyond WINDOW loses the late source, against a target of no
       loss. Source 1 arrives 600 cycles after source 0 with WINDOW 512,
       is made absent at 512, and its section is discarded when it
       arrives.
     - Medium
     - The specification states that a source later than WINDOW is absent
       for that section and counted late, and that WINDOW must exceed the
       largest skew the integration accepts. Skew beyond the FIFO depth
       but within WINDOW gives backpressure only.
     - ``ru_ul/test_ru_ul_review.py``: ``test_ru5_skew_200``,
       ``test_ru5_skew_600``

7.2 Window bound review
-----------------------

The change that bounds the wait of a section whatever a source sends (a
second window expiry) was reviewed before its RTL was written by a
reviewer who had the requirements, the RU specification and the change. The
draft put the second expiry at twice CTRL.WINDOW. The faults found, and the
fixes now in Sections 4.4, 5 and 7.3 of the RU specification, are listed
below. Counts are counting cycles from the section's start, with the
output ready and sources at one beat a cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RW-1
     - A source late by less than WINDOW lost its section. With WINDOW 512,
       descriptor X of 273 PRBs lost and Y active, source 1 500 cycles
       behind discarded its stale X from count 500 to 1045, so the expiry
       at 2W = 1024 made it absent and its Y marked beat was discarded.
       Every lateness from 479 to 511 failed.
     - High
     - The second expiry is at W + 4 * prb_limit + 2 (W + 1,094), which
       leaves room to discard two stale sections of the largest size
       before the source's own marked beat.
     - ``ru_ul/test_ru_ul_window.py``:
       ``test_stale_drains_before_second_expiry_512``, ``_small``;
       ``ru_unit/align``: ``test_two_largest_stale_pair``
   * - RW-2
     - With WINDOW 100 and one lost descriptor, every source was still
       discarding the stale section at 2W = 200, so the next two sections
       were sent as zeros, where the earlier rule lost nothing. The small
       test size (window 64) met this for any stale section over 128
       beats.
     - High
     - As RW-1, for every WINDOW.
     - ``ru_ul/test_ru_ul_window.py``:
       ``test_stale_drains_before_second_expiry_small``
   * - RW-3
     - A source later than WINDOW for section Y is absent for Y and, by
       persistence, for Z, and then discards Y and Z as stale (1,092
       beats) before its V marked beat. The expiry at 2W made it absent
       for V as well.
     - Medium
     - As RW-1: two stale sections of the largest size fit before the
       second expiry.
     - ``ru_unit/align``: ``test_two_largest_stale_pair``
   * - RW-4
     - The draft counted in UL_UNMARKED the rest of a stale or long
       discard that was under way when the source was made absent (21 and
       342 beats in two cases), on top of its UL_STALE or UL_LONG count,
       so the count depended on timing.
     - Medium
     - An absent source counts an unmarked beat only when a source waiting
       for a mark would: never the rest of a stale or long discard, nor
       the rest of its own section.
     - ``ru_ul/test_ru_ul_window.py``: ``test_absent_tail_and_junk``;
       ``ru_unit/align``: ``test_absent_unmarked``
   * - RW-5
     - Two rows of the meeting cases, written for any window expiry, said
       that a source with a beat at its head is never made absent, which
       the second expiry contradicts.
     - Low
     - Both rows now name the first expiry, and rows for the second
       expiry were added.
     - ``ru_unit/align``: ``test_mark_at_second_expiry`` (the sweep that
       turns from pairing to absent at one cycle)
   * - RW-6
     - A second threshold taken as twice the register is 0 at WINDOW 0,
       where the rule reads 0 as 1, so a babbling source would have been
       held for ever or made absent one count early.
     - Low
     - Both thresholds use max(WINDOW, 1), and both compare the count
       after its increment.
     - ``ru_ul/test_ru_ul_window.py``: ``test_window_zero``,
       ``test_window_one``; ``ru_unit/align``:
       ``test_window_write_second``

7.3 Findings during hardening
-----------------------------

The cases found while the RU block was hardened are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RD-1
     - A masked source that sends unmarked beats or stale sections without
       a pause keeps a beat at its head in every cycle, so the window never
       made it absent, and the section (and through full ports every other
       source) waited as long as the junk lasted.
     - High
     - A second window expiry (Section 4.4) makes every source that still
       blocks absent whatever is at its head, so an active section issues
       its next beat no later than the cycle after the count reaches
       W + 1,094. The progress proof no longer leaves such cycles out.
     - ``ru_ul/test_ru_ul_window.py``: ``test_babble_window_512``,
       ``test_babble_small_window``, ``test_babble_window_max``;
       ``make formal``, task align_progress
   * - RD-2
     - A source port from which nothing was popped took 132 beats while
       CONFIG.FIFO_DEPTH read 128.
     - Medium
     - The port counts every beat it holds, from its input register to its
       head, and sets its registered TREADY from that count, so it holds
       exactly C beats. The two-entry skid buffer became one input
       register.
     - ``ru_ul/test_ru_ul_capacity.py``: ``test_capacity_no_section``,
       ``test_capacity_masked_source_waiting``; ``make formal``, task
       port_fifo; the capacity check of the RU checker in every RU
       top-level test
   * - RD-3
     - The skew rule promised no backpressure for a lead of up to C beats,
       which a port of exactly C beats cannot keep, because the leading
       port also holds the beats that arrive while the lagging beat
       reaches its head.
     - Low
     - Sections 4.2 and 4.6 state a lead of up to C - 5 beats without
       backpressure.
     - ``ru_ul/test_ru_ul_capacity.py``:
       ``test_skew_depth_less_head_latency``, ``test_skew_depth_less_four``,
       ``test_skew_depth_less_one``, ``test_skew_depth_plus_one`` (also at
       the medium size); ``ru_unit/align``: ``test_skew`` at both sizes
   * - RD-4
     - The specification did not say what the packet port does with the
       rest of a packet whose start it did not see, after a reset of the
       RU block alone, nor with the packet that its master cut off by a
       reset of its own.
     - Low
     - Section 6 states that the port has no start marker, reads the rest
       as a packet (a header that is not valid is counted in
       DL_BAD_HEADER, one that happens to be valid yields its section),
       and is in step again from the beat after that TLAST, and that a
       packet cut by the master joins the next one.
     - ``ru_sys_dl/test_ru_sys_dl.py``: ``test_ru_reset_in_traffic``,
       ``test_engine_reset_in_traffic``,
       ``test_ru_reset_rest_with_valid_header``;
       ``ru_sys_ul/test_ru_sys_ul.py``: ``test_sys_ru_reset_in_section``,
       ``test_sys_engine_reset_in_section``
   * - RD-5
     - The second expiry can meet, in one cycle, a marked beat of a later
       section at a blocking source's head, with no stated outcome.
     - Low
     - Section 5 states that the source is made absent and counted in both
       UL_LOST and UL_LATE, and that the beat stays at its head.
     - ``ru_unit/align``: ``test_mark_at_second_expiry``
   * - RD-6
     - Only the shipped and the small sizes were ever built, so three
       sources, 64-beat ports, other queue depths and counter widths, and
       enables that reset to 0 were never elaborated or run.
     - Low
     - A medium size (FHC_RU_CFG_MEDIUM) with a wrapper top of the same
       ports is linted and elaborated with the blocks and run with the
       RU suites that do not depend on the size.
     - ``ru_medium`` (70 tests of the register, uplink and downlink
       suites); ``make lint``, ``make elab``
   * - RD-7
     - A proof task whose selection left no assertion ended in PASS.
     - Low
     - The proof runner fails a task that checks no assertion, or no cover
       point in cover mode, as EMPTY.
     - ``make formal``
   * - RD-8
     - The mutants of the byte window (M105) and of the unpack unit's reset
       (M107) were killed only when every unit test ran to its limit of
       200,000 cycles, about 340 s each in a CI run.
     - Low
     - A short unit test with a phase limit of 4,000 cycles kills both in
       about a second.
     - ``ru_unit/unpack/test_ru_unpack_quick.py``; ``make mutants``
   * - RD-9
     - STATUS read a path idle one cycle before the sticky bit of the
       event that ended its work. A one-beat packet with a header cut to
       3 bytes, accepted in cycle T, read DL_IDLE 1 with BAD_HEADER 0 at
       T + 5. The same held at T + 6 for a count-0 header, at T + 5 for
       TKEEP not contiguous before the header, and at T + 5 with UL_IDLE
       and UL_INVALID for an uplink descriptor of shift 3. The idle bits
       passed one flop and the events two, and the units drop busy in the
       cycle they raise their last event.
     - Medium
     - A second idle stage delays only the rise. An idle bit rises two
       cycles after its path goes idle and still falls one cycle after it
       goes busy. Assertions tie each idle bit to the event register.
     - ``ru_regs/test_ru_idle_sweep.py``: reads at T + 0 to T + 14 for
       each of the four cases
   * - RD-10
     - After a reset of the RU block alone, an engine fed by the uplink
       output meets a tag jump of as many sections as the block had
       accepted and not yet started on the link. The specification only
       warned that this could exceed the engine's tag rule.
     - Low
     - Section 6 states what the integrator must do: reset the engine
       with the RU block, or keep the tag of the first section after the
       reset 0 to 7 ahead of the engine's next paired descriptor.
     - ``ru_sys_ul/test_ru_sys_ul.py``: ``test_sys_ru_reset_in_section``,
       whose masters keep that rule
