========================================================
Reuss-FHC RU Decompressor and Uplink Combiner Test Plan
========================================================

1 Testbench
===========

The RU block is verified by cocotb testbenches that drive the ports of
``fhc_ru_top`` and check every output beat against the Python model in
``dv/model/ru_model.py``. The model is written from the Reuss-FHC RU
Decompressor and Uplink Combiner Interface specification and never reads
the RTL. It has two halves that share only the configuration and the reset.

The downlink half (``ru_dl_model.py``) takes the packet beats as accepted
and applies the packet framing, the checks of Section 3.5, the sequence
numbers and the expansion of every method, and yields the expected PRBs,
one outcome per packet and the counter events. The uplink half
(``ru_ul_model.py``) takes the descriptors, the source beats and the
CTRL.WINDOW writes as accepted and replays them under four timing corners,
because the specification bounds the head latency, the window expiry and
the output latency without fixing them. It reports the output that every
corner agrees on, the range of each counter over the corners, and every
disagreement. A top-level test fails when the corners disagree, so a
stimulus must keep each late source clear of the window boundary, except
in the one test that sweeps across it (Section 2.2). The model's own
self-tests are run by ``make test-model``.

The environments in ``dv/tb/ru_dl_env.py`` and ``dv/tb/ru_ul_env.py`` run
every agent on one cycle loop. They hold masters for the packet,
descriptor and source ports with idle gaps, output sinks with seeded random
TREADY that check a presented beat stays valid and stable, the APB master
and a reset helper. A reset starts a new epoch. At the end of a test the
model of each epoch is built from the transfers that were accepted, every
output beat is compared in order, the beats of an epoch cut by a reset must
be a prefix of its expected beats, and the counters, the sticky bits and
irq are read over APB and compared modulo 2^counter_w.

The configuration of the top level is named by its suite, in the setting
``FHC_RU_CFG`` of ``suite.json`` (``DEFAULT``, ``SMALL`` or ``MEDIUM``,
``DEFAULT`` when the suite names none). Both environments build the model
from it, so the source count, the FIFO depth C, the queue depth, the
counter width and the reset values of CTRL follow the build, and the tests
take their masks, skews and expected register values from it. Where the
build clears the enables at reset, the environment sets both after the
first reset, and a test sets them again after a reset that it follows with
traffic. The write is checked every time: the packet and descriptor TREADY
low before it, no PSLVERR, CTRL read back, and both TREADY high two cycles
after it.

The suites of this plan are listed below. Every suite runs on both
simulators with the fixed seed of ``dv/run_tests.py``.

=====================  ===================================================
Suite                  Testbench
=====================  ===================================================
``ru_dl``              Downlink of ``fhc_ru_top``, shipped configuration
``ru_ul``              Uplink of ``fhc_ru_top``, shipped configuration
``ru_regs``            Registers, idle bits and reset of ``fhc_ru_top``
``ru_regs/small``      Registers of ``FHC_RU_CFG_SMALL`` in a wrapper
``ru_small``           Uplink and counters of ``FHC_RU_CFG_SMALL``
``ru_sys_dl``          The engine's egress feeding the RU packet port
``ru_sys_ul``          The RU uplink output feeding the engine
``ru_unit/unpack``     Unpack unit against a cut model of its own
``ru_unit/align``      Source ports and aligner against a cycle model of
                       their own, shipped and small configurations
``ru_cover``           Top-level tests written for cover points that the
                       other suites did not reach
``ru_medium``          The modules of ``ru_regs``, ``ru_ul`` and ``ru_dl``
                       against ``FHC_RU_CFG_MEDIUM`` through
                       ``fhc_ru_medium``, and its reset values
=====================  ===================================================

1.1 Medium size
---------------

The suite ``ru_medium`` takes its modules from the folders of ``ru_regs``,
``ru_ul`` and ``ru_dl``, and runs their tests at the medium size. Its own modules check the reset values and UL_BEATS wrapping
at 16 bits after 66,066 beats. The tests that change with the size are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - At the medium size
   * - ``test_ru_ul_rate.test_skew_below_fifo_depth``,
       ``test_skew_beyond_fifo_depth``
     - Skews of C * 100 / 128 and C * 200 / 128 cycles, 50 and 100,
       either side of C - 5 = 59
   * - ``test_ru_ul_capacity`` tests
     - C = 64 read in CONFIG.FIFO_DEPTH, leads of 59, 63 and 65 beats,
       and a queue of 6 filled with 9 descriptors offered
   * - ``test_ru_ul_review.test_ru1_link_down``, ``test_ru2_dead_source``
       and ``test_ru5_skew_600``
     - The dead or late source is source 2, and the wait is checked
       against the WINDOW reset value of 300
   * - ``test_ru_ul_review.test_ru5_skew_200``
     - The skew stays 200 cycles, below the WINDOW of 300
   * - ``test_ru_ul_errors.test_invalid_descriptors``
     - Adds a mask with bit 3 set, which names a source that is not built
   * - ``test_ru_ul_errors.test_ul_enable_cleared_with_queue``
     - The six queued descriptors fill the queue of 6
   * - ``test_ru_ul_window`` babble tests
     - Source 0 carries the sections, source 1 sends junk and source 2
       the stale section. ``test_babble_window_max`` counts 66,929
       unmarked beats, so UL_UNMARKED[1] wraps at 16 bits
   * - ``test_ru_regs.test_unmapped_addresses``
     - Adds every per-source counter of source 3, which is not built
   * - Reset tests of the three suites
     - An access starts in the first cycle after the release, CTRL reads
       0x012C0000, and the enables are written again before the traffic
       that follows. ``test_enables_after_reset_in_traffic`` checks that
       the descriptor and packet ports hold their transfers for 60 cycles
       until then

The modules ``test_ru_ul_lost_expiry`` and ``test_ru_ul_stale_babble``
of ``ru_ul`` are not run at the medium size. The first fills every port to
C beats before its descriptors and places the arrival of a marked beat
from the refills of 128-beat ports, and one test of the second masks four
sources. Both time out at the medium size waiting for traffic that the
smaller ports never take.

The suites ``ru_regs/small`` and ``ru_small`` are not run at the medium
size, because their tests are the 4-bit counter wraps and the 2-source
register map of the small size. ``ru_cover``, ``ru_sys_dl``,
``ru_sys_ul`` and the unit suites keep the shipped configuration.

2 Features and tests
====================

The tables below list each feature or rule with its section of the
specification, the test that covers it and the cover points that show it
was reached. Tests are given as module and function.

2.1 Downlink
------------

The downlink features are listed below.

.. list-table::
   :header-rows: 1
   :widths: 32 8 36 24

   * - Feature or rule
     - Section
     - Test
     - Cover point
   * - Every defined header byte expanded bit for bit, modulation at small
       and large steps
     - 3.1, 3.2
     - ``test_ru_dl_methods.test_every_method_and_parameter``
     - ``c_method_pass`` to ``c_method_mod``, ``c_bfp_exponent_0``,
       ``c_bfp_exponent_9``, ``c_mulaw_shift_0``, ``c_mulaw_shift_15``,
       ``c_mod_bits_1``, ``c_mod_bits_5``
   * - Mu-law ties at every shift of both widths
     - 3.2
     - ``test_ru_dl_methods.test_mulaw_ties_every_shift``
     - ``c_mulaw_shift_15``
   * - BFP at exponent 9 with extreme mantissas, which saturate without a
       count
     - 3.2
     - ``test_ru_dl_methods.test_bfp_exponent_nine``
     - ``c_bfp_exponent_9``
   * - Saturated modulation records counted in DL_SATURATED
     - 3.2, 7.3
     - ``test_ru_dl_methods.test_modulation_k5_large_steps``
     - ``c_dl_saturated``
   * - Records of every size at every byte offset, partial and empty beats
       inside packets
     - 2.2
     - ``test_ru_dl_methods.test_records_at_every_byte_offset``,
       ``test_ru_dl_methods.test_flush_partial_beats``,
       ``test_ru_sys_dl.test_engine_flush_partial_beats``
     - ``c_pkt_partial_inside``, ``c_pkt_empty_beat``
   * - One-PRB sections at PRB 0 and 272, 273-PRB sections
     - 3.3
     - ``test_ru_dl_methods.test_one_and_273_prb_sections``
     - ``c_section_one_prb``, ``c_section_at_limit``,
       ``c_section_max_length``
   * - The engine's traffic classes, and every RU sample equal to the
       engine's inline result
     - 1, 3.1
     - ``test_ru_dl_methods.test_engine_traffic_classes``,
       ``test_ru_sys_dl.test_engine_traffic_classes``
     - ``c_pkt_beat``, ``c_pkt_last``
   * - Output beat order, TUSER fields, mark and TLAST, a held beat kept
       stable
     - 2.3, 3.3
     - Every downlink test (output sink)
     - ``c_dl_out_held``, ``c_dl_section_end``
   * - One output beat a cycle for every mix, eight 4-byte records in a
       beat
     - 3.4
     - ``test_ru_dl_rate.test_full_rate_every_mix``,
       ``test_ru_dl_methods.test_eight_records_in_one_beat``
     - ``c_dl_out_back_to_back``, ``c_items_full_rate``
   * - First beat of every record within 24 cycles (RU-4)
     - 3.4
     - ``test_ru_dl_rate.test_ru4_latency_every_record``
     - None
   * - Byte window full, output FIFO full under backpressure, credits
       exhausted, several packets in the window
     - 3.4
     - ``test_ru_dl_methods.test_every_method_and_parameter``,
       ``test_ru_dl_random.test_random_mix``
     - ``c_pkt_window_full``, ``c_dl_out_held_full``,
       ``c_dl_credits_out``, ``c_window_packets_queued``
   * - Header with prb_count 0 or beyond PRB 273, header cut short, packet
       with no byte
     - 3.5
     - ``test_ru_dl_errors.test_bad_headers``
     - ``c_header_count_zero``, ``c_header_range_over``, ``c_header_cut``
   * - Every undefined header byte and modulation with step 0, at the
       first or a later record, zero fill to the section's end
     - 3.5
     - ``test_ru_dl_errors.test_undefined_records``
     - ``c_record_bad_method``, ``c_record_bad_param``,
       ``c_record_mod_step_zero``, ``c_record_bad_first``,
       ``c_record_bad_later``, ``c_fill_prb``
   * - Short packets after the header, on a record's header byte, inside
       a record and at a record boundary
     - 3.5
     - ``test_ru_dl_errors.test_short_packets``
     - ``c_packet_short_partial``, ``c_packet_short_at_record``,
       ``c_packet_short_first``, ``c_fill_waits_credit``,
       ``c_header_waits_fill``
   * - Long packets, with the extra bytes in the last record's beat or
       arriving after the section is complete
     - 3.5
     - ``test_ru_dl_errors.test_long_packets``,
       ``test_ru_cover_dl.test_long_after_tail``
     - ``c_packet_long_at_record``, ``c_packet_long_later``,
       ``c_tail_waits``, ``c_discard_waits``
   * - TKEEP not contiguous in the header, among the records, after the
       last record and after another error
     - 3.5
     - ``test_ru_dl_errors.test_tkeep_not_contiguous``
     - ``c_header_tkeep``, ``c_tkeep_in_section``,
       ``c_tkeep_after_section``
   * - Sequence numbers of the first header of a stream, gaps, the wrap
       from 1023 and bad headers in between
     - 3.3
     - ``test_ru_dl_errors.test_sequence_gaps``
     - ``c_seq_first``, ``c_seq_next``, ``c_seq_wrap``, ``c_seq_gap``
   * - DL_ENABLE cleared in a packet and in a discard, and between packets
     - 3.6
     - ``test_ru_dl_errors.test_dl_enable_mid_packet``,
       ``test_ru_regs.test_enable_bits_drive_the_ports``
     - ``c_pkt_held_disabled``, ``c_pkt_ends_disabled``
   * - Reset in a packet, in a header and with output beats held
     - 6
     - ``test_ru_dl_errors.test_reset_mid_traffic``,
       ``test_ru_idle_reset.test_reset_rules``
     - ``c_reset_in_packet``
   * - The engine's packets with the RU block alone reset after a first
       beat, a later beat, before a last beat and between packets, and a
       rest that starts with a valid section header
     - 6
     - ``test_ru_sys_dl.test_ru_reset_in_traffic``,
       ``test_ru_sys_dl.test_ru_reset_rest_with_valid_header``
     - None
   * - The engine alone reset at the same four points of its packets, so
       that the RU block joins a cut packet with the next one
     - 6
     - ``test_ru_sys_dl.test_engine_reset_in_traffic``
     - None
   * - Every case above mixed at random
     - 3
     - ``test_ru_dl_random.test_random_mix``
     - None

2.2 Uplink
----------

The uplink features are listed below.

.. list-table::
   :header-rows: 1
   :widths: 32 8 36 24

   * - Feature or rule
     - Section
     - Test
     - Cover point
   * - Descriptors that are not valid (mask 0, mask bits above the source
       count, prb_count 0, range beyond PRB 273, shift 3), and the valid
       edges at PRB 272, 273 PRBs and reserved bits set
     - 4.1
     - ``test_ru_ul_errors.test_invalid_descriptors``,
       ``test_ru_small.test_small_uplink_counter_wrap``
     - ``c_desc_mask_zero``, ``c_desc_mask_unbuilt``,
       ``c_desc_count_zero``, ``c_desc_range_over``,
       ``c_desc_shift_over``, ``c_desc_at_limit``,
       ``c_desc_reserved_set``, ``c_desc_dropped``
   * - Descriptor queue full, TREADY low, sections in order
     - 4.1
     - ``test_ru_small.test_small_queue_full``,
       ``test_ru_ul_capacity.test_descriptor_queue_depth``
     - ``c_desc_taken``, ``c_desc_queue_full``
   * - Lost, stale and unmarked source sections, short by TLAST and by a
       mark, long through TLAST and to a mark
     - 4.3
     - ``test_ru_ul_errors.test_framing_errors``,
       ``test_ru_ul_random.test_random_traffic``
     - ``c_paired``, ``c_lost``, ``c_stale``, ``c_unmarked``,
       ``c_short_by_last``, ``c_short_by_mark``, ``c_long``,
       ``c_discard_to_last``, ``c_discard_to_mark``,
       ``c_discard_past_section``, ``c_outside_mask_kept``
   * - Stale section of one marked beat with TLAST
     - 4.3
     - ``test_ru_cover_ul.test_one_beat_stale``
     - ``c_stale_one_beat``
   * - Sum of one to four sources, ties to even, saturation of both signs
       at shifts 0 and 1, full scale at shift 2
     - 4.5
     - ``test_ru_ul_errors.test_arithmetic``,
       ``test_ru_cover_ul.test_full_scale_every_shift``
     - ``c_all_sources_add``, ``c_round_tie_up``, ``c_round_tie_down``,
       ``c_ul_saturated_shift_0``, ``c_ul_saturated_shift_1``,
       ``c_ul_extreme_shift_2``
   * - Masked sources silent with other traffic waiting, and masked
       sources stopping in mid-section (RU-1)
     - 4.4
     - ``test_ru_ul_review.test_ru1_link_down``,
       ``test_ru_ul_review.test_ru1_sources_stop_mid_section``
     - ``c_window_counts``, ``c_window_expiry``,
       ``c_expiry_masked_silent``, ``c_fill_beat``, ``c_zero_section``
   * - WINDOW of 0 acting as 1
     - 4.4
     - ``test_ru_cover_ul.test_window_zero``
     - ``c_window_zero``
   * - CTRL.WINDOW written during a count, lowered below it and raised
     - 5
     - ``test_ru_ul_errors.test_window_write_during_count``
     - ``c_window_written_in_count``, ``c_window_below_count``
   * - Expiry in the cycle a late beat reaches the head, swept across the
       boundary, with the output matching one timing corner of the model
     - 5
     - ``test_ru_cover_ul.test_expiry_at_head_arrival``
     - ``c_expiry_head_arrives``
   * - A late section after its section is complete, expiry during a stale
       discard
     - 4.4, 5
     - ``test_ru_ul_errors.test_late_source``
     - ``c_expiry_in_stale_discard``
   * - An absent source discarding its own section while it is active,
       and stopping at another marked beat
     - 4.4
     - ``test_ru_cover_ul.test_absent_source_discards``,
       ``test_ru_ul_review.test_ru1_sources_stop_mid_section``
     - ``c_absent_discards``, ``c_absent_stops_at_mark``
   * - Absence that persists for a dead source, and its end (RU-2)
     - 4.4
     - ``test_ru_ul_review.test_ru2_dead_source``,
       ``test_ru_cover_ul.test_window_zero``
     - ``c_persist_absent``, ``c_persist_ends``
   * - Sixteen zero sections at full length with consecutive tags,
       directly and through the engine (RU-3)
     - 4.1, 4.4
     - ``test_ru_ul_review.test_ru3_sixteen_lost_sections``,
       ``test_ru_ul_review.test_ru3_sixteen_absent_by_window``,
       ``test_ru_sys_ul.test_sys_sixteen_zero_sections``
     - ``c_zero_section``
   * - One beat a cycle across section boundaries for 1-PRB, 273-PRB and
       mixed sections, latency of at most 16 cycles
     - 4.6
     - ``test_ru_ul_rate.test_rate_one_prb_sections``,
       ``test_ru_ul_rate.test_rate_273_prb_sections``,
       ``test_ru_ul_rate.test_rate_mixed_lengths``
     - ``c_sections_back_to_back``
   * - Skew below and beyond the FIFO depth and beyond WINDOW (RU-5)
     - 4.2, 4.6
     - ``test_ru_ul_rate.test_skew_below_fifo_depth``,
       ``test_ru_ul_rate.test_skew_beyond_fifo_depth``,
       ``test_ru_small.test_small_skew_within_fifo``,
       ``test_ru_small.test_small_skew_beyond_fifo``,
       ``test_ru_ul_review.test_ru5_skew_200``,
       ``test_ru_ul_review.test_ru5_skew_600``
     - ``c_src_fifo_full``
   * - A source port takes exactly C beats with no section active and
       with its section held by a silent masked source. A lead of C - 5
       beats at one beat a cycle causes no backpressure, and leads of
       C - 4, C - 1 and C + 1 beats hold the leading source only
     - 4.2, 4.6
     - ``test_ru_ul_capacity.test_capacity_no_section``,
       ``test_ru_ul_capacity.test_capacity_masked_source_waiting``,
       ``test_ru_ul_capacity.test_skew_depth_less_head_latency``,
       ``test_ru_ul_capacity.test_skew_depth_less_four``,
       ``test_ru_ul_capacity.test_skew_depth_less_one``,
       ``test_ru_ul_capacity.test_skew_depth_plus_one``
     - ``c_src_fifo_full``
   * - WINDOW of 0 and 1 with a source stopping in mid-section, held by
       persistence and 12 cycles behind, WINDOW of 65535 with a source
       3000 cycles behind, and lowered during a count below and above it
     - 4.4, 5
     - ``test_ru_ul_window.test_window_zero``,
       ``test_ru_ul_window.test_window_one``,
       ``test_ru_ul_window.test_window_max_late_source_pairs``,
       ``test_ru_ul_window.test_window_max_written_down``
     - ``c_window_zero``, ``c_window_written_in_count``,
       ``c_window_below_count``
   * - Second expiry against unmarked beats without a pause and a
       273-PRB stale section followed by unmarked beats, at WINDOW 16,
       512 and 65535, with the wait for each output beat bounded by the
       second expiry
     - 4.4, 4.6
     - ``test_ru_ul_window.test_babble_window_512``,
       ``test_ru_ul_window.test_babble_small_window``,
       ``test_ru_ul_window.test_babble_window_max``
     - ``c_window_expiry``, ``c_second_expiry``,
       ``c_second_expiry_head_beat``, ``c_absent_junk_counted``
   * - Second expiry while a masked source sends back-to-back 273-PRB
       stale sections, at WINDOW 16 and 512. The stale discard goes on
       after the source is made absent, in a section outside its mask and
       with no section active, and ends at TLAST or at a mark that stays
       at the head. The source's own later section pairs. Also with
       source 0 babbling under mask 0xF, and under output backpressure
     - 4.2 to 4.4, 5, 7.3
     - ``test_ru_ul_stale_babble`` (seven tests)
     - ``c_second_expiry_in_stale_discard``
   * - A late source whose stale section drains before the second expiry
       pairs, and one whose marked beat comes after it is absent and its
       own section is discarded without a count
     - 4.4, 5
     - ``test_ru_ul_window.test_stale_drains_before_second_expiry_512``,
       ``test_ru_ul_window.test_stale_drains_before_second_expiry_small``,
       ``test_ru_ul_window.test_own_mark_after_second_expiry_512``,
       ``test_ru_ul_window.test_own_mark_after_second_expiry_small``
     - ``c_window_expiry``
   * - A marked beat of a later section reaching the head of a source
       that discards unmarked beats, in each cycle from 3 before to 3
       after the second expiry, at WINDOW 16 (d of 1) and 512 (d of
       32767). It is lost before the expiry, lost and late in the expiry
       cycle and late after it, and waits for its own section
     - 4.3, 4.4, 5
     - ``test_ru_ul_lost_expiry.test_lost_beat_at_second_expiry_window_16``,
       ``test_ru_ul_lost_expiry.test_lost_beat_at_second_expiry_window_512``
     - ``c_lost``, ``c_window_expiry``
   * - An absent source discarding the tail of its paired section without
       a count and the unmarked beats after its TLAST with one
     - 4.4, 7.3
     - ``test_ru_ul_window.test_absent_tail_and_junk``
     - ``c_absent_discards``, ``c_absent_own_section``
   * - Reset while a section counts towards its second expiry, with
       WINDOW written in the first cycle after it and the persistence of
       an absent source ended by it
     - 4.4, 6
     - ``test_ru_ul_window.test_reset_in_second_expiry_count``
     - ``c_reset_in_section``
   * - Output backpressure with the output FIFO full, credits exhausted
     - 4.6
     - ``test_ru_ul_random.test_random_traffic``,
       ``test_ru_ul_reset.test_reset_in_traffic``
     - ``c_ul_out_held``, ``c_ul_out_held_full``, ``c_ul_credits_out``,
       ``c_ul_section_end``
   * - UL_ENABLE cleared with six descriptors queued
     - 4.7, 5
     - ``test_ru_ul_errors.test_ul_enable_cleared_with_queue``
     - ``c_desc_held_disabled``, ``c_ul_disabled_queued``
   * - Reset with descriptors queued, sources in mid-section and an output
       beat waiting
     - 6
     - ``test_ru_ul_reset.test_reset_in_traffic``
     - ``c_reset_in_section``
   * - Descriptor and packet ports after a reset in traffic, taking
       transfers at once with their enables set at reset and holding
       TREADY low with them clear until the enables are written
     - 6, 7.2
     - ``test_ru_ul_reset.test_enables_after_reset_in_traffic``
     - ``c_reset_in_section``
   * - The uplink output compressed by the engine, with skew, gaps and
       framing errors
     - 2.6
     - ``test_ru_sys_ul.test_sys_uplink_compressed``
     - None
   * - The RU block alone and the engine alone reset after a marked
       beat, a later beat, the last beat but one and a last beat of an
       uplink section
     - 6
     - ``test_ru_sys_ul.test_sys_ru_reset_in_section``,
       ``test_ru_sys_ul.test_sys_engine_reset_in_section``
     - None
   * - Every case above mixed at random
     - 4
     - ``test_ru_ul_random.test_random_traffic``
     - None

2.3 Registers, idle and reset
-----------------------------

The register features are listed below.

.. list-table::
   :header-rows: 1
   :widths: 32 8 36 24

   * - Feature or rule
     - Section
     - Test
     - Cover point
   * - Reset values, ID, VERSION and CONFIG of both builds, address bits
       1:0 ignored, wait states
     - 2.7, 7.1
     - ``test_ru_regs.test_reset_values``,
       ``test_ru_regs_small.test_small_reset_values_and_absent_sources``
     - ``c_apb_read``, ``c_apb_counter_read``
   * - Byte strobes, STATS_CLEAR reading 0, read-only registers ignoring
       writes, write 1 to clear
     - 2.7, 7.2
     - ``test_ru_regs.test_read_write_rules``
     - ``c_apb_write``, ``c_apb_write_strobed``
   * - Unmapped addresses, counters of absent sources
     - 2.7, 7.1
     - ``test_ru_regs.test_unmapped_addresses``,
       ``test_ru_regs_small.test_small_reset_values_and_absent_sources``
     - ``c_apb_error``
   * - Counters and STATS_CLEAR, sticky bits and sequence numbers kept
     - 7.3
     - ``test_ru_regs.test_counters_and_stats_clear``,
       ``test_ru_small.test_small_uplink_counter_wrap``
     - ``c_stats_clear``
   * - Counter wrap at 4 bits on both paths
     - 7.3, 8
     - ``test_ru_regs_small.test_counters_wrap``,
       ``test_ru_small.test_small_uplink_counter_wrap``,
       ``test_ru_small.test_small_downlink_counter_wrap``
     - ``c_counter_wrap``
   * - UL_BEATS and UL_UNMARKED wrapping at 16 bits in traffic, and
       STATS_CLEAR after the wrap
     - 7.3, 8
     - ``test_ru_medium_counters.test_beat_counter_wraps``,
       ``test_ru_ul_window.test_babble_window_max`` at the medium size
     - None
   * - Each sticky bit, IRQ_ENABLE per bit, irq
     - 7.2
     - ``test_ru_regs.test_sticky_bits_and_irq``,
       ``test_ru_cover_ul.test_registers_in_traffic``
     - ``c_irq``
   * - STATS_CLEAR meeting a counter increment
     - 5
     - ``test_ru_cover_dl.test_stats_clear_at_section_end``
     - ``c_stats_clear_meets_event``
   * - Sticky bit set in the cycle of its write 1 to clear
     - 5
     - ``test_ru_cover_ul.test_registers_in_traffic``
     - ``c_sticky_clear_meets_event``
   * - Counter read in an increment cycle
     - 5
     - ``test_ru_cover_ul.test_registers_in_traffic``
     - ``c_read_on_increment``
   * - DL_IDLE and UL_IDLE never set with work in flight
     - 7.2
     - ``test_ru_idle_reset.test_idle_directed``,
       ``test_ru_idle_reset.test_idle_never_early``,
       ``test_ru_idle_sweep`` (four tests),
       ``test_ru_ul_errors.test_ul_enable_cleared_with_queue``
     - None
   * - Outputs low in reset, TREADY high from the first edge after it, an
       APB access in the first cycle after it, a one-cycle reset
     - 6
     - ``test_ru_idle_reset.test_reset_rules``,
       ``test_ru_ul_reset.test_reset_in_traffic``
     - ``c_reset_in_packet``, ``c_reset_in_section``

2.4 Unit suites
---------------

The unit suites check the two units whose rules have the most cases with
models of their own, cycle by cycle. ``ru_unit/unpack`` drives
``fhc_ru_unpack`` with random sections, every packet error, enables and
credits held back, and checks every item and the event counts against its
own model (``test_ru_unpack``, 10 tests). ``test_ru_unpack_quick`` runs
72 random packets in three phases and one packet of every error kind
with a phase limit of 4,000 cycles, so a fault that stops the unit fails
in seconds. Its ``test_window_capacity``
holds every credit and checks that the port takes beats until more than 96
uncut bytes wait in the window and two beats in the input buffer.
``ru_unit/align`` drives the source ports
and ``fhc_ru_ul_align`` with pairing, window, persistence, skew, queue,
enable and reset cases, in the shipped and the small configuration
(``test_ru_ul_align`` and ``test_ru_ul_align_small``, 24 tests each). In
every cycle the testbench checks that the TREADY of each source is high
exactly while its port holds fewer than C beats. The cycle after a reset
release may still have TREADY low (Section 6), and
``test_ready_at_release`` expects the TREADY of every empty port high from
the first clock edge after the release. ``test_skew`` takes C from
the configuration and offers a skew of C - 5 beats, which must cause no
backpressure, and one of C - 4 beats, which must hold every leading source
and never the lagging one. ``test_random_faults`` closes each phase only
when no source is in a gap, with one section for each source that has
beats left, and repeats the close until every source beat is accepted.

3 Measured figures
==================

The rate and review tests print each measured figure on a line of its own,
of the form ``figure: NAME VALUE``, and assert it against its target. The
figures of the last run are listed below.

Both simulators printed the same values. The medium size printed the
same values as the shipped configuration, except in the rows given for it,
in ``queue_descriptors_taken`` and in the beats taken by the capacity
tests (64 rather than 128).

.. list-table::
   :header-rows: 1
   :widths: 44 14 42

   * - Name
     - Value
     - Target or meaning
   * - ``dl_beats_per_cycle_NAME`` for the mixes ``mixed``,
       ``alternating``, ``pass_one_prb``, ``four_byte_one_prb``,
       ``four_byte_eight``, ``pass_273`` and ``records_273``
     - 1.000
     - One beat every cycle (Section 3.4)
   * - ``dl_idle_cycles_NAME`` for the same mixes
     - 0
     - Cycles without an output beat after the first beats
   * - ``dl_latency_max_cycles``
     - 11
     - At most 24 cycles (RU-4), over every record size
   * - ``dl_latency_max_record_N_bytes``
     - 1 to 11
     - The same by record size, the largest at 28 bytes
   * - ``dl_latency_max_fill_cycles``
     - 1
     - The same for zero-filled PRBs
   * - ``record_size_offset_pairs``
     - 352
     - Record sizes times start offsets met, out of 11 times 32
   * - ``partial_beats_inside_packets``, ``empty_beats_inside_packets``
     - 115, 17
     - Beats met by ``test_flush_partial_beats``
   * - ``mulaw_tie_components``, ``modulation_records_saturated``
     - 1229, 17
     - Cases met by the mu-law and modulation tests
   * - ``engine_packets``, ``engine_prbs_checked``,
       ``flush_partial_beats_inside_packets``
     - 60, 452, 2 and 40, 246, 20
     - Engine packets through the RU block in the two ``ru_sys_dl``
       tests
   * - ``one_prb_beats_per_cycle``, ``prb273_beats_per_cycle``,
       ``mixed_beats_per_cycle``
     - 1.000
     - One beat every cycle across section boundaries (Section 4.6)
   * - ``one_prb_longest_gap_cycles`` and the same for ``prb273`` and
       ``mixed``
     - 1
     - Longest distance between two output beats
   * - ``one_prb_latency_max_cycles`` and the same for ``prb273`` and
       ``mixed``
     - 9
     - At most 16 cycles (Section 4.6). The least was also 9
   * - ``skew100_stall_cycles``, ``skew200_stall_cycles``
     - [0, 0, 0, 0], [77, 77, 77, 0]
     - Source stall cycles at a skew of 100 and of 200 cycles
   * - ``skew50_stall_cycles``, ``skew100_stall_cycles`` at the medium
       size
     - [0, 0, 0], [41, 41, 0]
     - The same with 64-beat FIFOs and three sources
   * - ``small_skew8_stall_cycles``, ``small_skew40_stall_cycles``
     - [0, 0], [29, 0]
     - The same with 16-beat FIFOs
   * - ``small_queue_descriptors_taken``
     - 4
     - Descriptors taken with the sources held, queue depth 4
   * - ``queue_descriptors_taken``
     - 8, 6
     - The same at the shipped and the medium size
   * - ``ru1_window_wait_cycles``
     - 521
     - Wait of section N in RU-1, at least WINDOW (512)
   * - ``ru1_window_wait_cycles``, ``ru2_first_beat_wait_cycles`` at the
       medium size
     - 309, 309
     - The same against the WINDOW reset value of 300
   * - ``ru2_dead_beats_per_cycle``, ``ru2_all_beats_per_cycle``
     - 1.000, 1.000
     - Output rate with a dead source after the first window (RU-2)
   * - ``ru2_first_beat_wait_cycles``
     - 521
     - The one window that a dead source costs
   * - ``ru3_sixteen_zero_sections_cycles``
     - 32
     - Sixteen zero sections of one PRB at one beat a cycle (RU-3)
   * - ``window_lowered_first_beat_after_write_cycles``
     - 7
     - First beat after WINDOW is lowered below the count, at most 16
   * - ``skew123_stall_cycles``, ``skew124_stall_cycles``,
       ``skew127_stall_cycles``, ``skew129_stall_cycles``
     - [0, 0], [1, 0], [4, 0], [6, 0]
     - Stall cycles of the leading and lagging source at a lead of C - 5,
       C - 4, C - 1 and C + 1 beats, with the 128-beat port
   * - ``skew59_stall_cycles``, ``skew60_stall_cycles``,
       ``skew63_stall_cycles``, ``skew65_stall_cycles`` at the medium size
     - [0, 0], [1, 0], [4, 0], [6, 0]
     - The same with C = 64
   * - ``window_max_lowered_first_beat_after_write_cycles``
     - 7
     - First beat after WINDOW 65535 is lowered to 1000 with the count near
       1500, at most 16
   * - ``window_lowered_above_count_first_beat_cycles``
     - 809
     - First beat after the marked beat of the waiting source, WINDOW
       lowered to 800 with the count near 300, from 800 to 816
   * - ``babble_window512_longest_output_gap_cycles``,
       ``babble_window16_longest_output_gap_cycles``
     - 1607, 1111
     - Longest gap between output beats with two masked sources sending
       junk without a pause, at most the second expiry (1606 and 1110)
       and two cycles
   * - ``babble_window65535_first_beat_wait_cycles``
     - 66636
     - First beat after the descriptor at WINDOW 65535, from the second
       expiry (66629) to 16 cycles after it
   * - ``window_after_reset_first_beat_wait_cycles``
     - 109
     - First beat after the marked beat of the waiting source, with
       WINDOW written to 100 in the first cycle after a reset, from 100 to
       116

4 Coverage
==========

4.1 Targets
-----------

At least 90% of the line points and 90% of the branch points of the files
of ``rtl/fhc_ru.f`` other than the package must be hit, after the
exclusions of Section 4.3, and every cover point of Section 5 must be hit.
``python3 dv/coverage.py --block ru`` (part of ``make coverage``) runs
every suite that compiles the RU package under Verilator, merges the data
and prints the figures per file, per unit and in total. The unit suites
count toward the files they compile. ``fhc_ru_top.sv`` has no points of
its own, because it holds only instances and continuous assignments.

4.2 Results
-----------

The figures of the last run are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``fhc_ru_unpack.sv``
     - 47/47
     - 64/64
   * - ``fhc_ru_unpack_window.sv``
     - 6/6
     - 22/22
   * - ``fhc_ru_expand.sv``
     - 44/44
     - 25/25
   * - ``fhc_ru_dl_out.sv``
     - 7/7
     - 10/10
   * - ``fhc_ru_ul_port.sv``
     - 13/13
     - 10/10
   * - ``fhc_ru_ul_align.sv``
     - 30/30
     - 30/30
   * - ``fhc_ru_ul_sum.sv``
     - 22/22
     - 14/14
   * - ``fhc_ru_regs.sv``
     - 32/32
     - 22/22
   * - ``fhc_fifo.sv``, ``fhc_skid.sv``, ``fhc_ram_1r1w.sv``
     - 12/12
     - 24/24
   * - Total
     - 213/213 (100.0%)
     - 221/221 (100.0%)

Every one of the 121 cover points was hit, none by exclusion. The seven
entries of Section 4.3 removed 67 points.

4.3 Exclusions
--------------

The exclusions are listed in ``dv/cover/ru_exclusions.txt``, each with its
reason, and given by region or source text so that they follow the RTL.
They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Code
     - Reason
   * - ``ifndef SYNTHESIS`` regions of every RTL file
     - Assertion code, not part of the design
   * - ``width_of`` in the expander
     - Called only with genvars to size the field selects, so every call
       is folded at build time
   * - ``counter_word`` in the register unit
     - Called only with the index of the unrolled counter loop, so every
       call is folded to one address. Every counter is read at its
       address and compared with the model by the downlink, uplink and
       register tests
   * - Default item of the unpack unit's mode case
     - The case lists all four values of the 2-bit mode enum
   * - Three branches of the expander's record decode, for passthrough
       with a parameter not 0, modulation with k of 0 or above 5 and BFP
       with an exponent above 9
     - These are undefined records, which the unpack unit replaces by a
       zero-filled PRB before the expander. ``a_item_defined`` checks
       every item in every test

5 Cover points
==============

The cover points are ``cover property`` statements in
``dv/cover/fhc_ru_cover.sv``, bound into ``fhc_ru_top`` on its ports, on
the nets that join its units and on unit state that the ports do not show
(the unpack mode and decision, the aligner's source states, window count
and credits, the sum stage and the register events). The bind module is
part of the coverage build only. The points are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Name
     - Meaning
   * - ``c_pkt_beat``, ``c_pkt_last``
     - A packet beat taken, and one with TLAST
   * - ``c_pkt_partial_inside``, ``c_pkt_empty_beat``
     - A partial beat inside a packet, a beat with TKEEP all zero
   * - ``c_pkt_window_full``
     - A packet beat offered while the byte window has no room
   * - ``c_pkt_held_disabled``, ``c_pkt_ends_disabled``
     - A packet held at its first beat by DL_ENABLE clear, and a packet
       ending after DL_ENABLE was cleared in it
   * - ``c_window_packets_queued``
     - Two or more packet ends queued in the byte window
   * - ``c_method_pass`` to ``c_method_mod``
     - A record of each of the eight methods expanded
   * - ``c_bfp_exponent_0``, ``c_bfp_exponent_9``
     - A BFP record at exponent 0 and at 9
   * - ``c_mulaw_shift_0``, ``c_mulaw_shift_15``
     - A mu-law record at shift 0 and at 15
   * - ``c_mod_bits_1``, ``c_mod_bits_5``
     - A modulation record at k of 1 and of 5
   * - ``c_items_full_rate``
     - Records cut two cycles apart, the unpack unit's top rate
   * - ``c_dl_saturated``
     - A modulation record with a saturated component
   * - ``c_section_one_prb``, ``c_section_at_limit``,
       ``c_section_max_length``
     - A section of one PRB, one ending at PRB 272, one of 273 PRBs
   * - ``c_seq_first``, ``c_seq_next``, ``c_seq_wrap``, ``c_seq_gap``
     - The first header of a stream, a header in sequence, one in sequence
       after 1023, and a gap
   * - ``c_header_count_zero``, ``c_header_range_over``, ``c_header_cut``,
       ``c_header_tkeep``
     - A header with prb_count 0, one beyond PRB 273, a packet ending in
       its header, a broken TKEEP before the header is complete
   * - ``c_record_bad_method``, ``c_record_bad_param``,
       ``c_record_mod_step_zero``
     - An undefined record by its method code, by its parameter, and a
       modulation record with step 0
   * - ``c_record_bad_first``, ``c_record_bad_later``
     - An undefined record as the section's first and as a later record
   * - ``c_packet_short_partial``, ``c_packet_short_at_record``,
       ``c_packet_short_first``
     - A short packet ending inside a record, at a record boundary, and
       before the first record is complete
   * - ``c_packet_long_at_record``, ``c_packet_long_later``
     - Extra bytes found with the last record, and found after it once the
       section was complete
   * - ``c_tkeep_in_section``, ``c_tkeep_after_section``
     - A broken TKEEP that completes the section with zeros, and one after
       the section's last record
   * - ``c_discard_waits``, ``c_tail_waits``
     - A discard waiting for bytes or the packet end, and the packet end
       awaited after the last record
   * - ``c_fill_prb``, ``c_fill_waits_credit``, ``c_header_waits_fill``
     - A zero-filled PRB, a fill waiting for a credit, and the next header
       waiting for the fill
   * - ``c_dl_credits_out``
     - The unpack unit with no output credit
   * - ``c_dl_out_held``, ``c_dl_out_held_full``
     - A downlink beat held by TREADY low, and held with the output FIFO
       full
   * - ``c_dl_out_back_to_back``, ``c_dl_section_end``
     - Downlink beats taken in consecutive cycles, and one with TLAST
   * - ``c_desc_taken``, ``c_desc_queue_full``, ``c_desc_held_disabled``
     - A descriptor taken, one offered to a full queue, and one held by
       UL_ENABLE clear
   * - ``c_desc_reserved_set``, ``c_desc_mask_zero``,
       ``c_desc_mask_unbuilt``, ``c_desc_count_zero``,
       ``c_desc_range_over``, ``c_desc_shift_over``, ``c_desc_at_limit``
     - A descriptor taken with reserved bits set, with each fault of
       Section 4.1, and one ending at PRB 272
   * - ``c_desc_dropped``
     - A descriptor that is not valid dropped at the queue head
   * - ``c_ul_disabled_queued``
     - UL_ENABLE clear with a section active and descriptors queued
   * - ``c_paired``, ``c_lost``, ``c_stale``, ``c_stale_one_beat``,
       ``c_unmarked``
     - Each outcome of a marked or unmarked beat at a waiting source, and
       a stale beat that carries TLAST
   * - ``c_short_by_last``, ``c_short_by_mark``, ``c_long``
     - A source section ending early by TLAST and by a mark, and running
       long
   * - ``c_discard_to_last``, ``c_discard_to_mark``,
       ``c_discard_past_section``
     - A discard ending at TLAST and at a marked beat, and one going on
       with its source outside the active section
   * - ``c_outside_mask_kept``
     - A source outside the mask holding a beat at its head
   * - ``c_all_sources_add``, ``c_fill_beat``, ``c_zero_section``
     - A beat adding every built source, a fill beat after the first, and
       a section sent as zeros
   * - ``c_sections_back_to_back``
     - A section's first beat issued right after the last beat of the one
       before
   * - ``c_window_counts``, ``c_window_expiry``, ``c_window_zero``
     - A counting cycle, a source made absent by the window, and an expiry
       with WINDOW 0
   * - ``c_window_below_count``, ``c_window_written_in_count``
     - A count at or above a lowered WINDOW, and a CTRL write during a
       count
   * - ``c_expiry_head_arrives``
     - The count reaching WINDOW in the cycle a blocking source's beat
       reaches its head
   * - ``c_expiry_masked_silent``, ``c_expiry_in_stale_discard``
     - An expiry with every masked source silent, and one during a stale
       discard
   * - ``c_absent_discards``, ``c_absent_stops_at_mark``
     - An absent source discarding a beat of the section, and holding a
       marked beat of another
   * - ``c_persist_absent``, ``c_persist_ends``
     - A source absent by persistence at a section start, and the
       persistence ended by a beat at its head
   * - ``c_ul_saturated_shift_0``, ``c_ul_saturated_shift_1``
     - A saturated component at shift 0 and at shift 1
   * - ``c_ul_extreme_shift_2``
     - A sum of -131072 or 131068 at shift 2, which gives full scale
       without saturation
   * - ``c_round_tie_up``, ``c_round_tie_down``
     - A tie at shift 1 or 2 rounded up to even and down to even
   * - ``c_ul_credits_out``
     - The aligner with no output credit
   * - ``c_ul_out_held``, ``c_ul_out_held_full``, ``c_ul_section_end``
     - An uplink beat held by TREADY low, held with the output FIFO full,
       and a beat with TLAST taken
   * - ``c_src_fifo_full``
     - A source beat offered to a full source port
   * - ``c_apb_write``, ``c_apb_write_strobed``, ``c_apb_read``,
       ``c_apb_counter_read``, ``c_apb_error``
     - APB writes with all and with some byte strobes, reads below 0x100
       and of the counters, and an access with PSLVERR
   * - ``c_irq``
     - The interrupt asserted
   * - ``c_stats_clear``, ``c_stats_clear_meets_event``
     - A STATS_CLEAR pulse, and one in the cycle of a counter increment
   * - ``c_sticky_clear_meets_event``
     - A write 1 to clear in the cycle its sticky bit is set
   * - ``c_counter_wrap``, ``c_read_on_increment``
     - A counter wrapping, and a counter read in its increment cycle
   * - ``c_reset_in_packet``, ``c_reset_in_section``
     - A reset with downlink and with uplink work in flight

Saturation at shift 2 has no cover point, because it cannot happen. Four
components sum to -131072 at the least and 131068 at the most, which
divide by 4 to -32768 and 32767.

6 Not tested
============

The cases below are not tested or are tested only in part.

* Three configurations are simulated: the shipped one, ``FHC_RU_CFG_SMALL``
  and ``FHC_RU_CFG_MEDIUM``. The medium size runs the tests of
  ``ru_regs``, ``ru_ul`` and ``ru_dl`` (Section 1.1), but not the
  coverage, system and unit suites. Queue depths of 2 and 15, FIFO depths
  of 8 and 32, counter widths other than 4, 16 and 32, WINDOW reset values
  other than 64, 300 and 512, and a PRB limit other than 273 are not
  built, and no build is tried with a value out of range. The enables are
  cleared at reset only together, never one alone. At 16 bits only
  UL_BEATS and UL_UNMARKED are taken past their wrap, and no downlink
  counter is.
* PPROT is driven to 0 in every access.
* The bound of 4 cycles from a source beat's acceptance to its FIFO head
  (Section 4.2) is not measured at the ports. The uplink model assumes it
  in its timing corners, and ``test_expiry_at_head_arrival`` accepts the
  output of any corner near the window boundary, so the split of the
  cycles before an expiry into never absent and free is not checked
  cycle by cycle at the top level.
* The bound of 64 cycles on counter and sticky bit updates (Section 7.3)
  is measured only for UL_BEATS, by the reads of
  ``test_registers_in_traffic``. The other counters are read with the
  block quiet.
* CTRL.WINDOW is set to 65535 by three top-level tests, and one of them
  takes the count to the second expiry at 66629. A count held at its
  limit of 131071 is not reached, because both thresholds lie below it.
* An engine fed by the uplink output and not reset with it (Section 6) is
  simulated only with its descriptors at most four sections ahead of the
  link, which keeps the sections lost to the reset within the engine's tag
  rule. A reset that loses more sections than the rule allows is not
  simulated.
* The netlist suite ``ru_gls`` runs under ``make gls`` and is not part of
  the runs of this plan.
