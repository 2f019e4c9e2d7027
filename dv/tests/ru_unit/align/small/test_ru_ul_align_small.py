# =============================================================================
# test_ru_ul_align_small.py : aligner tests at the test size
# =============================================================================

import pathlib
import sys

# The environment and the tests live in the parent suite's folder
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from test_ru_ul_align import (  # noqa: E402, F401
    test_absent_discards,
    test_absent_unmarked,
    test_babbling_source,
    test_babbling_stale_sections,
    test_full_rate,
    test_id_wrap_and_boundaries,
    test_invalid_descriptors,
    test_lost_sections,
    test_mark_at_second_expiry,
    test_paired_sections,
    test_queue_room_and_enable,
    test_random_faults,
    test_ready_at_release,
    test_reset_mid_section,
    test_ru1_silent_mask,
    test_ru2_dead_source,
    test_ru3_zero_sections,
    test_short_and_long,
    test_skew,
    test_stale_sections,
    test_two_largest_stale_pair,
    test_unmarked_beats,
    test_window_write,
    test_window_write_second,
)
