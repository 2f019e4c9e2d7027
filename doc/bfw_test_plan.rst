=====================================================
Reuss-FHC Beamforming Weight Applicator Test Plan
=====================================================

1 Testbench
===========

The applicator is verified by cocotb testbenches that drive the ports of
``fhc_bfw_top`` and check every output beat against the Python model in
``dv/model/bfw_model.py``. The model is written from the Reuss-FHC
Beamforming Weight Applicator Interface specification and never reads the
RTL. It works on transactions in exact integer arithmetic: the ingress part
pairs sections with descriptors and applies the framing rules to produce PRB
jobs, the weight part frames transfers and keeps every state of the beam
table, and the arithmetic part computes the 12 output beats of a job under
one table state. ``make test-model`` runs its self-tests.

The environment in ``dv/tb/bfw_env.py`` runs every agent on one cycle loop.
It has sources for the descriptor, sample and weight ports with idle gaps,
an output sink with seeded random TREADY, the APB master and a reset helper,
and it keeps the handshake signals of every cycle for the rate measurements.
A reset starts a new epoch. At the end of a test the model of each epoch is
built from the transfers that were accepted, and each output PRB must equal
its job under one table state. The state of a PRB may not be older than that
of the PRB before it, and must include every write whose last beat, and
every clear whose access phase, came before the PRB's last sample beat,
because no step of the PRB can issue before that beat and both events apply
at the first PRB boundary after their cycle (specification, Sections 6.2 and
6.3). An event in the same cycle as that beat may be included or not. The
state may not include an event that came later than L + 6 cycles before the
PRB's first output beat, because the first step precedes that beat by at
least L - 1 + D cycles (D = 7), an event it reads came at least two cycles
before that step, and the bound keeps two cycles in hand. A write that may
still have been staged when a CLEAR_BEAMS access took effect can be written
or discarded, and the counters accept both outcomes. A PRB that must include
such a write includes it or the clear, since a discarded write ends at the
boundary where the clear applies. Beats of an epoch that a reset cut short
must be a prefix of that epoch's expected beats. The counters are read over
APB and compared modulo 2^counter_w.

Two top-level suites of this plan run on both simulators. ``bfw_top`` uses
the shipped configuration (64 antennas). ``bfw_small`` wraps the top in
``tb_bfw_small.sv`` with ``FHC_BFW_CFG_SMALL`` (8 antennas) and 4-bit
counters, so that every counter wraps in a long run.

2 Features and tests
====================

The table below lists each feature or rule with its section of the
specification, the test that covers it and the cover point that shows it
was reached. Test names are given as module and function.

.. list-table::
   :header-rows: 1
   :widths: 34 10 36 20

   * - Feature or rule
     - Section
     - Test
     - Cover point
   * - Exact products at -32768 and 32767, the largest sums
     - 4
     - ``test_bfw_arith.test_arithmetic``
     - ``c_out_beat``
   * - Rounding ties to even, both parities of q, at every shift
     - 4
     - ``test_bfw_arith.test_arithmetic``
     - ``c_out_beat``
   * - Saturation of both signs, TUSER saturated bit and SATURATED count
     - 4, 2.5, 9.3
     - ``test_bfw_arith.test_arithmetic``, ``test_bfw_small.test_small_random``
     - ``c_out_saturated``
   * - Layer counts 1 to 16, zero samples
     - 2.3, 4
     - ``test_bfw_arith.test_arithmetic``, ``test_bfw_random.test_random_traffic``
     - ``c_prb_one_layer``, ``c_prb_max_layers``
   * - Unloaded beams give zero weights and are counted per PRB and layer
     - 6.4
     - ``test_bfw_arith.test_arithmetic``, ``test_bfw_small.test_small_random``
     - ``c_beam_unloaded``
   * - Output layout, TUSER fields, TLAST on the last beat of a section
     - 2.5
     - Every test
     - ``c_out_prb_end``, ``c_out_section_end``
   * - TVALID and the payload held until taken
     - 2.5
     - ``test_bfw_random.test_random_traffic``, ``test_bfw_small.test_small_random``
     - ``c_out_held``
   * - Section order, no PRB lost, repeated or reordered
     - 5.1
     - ``test_bfw_random.test_random_traffic``, ``test_bfw_random.test_longest_section``
     - ``c_prb_back_to_back``, ``c_out_back_to_back``
   * - One-PRB sections and a 273-PRB section
     - 5.1
     - ``test_bfw_random.test_longest_section``
     - ``c_out_section_end``
   * - One PRB every 32 cycles at L = 16, sample port taking a beat every
       cycle in the steady state
     - 5.2
     - ``test_bfw_rate.test_full_rate``
     - ``c_pass_back_to_back``, ``c_out_back_to_back``
   * - One PRB every max(2L, 12) cycles at L = 1, 6 and 8
     - 5.2
     - ``test_bfw_rate.test_reduced_layers``
     - ``c_out_back_to_back``
   * - One beam written a PRB adds at most one cycle to it
     - 5.2
     - ``test_bfw_rate.test_write_per_prb``
     - ``c_weight_last``
   * - Latency of at most 48 cycles at full load
     - 5.2
     - ``test_bfw_rate.test_full_rate``, ``test_bfw_rate.test_reduced_layers``
     - None
   * - Output backpressure reaching the sample port without loss
     - 5.3
     - ``test_bfw_random.test_random_traffic``
     - ``c_out_held_slots_full``, ``c_prb_slots_full``, ``c_iq_stalled``,
       ``c_iq_stalled_slots_full``
   * - Last step of a pass held until a result slot is free, all three
       slots in use
     - 5.2, 5.3
     - ``test_bfw_random.test_random_traffic``
     - ``c_credit_stall``, ``c_result_slots_full``
   * - Result sent straight to the output register with every slot empty,
       and queued behind an occupied slot
     - 5.2
     - ``test_bfw_rate.test_full_rate``, ``test_bfw_random.test_random_traffic``
     - ``c_result_bypass``, ``c_result_queued``
   * - Weights written at PRB boundaries, one table state for a PRB, old
       or new weights for a write to a beam in use
     - 5.1, 6.2
     - ``test_bfw_random.test_random_traffic``, ``test_bfw_rate.test_write_per_prb``
     - ``c_weight_written``, ``c_weight_written_job_waiting``,
       ``c_boundary_wait``
   * - Weight transfer framing and discards (an 8-antenna transfer is one
       beat)
     - 6.1
     - ``test_bfw_small.test_small_random``
     - ``c_weight_beat``, ``c_weight_discarded``, ``c_weight_stalled``
   * - CLEAR_BEAMS with weight transfers running
     - 6.3
     - ``test_bfw_small.test_small_random``
     - ``c_clear_applied``
   * - CLEAR_BEAMS meeting a staged beam and a partly received transfer,
       waiting for a PRB in progress, and written twice before it applies
     - 6.3
     - ``test_bfw_beams.test_clear_staged_beam``, ``test_bfw_beams.test_clear_edges``
     - ``c_clear_staged``, ``c_clear_partial_transfer``, ``c_clear_waits_prb``,
       ``c_clear_again``
   * - Every framing case of Section 7.1 and tag outcomes of Section 7.2 in
       random traffic
     - 7.1, 7.2
     - ``test_bfw_small.test_small_random``
     - ``c_iq_marked``, ``c_iq_last``, ``c_desc_dropped``, ``c_section_invalid``,
       ``c_section_short``, ``c_section_long``, ``c_orphan_desc``,
       ``c_orphan_section``, ``c_marked_in_section``, ``c_zero_fill``,
       ``c_discard_to_tlast``, ``c_discard_to_marked``
   * - Invalid and orphan sections of one beat, the marked beat carrying
       TLAST
     - 7.1, 7.2
     - ``test_bfw_one_beat.test_one_beat_discards``
     - ``c_section_invalid``, ``c_orphan_section``
   * - Descriptor queue and marked beats waiting for descriptors
     - 2.2, 7.1
     - ``test_bfw_random.test_random_traffic``, ``test_bfw_small.test_small_random``
     - ``c_desc_taken``, ``c_desc_stalled``, ``c_marked_waits_desc``
   * - CTRL.ENABLE clear: descriptors held and a marked beat waiting
     - 5.4
     - ``test_bfw_regs.test_enable``
     - ``c_desc_disabled``, ``c_marked_waits_enable``
   * - Reset in mid-traffic: outputs low in reset, nothing old after it,
       TREADYs high from the first edge, valid bits cleared
     - 8
     - ``test_bfw_reset.test_reset_in_traffic``, ``test_bfw_small.test_small_random``
     - ``c_reset_in_traffic``
   * - APB read in the first cycle after release returns the reset value
     - 8, 9.2
     - ``test_bfw_reset.test_reset_in_traffic``
     - ``c_apb_read``
   * - Discard until a marked beat after reset, counted as unmarked
     - 7.1, 8
     - ``test_bfw_reset.test_reset_in_traffic``, ``test_bfw_small.test_small_random``
     - ``c_unmarked``
   * - Reset with the descriptor queue full and the pending descriptor
       offered again or dropped, or ten descriptors queued up front: every
       later section meets its own descriptor or is an orphan section, no
       more sections discarded than descriptors lost, drain within 150
       cycles, and at most 7 descriptors taken beyond the started sections
     - 7.2, 8, 10
     - ``test_bfw_reset_window.test_reset_full_queue_again``,
       ``test_bfw_reset_window.test_reset_full_queue_drop``,
       ``test_bfw_reset_window.test_reset_full_queue_front``
     - ``c_reset_in_traffic``, ``c_orphan_section``, ``c_desc_stalled``
   * - Unmapped addresses answered with PSLVERR, interrupt from an enabled
       sticky bit
     - 2.6, 9.2
     - ``test_bfw_regs.test_unmapped_and_read_only``, ``test_bfw_regs.test_sticky_and_irq``
     - ``c_apb_error``, ``c_apb_write``, ``c_irq``
   * - Every counter, and its wrap at the counter width
     - 9.3, 10
     - ``test_bfw_small.test_small_random``
     - None

3 Measured figures
==================

The rate tests print each measured figure on a line of its own, of the
form ``figure: NAME VALUE``, and assert it against the target of the
specification, Section 5.2. The figures are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Name
     - Measurement
   * - ``prb_period_l16_cycles``
     - Mean cycles between the first output beats of steady PRBs at L = 16
   * - ``sample_beats_per_cycle_l16``, ``sample_stall_cycles_l16``
     - Sample beats taken a cycle, and cycles with TVALID high and TREADY
       low, over the same PRBs
   * - ``prb_period_l1_cycles``, ``prb_period_l6_cycles``,
       ``prb_period_l8_cycles``
     - Mean PRB period at L = 1, 6 and 8
   * - ``prb_period_l16_write_per_prb_cycles``
     - Mean PRB period at L = 16 with one beam written in every PRB period
   * - ``latency_l16_max_cycles`` and the same at L = 1, 6 and 8
     - Largest count of cycles from a PRB's last sample beat taken to its
       first output beat valid

The longest single period is printed next to each mean. The first four and
the last two PRBs of a run are left out of the steady state.

4 Unit suites and error, beam-table and register tests
======================================================

The suites below add the unit testbenches of the lane and the sequencer,
and top-level tests of the error cases, the beam table and the registers.
``bfw_errors`` checks every good section against explicit expected rows
as well as the model, and checks exact counter and sticky values. The lane
testbench compares every result with its own integer arithmetic written
from Section 4, and the sequencer testbench runs Python models of the PRB
buffer, the beam table and the egress around the unit.

.. list-table::
   :header-rows: 1
   :widths: 50 14 36

   * - Feature or rule
     - Section
     - Test
   * - Descriptor with layers 0 or count 0 dropped at the queue head, takes no section, counted DROPPED
     - 3.2, 7.1
     - ``test_bfw_framing.test_descriptor_errors``
   * - BFW-4: L 0 with start + count 300, L 20 with count 0, L 0 and count 0 (dropped); L 17 with a valid count (invalid)
     - 3.2, 7.1
     - ``test_bfw_framing.test_descriptor_errors``
   * - Invalid descriptor (L > 16, start + count > 273) pairs and its section is discarded to TLAST or the next mark, counted INVALID; start + count = 273 is valid
     - 3.2, 7.1
     - ``test_bfw_framing.test_descriptor_errors``
   * - TLAST early (mid-layer, at a PRB boundary, one beat short, on the marked beat): zero fill to prb_count, counted SHORT
     - 7.1
     - ``test_bfw_framing.test_sample_framing``
   * - BFW-2: count 4, L 2, beats 0 to 7 without TLAST then a mark; same mark mid-PRB and mid-layer: zero fill, TLAST on the last PRB
     - 7.1
     - ``test_bfw_framing.test_sample_framing``
   * - TLAST missing: close after prb_count, discard to TLAST or next mark, counted LONG once
     - 7.1
     - ``test_bfw_framing.test_sample_framing``
   * - Unmarked beats where a section should start: discarded, counted per beat
     - 7.1
     - ``test_bfw_framing.test_sample_framing``
   * - Samples before their descriptor: the mark waits (TREADY low)
     - 5.3, 7.1
     - ``test_bfw_framing.test_sample_framing``
   * - Good sections after each error arrive whole
     - 5.1
     - ``all of test_bfw_framing``
   * - Tag distance 1 to 7 (1, 3, 7 lost sections): ORPHAN_DESC
     - 7.2
     - ``test_bfw_framing.test_section_tags``
   * - Tag distance 8 to 15 (1 and 8 lost descriptors, mixed case): ORPHAN_SEC
     - 7.2
     - ``test_bfw_framing.test_section_tags``
   * - Discard until a mark after reset, counted UNMARKED per beat
     - 7.1, 8
     - ``test_bfw_framing.test_discard_after_reset``
   * - Weight transfer errors: TUSER change (mid and last beat), early TLAST, missing TLAST (with extra beats, and running into a good transfer that is swallowed), each followed by a good transfer of the same beam; nothing of a bad transfer written
     - 6.1
     - ``test_bfw_beams.test_transfer_errors``
   * - BFW-3: beam staged while a PRB runs, CLEAR_BEAMS before its boundary: discarded and counted, unloaded after; second clear has no further effect; TREADY low until the clear applies
     - 6.3
     - ``test_bfw_beams.test_clear_staged_beam``
   * - Transfers ending 3 cycles before to 3 cycles after a CLEAR_BEAMS access phase, sequencer idle and held inside a PRB
     - 6.3
     - ``test_bfw_beams.test_clear_edges``
   * - Two transfers to one beam: the later holds
     - 6.1
     - ``test_bfw_beams.test_two_transfers``
   * - Writes to beams in use: one table state per PRB, old or new
     - 5.1, 6.2
     - ``test_bfw_beams.test_writes_in_use``
   * - BFW-5: one PRB, L 1, unloaded beam counts UNLOADED 1; once per PRB and layer
     - 4, 6.4
     - ``test_bfw_beams.test_unloaded_count``
   * - ID, VERSION, CONFIG, reset values of every register, address bits 1:0 ignored
     - 9.1, 9.2
     - ``test_bfw_regs.test_map_and_reset``
   * - One wait state on every read, none on writes
     - 2.6
     - ``every test of test_bfw_regs (Access helper)``
   * - Unmapped addresses (including aliases of mapped offsets in the low bits): PSLVERR, read 0, no effect
     - 2.6, 9.1
     - ``test_bfw_regs.test_unmapped_and_read_only``
   * - Writes to read-only registers ignored without error
     - 2.6
     - ``test_bfw_regs.test_unmapped_and_read_only``
   * - PSTRB byte writes (IRQ_ENABLE, CTRL, STATUS W1C), unlisted bits read 0, command bits read 0
     - 2.6, 9.2
     - ``test_bfw_regs.test_byte_strobes``
   * - Each of the ten sticky bits and its counter, IRQ_ENABLE per bit, irq, W1C of other bits and own bit, sticky timing
     - 9.2, 9.3
     - ``test_bfw_regs.test_sticky_and_irq``
   * - Sticky set and W1C in one cycle: bit stays set
     - 9.3
     - ``test_bfw_regs.test_set_and_clear_together``
   * - STATS_CLEAR zeroes counters, leaves sticky bits; clear in mid-stream
     - 9.3
     - ``test_bfw_regs.test_stats_clear``
   * - CTRL.ENABLE clear: no descriptor taken, no section starts, section in progress completes, weights taken
     - 5.4
     - ``test_bfw_regs.test_enable``
   * - STATUS.IDLE low with a descriptor queued, a partial weight transfer, a section open, an output beat waiting; high after drain and while waiting for a mark after reset
     - 9.2
     - ``test_bfw_regs.test_idle``
   * - Lane arithmetic: full-scale products every L and shift, ties at every shift both parities, saturation edges, random passes, gaps, back to back, reset mid-pass, constant latency MAC_DEPTH - 2
     - 4, lane ports
     - ``test_bfw_lane`` (6 tests)
   * - Sequencer steps, release, boundaries, credits, rslot order, stalls, no-bubble, 2L cycles, max(2L, 12) per PRB (BFW-1 at unit level), reset
     - 5.2, 6.2, sequencer ports
     - ``test_bfw_sequencer`` (7 tests)
   * - Sticky bit and irq of a sample event whose beat waits behind a zero fill or full PRB slots: low through the beat's transfer, high within four cycles with TREADY high, and TREADY low while the beat waits
     - 5.3, 9.2
     - ``test_bfw_probe_events.test_unmarked_behind_fill``, ``test_bfw_probe_events.test_short_behind_full_slots``
   * - The same for each of the six sample events under 50% random output backpressure, the beat held behind a zero fill, behind a marked beat waiting for a PRB slot or among beats waiting for one, and the event's beat named by the model
     - 5.3, 9.2
     - ``test_bfw_probe_events.test_events_under_backpressure``
   * - Every queue full with the output held, PRB limit 273 and 274, L = 1, full-scale saturation
     - 3.2, 5.3
     - ``test_bfw_probe_edges.test_full_queues_held_output``
   * - CTRL.ENABLE cleared mid-PRB, during a zero fill, during a discard and with a marked beat waiting
     - 5.4
     - ``test_bfw_probe_edges.test_enable_at_each_point``
   * - STATUS.IDLE never 1 while work is in flight
     - 9.2
     - ``test_bfw_probe_edges.test_idle_in_flight``, ``test_bfw_idle_window.test_idle_through_prb``
   * - CLEAR_BEAMS swept against a weight write and a PRB arrival
     - 6.3
     - ``test_bfw_probe_edges.test_clear_meets_write_and_start``
   * - PRB rate and latency at 2 to 5 layers
     - 5.2
     - ``test_bfw_probe_rate.test_latency_mid_layers``
   * - Invalid and orphan sections of one beat with TLAST on the mark
     - 7.1, 7.2
     - ``test_bfw_one_beat.test_one_beat_discards``
   * - Beam IDs at and above the beam count at 40 beams (descriptor and weight transfer)
     - 3.2, 6.1
     - ``test_bfw_beam_limit.test_beam_limit``
   * - Netlist from X: every control output known and at its reset value, ID read in the first cycle after reset, short traffic against the model
     - 8
     - ``bfw_gls``: ``test_reset_from_x``, ``test_traffic``
   * - A beam in use rewritten once a PRB for 320 PRBs at L = 16 and L = 1, with the output ready and under 50% random backpressure: every PRB equal over both passes to exactly one allowed table, a mix failing; counters exact
     - 5.1, 6.2
     - ``test_bfw_table_race.test_rewrite_every_prb_l16``, ``test_rewrite_every_prb_l16_backpressure``, ``test_rewrite_every_prb_l1``, ``test_rewrite_every_prb_l1_backpressure``
   * - Beams in use rewritten every few cycles at 8 antennas, last beats 1 to 7 cycles before the last sample beats of PRBs: every PRB on a table that the write timing allows; the epoch recorded for the model self-tests
     - 6.2
     - ``test_bfw_small_rewrite.test_small_rewrite_near_boundaries``
   * - The scoreboard refuses each PRB of that recorded epoch that is given the table before a write whose last beat came 1 to 7 cycles before its last sample beat
     - 6.2
     - ``test_bfw_model.test_recorded_output_older_table_refused`` (model self-test)
   * - A transfer's last beat from 3 cycles before to 3 after a CLEAR_BEAMS access phase, each placement after a reset with an IRQ_ENABLE write in the first cycle after it, the sequencer idle and held inside a PRB: outcome, TREADY low from the cycle after the access phase, every counter, sticky bits, irq and the table read by the next PRBs
     - 6.3, 8
     - ``test_bfw_table_race.test_clear_sweep_idle``, ``test_bfw_table_race.test_clear_sweep_held``

The probe tests are in ``bfw_probe``, the one-beat test in ``bfw_cover``,
the beam-limit and idle tests in ``bfw_mutant_kill`` (with a testbench at 40
beams), the table race tests in ``bfw_table``, and the netlist tests in
``bfw_gls``, which ``make gls TOP=fhc_bfw_small`` runs.

The rewrite tests bound the table of each PRB as the scoreboard of
Section 1 does, and take the bounds from the model. A PRB whose bounds allow
more than one table must equal exactly one of them over all 12 beats. The
weight source queues a transfer only after s_axis_bfw_tready shows the
last one written, so that the last beats fall at every phase of the PRB
stream and not just after a boundary.

The clear sweep expects the outcomes below for a last beat n cycles from
the access phase. With the sequencer idle every cycle is a PRB boundary,
so a beam whose last beat comes before the access phase is written in a
cycle before the clear applies. Held inside a PRB, no boundary comes before
the hold ends.

==========  ==================================  ==================================
n           Sequencer idle                      Sequencer held inside a PRB
==========  ==================================  ==================================
-3 to -1    Written, then cleared               Discarded
0           Discarded                           Discarded
1 to 3      Held by TREADY, written after       Held by TREADY, written after
            the clear                           the clear
==========  ==================================  ==================================
