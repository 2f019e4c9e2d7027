# =============================================================================
# test_ru_ul_model.py : self-tests of the RU uplink reference model
# =============================================================================

import itertools
import random

import pytest

from .ru_ul_model import (BEAT_COMPS, CORNERS, SAMPLE_MAX, SAMPLE_MIN, RuConfig, RuUplink,
                          UlDescriptor, check_counters, combine, combine_reference,
                          compare_beats, pack_components, round_half_even, source_section,
                          src_user, ul_user, unpack_components, unpack_ul_user)

WINDOW = 64
CFG = RuConfig(window_reset=WINDOW)


# =============================================================================
# Helpers
# =============================================================================

def rows(count, seed, low=-1000, high=1000):
    rng = random.Random(seed)
    return [[rng.randint(low, high) for _ in range(BEAT_COMPS)] for _ in range(count)]


def desc(section_id, prbs, mask, tag=None, shift=0, start_prb=0):
    return UlDescriptor(section_id=section_id & 0xFFFF,
                        tag=(section_id if tag is None else tag) & 0xF,
                        start_prb=start_prb, prb_count=prbs, mask=mask, shift=shift).pack()


def send(model, source, beats, start, step=1):
    """Source beats accepted one every step cycles from start; returns the
    cycle after the last."""
    cycle = start
    for tdata, tuser, tlast in beats:
        model.beat(source, tdata, tuser, tlast, cycle)
        cycle += step
    return cycle


def counter(result, name, source=None):
    key = name if source is None else f"{name}[{source}]"
    low, high = result.counters[key]
    assert low == high, f"{key} is a range {low} to {high}"
    return low


def values(beat):
    return unpack_components(beat.tdata)


def section_of(result, number):
    return [beat for beat in result.beats if beat.section == number]


def sums(data_sets, shift=0):
    out = []
    for parts in zip(*data_sets):
        out.append(combine(list(parts), shift)[0])
    return out


# =============================================================================
# Packing
# =============================================================================

def test_descriptor_fields():
    d = UlDescriptor(section_id=0xBEEF, tag=9, start_prb=272, prb_count=1, mask=0xA,
                     shift=2, reserved=0xFFFFF)
    word = d.pack()
    assert word & 0xFFFF == 0xBEEF
    assert (word >> 16) & 0xF == 9
    assert (word >> 20) & 0x1FF == 272
    assert (word >> 29) & 0x1FF == 1
    assert (word >> 38) & 0xF == 0xA
    assert (word >> 42) & 0x3 == 2
    assert word >> 44 == 0xFFFFF
    assert UlDescriptor.unpack(word) == d


def test_user_fields():
    user = ul_user(1, 0xC, 0x1234, 1)
    assert user & 0x1F == 1 | 0xC << 1
    assert unpack_ul_user(user) == {"mark": 1, "tag": 0xC, "section_id": 0x1234, "fill": 1}
    assert src_user(1, 0xFFFF) == 0x1FFFF


def test_components_round_trip():
    row = [SAMPLE_MIN, SAMPLE_MAX, -1, 0, 1, 2, -2, 300, -300, 12345, -12345, 7]
    assert unpack_components(pack_components(row)) == row
    assert pack_components([1] + [0] * 11) == 1
    assert pack_components([0] * 11 + [-1]) == 0xFFFF << 176


# =============================================================================
# Arithmetic
# =============================================================================

@pytest.mark.parametrize("shift", range(3))
def test_round_half_even_against_fractions(shift):
    for value in range(-300, 301):
        got = round_half_even(value, shift)
        exact = value / (1 << shift)
        assert abs(got - exact) <= 0.5
        if abs(got - exact) == 0.5:
            assert got % 2 == 0


def test_ties():
    assert [round_half_even(v, 1) for v in (1, 3, -1, -3, 5)] == [0, 2, 0, -2, 2]
    assert [round_half_even(v, 2) for v in (2, 6, -2, -6, 10)] == [0, 2, 0, -2, 2]
    assert round_half_even(131066, 2) == 32766
    assert round_half_even(-131066, 2) == -32766
    assert round_half_even(131067, 2) == 32767


@pytest.mark.parametrize("shift", range(3))
def test_four_sources_at_full_scale(shift):
    for low_count in range(5):
        beats = [[SAMPLE_MIN] * BEAT_COMPS] * low_count + \
                [[SAMPLE_MAX] * BEAT_COMPS] * (4 - low_count)
        total = low_count * SAMPLE_MIN + (4 - low_count) * SAMPLE_MAX
        got, saturated = combine(beats, shift)
        assert (got, saturated) == combine_reference(beats, shift)
        rounded = round_half_even(total, shift)
        assert got[0] == min(max(rounded, SAMPLE_MIN), SAMPLE_MAX)
        assert saturated == (rounded != got[0])
    top, top_sat = combine([[SAMPLE_MAX] * BEAT_COMPS] * 4, shift)
    bottom, bottom_sat = combine([[SAMPLE_MIN] * BEAT_COMPS] * 4, shift)
    assert top[0] == SAMPLE_MAX and bottom[0] == SAMPLE_MIN
    assert top_sat == (shift < 2) and bottom_sat == (shift < 2)


def test_random_sums_against_fractions():
    rng = random.Random(5)
    for _ in range(3000):
        count = rng.randint(0, 4)
        beats = [[rng.choice((SAMPLE_MIN, SAMPLE_MAX, rng.randint(SAMPLE_MIN, SAMPLE_MAX),
                              rng.randint(-4, 4)))
                  for _ in range(BEAT_COMPS)] for _ in range(count)]
        shift = rng.randint(0, 2)
        assert combine(beats, shift) == combine_reference(beats, shift)


@pytest.mark.parametrize("shift", range(3))
def test_model_sums_four_sources(shift):
    model = RuUplink(CFG)
    extremes = [[SAMPLE_MAX] * BEAT_COMPS, [SAMPLE_MIN] * BEAT_COMPS,
                [SAMPLE_MAX, SAMPLE_MIN, 1, -1, 2, -2, 3, -3, 0, 0, 32766, -32767],
                [1] * BEAT_COMPS]
    model.descriptor(desc(5, 2, 0xF, shift=shift), 0)
    data = [[extremes[(s + b) % 4] for b in range(4)] for s in range(4)]
    for source in range(4):
        send(model, source, source_section(5, data[source]), 2)
    result = model.run()
    assert result.exact and len(result.beats) == 4
    expected = sums(data, shift)
    for beat, want, parts in zip(result.beats, expected, zip(*data)):
        assert values(beat) == want
        assert beat.saturated == combine_reference(list(parts), shift)[1]
    assert counter(result, "ul_saturated") == sum(b.saturated for b in result.beats)


# =============================================================================
# Pairing
# =============================================================================

def test_two_sources_paired():
    model = RuUplink(CFG)
    model.descriptor(desc(100, 2, 0x3, tag=7, shift=1, start_prb=30), 0)
    data = [rows(4, 1), rows(4, 2)]
    send(model, 0, source_section(100, data[0]), 3)
    send(model, 1, source_section(100, data[1]), 10)
    result = model.run()
    assert result.exact
    assert len(result.beats) == 4
    for index, beat in enumerate(result.beats):
        user = unpack_ul_user(beat.tuser)
        assert user == {"mark": int(index == 0), "tag": 7, "section_id": 100, "fill": 0}
        assert beat.tlast == (index == 3)
        assert values(beat) == combine([data[0][index], data[1][index]], 1)[0]
        assert beat.inputs == ((0, index), (1, index))
    assert counter(result, "ul_sections") == 1
    assert counter(result, "ul_beats") == 4
    assert all(counter(result, name, s) == 0 for s in range(4)
               for name in ("lost", "stale", "unmarked", "late", "short", "long"))


def test_unmarked_beats_before_the_mark():
    model = RuUplink(CFG)
    model.descriptor(desc(3, 1, 0x1), 0)
    junk = [(pack_components([9] * 12), 0, 0), (pack_components([8] * 12), 0, 1)]
    data = rows(2, 3)
    send(model, 0, junk + source_section(3, data), 1)
    result = model.run()
    assert [values(b) for b in result.beats] == data
    assert counter(result, "unmarked", 0) == 2


def test_lost_section():
    model = RuUplink(CFG)
    model.descriptor(desc(10, 1, 0x3), 0)
    model.descriptor(desc(11, 1, 0x3), 0)
    a10, a11, b11 = rows(2, 4), rows(2, 5), rows(2, 6)
    cycle = send(model, 0, source_section(10, a10), 2)
    send(model, 0, source_section(11, a11), cycle)
    send(model, 1, source_section(11, b11), 2)
    result = model.run()
    assert result.exact
    assert [values(b) for b in section_of(result, 0)] == a10
    assert [values(b) for b in section_of(result, 1)] == sums([a11, b11])
    assert result.sections[0].absent == {1: "lost"}
    assert counter(result, "lost", 1) == 1
    assert counter(result, "late", 1) == 0


@pytest.mark.parametrize("offset,outcome", [(1, "lost"), (32767, "lost"),
                                            (32768, "stale"), (65535, "stale")])
def test_distance_boundaries(offset, outcome):
    model = RuUplink(CFG)
    base = 65535
    model.descriptor(desc(base, 1, 0x1), 0)
    cycle = send(model, 0, source_section((base + offset) & 0xFFFF, rows(2, 7)), 2)
    model.descriptor(desc((base + offset) & 0xFFFF, 1, 0x1), cycle + 200)
    result = model.run()
    if outcome == "lost":
        assert counter(result, "lost", 0) == 1
        assert counter(result, "stale", 0) == 0
        assert section_of(result, 0)[0].fill
        assert not section_of(result, 1)[0].fill
    else:
        # The stale section is discarded; the next descriptor waits for a new mark
        assert counter(result, "stale", 0) == 1
        assert counter(result, "lost", 0) == 0


def test_lost_descriptor_makes_stale_sections():
    model = RuUplink(CFG)
    model.descriptor(desc(22, 1, 0x1), 0)
    d20, d21, d22 = rows(2, 8), rows(2, 9), rows(2, 10)
    cycle = send(model, 0, source_section(20, d20), 2)
    cycle = send(model, 0, source_section(21, d21), cycle)
    send(model, 0, source_section(22, d22), cycle)
    result = model.run()
    assert [values(b) for b in result.beats] == d22
    assert counter(result, "stale", 0) == 2
    assert counter(result, "unmarked", 0) == 0


def test_stale_discard_stops_at_a_marked_beat():
    model = RuUplink(CFG)
    model.descriptor(desc(31, 1, 0x1), 0)
    stale = source_section(30, rows(3, 11), last=False)
    good = rows(2, 12)
    send(model, 0, stale + source_section(31, good), 1)
    result = model.run()
    assert [values(b) for b in result.beats] == good
    assert counter(result, "stale", 0) == 1


def test_unmasked_source_keeps_its_head():
    model = RuUplink(CFG)
    model.descriptor(desc(40, 1, 0x1), 0)
    model.descriptor(desc(41, 1, 0x2), 400)
    a, b = rows(2, 13), rows(2, 14)
    send(model, 0, source_section(40, a), 2)
    send(model, 1, source_section(39, rows(2, 15)) + source_section(41, b), 2)
    result = model.run()
    assert [values(x) for x in section_of(result, 0)] == a
    assert [values(x) for x in section_of(result, 1)] == b
    assert counter(result, "stale", 1) == 1
    assert counter(result, "late", 0) == 0


# =============================================================================
# Short and long
# =============================================================================

def test_short_by_tlast():
    model = RuUplink(CFG)
    model.descriptor(desc(50, 2, 0x3), 0)
    a, b = rows(4, 16), rows(2, 17)
    send(model, 0, source_section(50, a), 2)
    send(model, 1, source_section(50, b), 2)
    result = model.run()
    assert [values(x) for x in result.beats] == sums([a, b + [[0] * 12] * 2])
    assert [x.fill for x in result.beats] == [0, 0, 0, 0]
    assert counter(result, "short", 1) == 1


def test_short_single_source_fills():
    model = RuUplink(CFG)
    model.descriptor(desc(51, 3, 0x1), 0)
    model.descriptor(desc(52, 1, 0x1), 0)
    a, n = rows(6, 18), rows(2, 19)
    cycle = send(model, 0, source_section(51, a[:2]), 2)
    send(model, 0, source_section(52, n), cycle)
    result = model.run()
    first = section_of(result, 0)
    assert [x.fill for x in first] == [0, 0, 1, 1, 1, 1]
    assert [values(x) for x in first] == a[:2] + [[0] * 12] * 4
    assert [values(x) for x in section_of(result, 1)] == n
    assert counter(result, "short", 0) == 1
    assert counter(result, "ul_zero_sections") == 0


def test_short_by_marked_beat():
    model = RuUplink(CFG)
    model.descriptor(desc(60, 2, 0x1), 0)
    model.descriptor(desc(61, 1, 0x1), 0)
    a, n = rows(4, 20), rows(2, 21)
    cycle = send(model, 0, source_section(60, a[:3], last=False), 2)
    send(model, 0, source_section(61, n), cycle)
    result = model.run()
    assert [values(x) for x in section_of(result, 0)] == a[:3] + [[0] * 12]
    assert [x.fill for x in section_of(result, 0)] == [0, 0, 0, 1]
    assert [values(x) for x in section_of(result, 1)] == n
    assert counter(result, "short", 0) == 1
    assert counter(result, "long", 0) == 0


def test_long_discards_through_tlast():
    model = RuUplink(CFG)
    model.descriptor(desc(70, 1, 0x1), 0)
    model.descriptor(desc(71, 1, 0x1), 0)
    a, n = rows(5, 22), rows(2, 23)
    cycle = send(model, 0, source_section(70, a), 2)
    send(model, 0, source_section(71, n), cycle)
    result = model.run()
    assert [values(x) for x in section_of(result, 0)] == a[:2]
    assert section_of(result, 0)[-1].tlast
    assert [values(x) for x in section_of(result, 1)] == n
    assert counter(result, "long", 0) == 1
    assert counter(result, "unmarked", 0) == 0


def test_long_stops_at_marked_beat():
    model = RuUplink(CFG)
    model.descriptor(desc(72, 1, 0x1), 0)
    model.descriptor(desc(73, 1, 0x1), 0)
    a, n = rows(4, 24), rows(2, 25)
    cycle = send(model, 0, source_section(72, a, last=False), 2)
    send(model, 0, source_section(73, n), cycle)
    result = model.run()
    assert [values(x) for x in section_of(result, 1)] == n
    assert counter(result, "long", 0) == 1


def test_long_discard_goes_on_after_the_section():
    model = RuUplink(CFG)
    model.descriptor(desc(80, 1, 0x1), 0)
    model.descriptor(desc(81, 1, 0x2), 0)
    model.descriptor(desc(82, 1, 0x1), 0)
    a, b, c = rows(6, 26), rows(2, 27), rows(2, 28)
    send(model, 0, source_section(80, a[:3], last=False), 2)
    # The rest of the long section comes late, while section 81 runs
    cycle = send(model, 0, [(pack_components(r), 0, int(i == 2))
                            for i, r in enumerate(a[3:])], 300, step=40)
    send(model, 1, source_section(81, b), 2)
    send(model, 0, source_section(82, c), cycle + 100)
    result = model.run()
    assert result.exact
    assert [values(x) for x in section_of(result, 2)] == c
    assert counter(result, "long", 0) == 1
    assert counter(result, "unmarked", 0) == 0
    assert counter(result, "late", 0) == 0


# =============================================================================
# Window and absence
# =============================================================================

def test_late_source_sends_zeros_and_its_section_is_stale_later():
    model = RuUplink(CFG)
    model.descriptor(desc(90, 4, 0x3), 0)
    a, b = rows(8, 29), rows(8, 30)
    send(model, 0, source_section(90, a), 2)
    # Source 1 comes 2 windows after the section completes
    late = send(model, 1, source_section(90, b), 300)
    n0, n1 = rows(2, 31), rows(2, 32)
    model.descriptor(desc(91, 1, 0x3), late + 50)
    send(model, 0, source_section(91, n0), late + 60)
    send(model, 1, source_section(91, n1), late + 60)
    result = model.run()
    assert result.exact
    assert [values(x) for x in section_of(result, 0)] == a
    assert result.sections[0].absent == {1: "late"}
    assert [values(x) for x in section_of(result, 1)] == sums([n0, n1])
    assert counter(result, "late", 1) == 1
    assert counter(result, "stale", 1) == 1
    run = result.runs[0]
    first_issue = run.beats[0].issue
    assert WINDOW <= first_issue - 2 <= WINDOW + 8


def test_late_beats_inside_the_section_are_discarded_silently():
    model = RuUplink(CFG)
    model.descriptor(desc(95, 40, 0x3), 0)
    a, b = rows(80, 33), rows(80, 34)
    send(model, 0, source_section(95, a), 2)
    # Source 1 arrives after the window, early in the output, and keeps pace
    send(model, 1, source_section(95, b[:10], last=False), 2 + 3 * WINDOW // 2)
    result = model.run()
    assert result.exact
    assert counter(result, "late", 1) == 1
    assert counter(result, "unmarked", 1) == 0
    assert counter(result, "stale", 1) == 0
    assert [values(x) for x in result.beats] == a


def test_persistence_costs_one_window():
    model = RuUplink(CFG)
    cycle = 2
    sections = 6
    for number in range(sections):
        model.descriptor(desc(200 + number, 10, 0x3), 0)
        cycle = send(model, 0, source_section(200 + number, rows(20, number)), cycle)
    result = model.run()
    assert result.exact
    assert counter(result, "late", 1) == sections
    issues = [beat.issue for beat in result.runs[0].beats]
    assert issues[0] >= WINDOW
    assert all(b - a == 1 for a, b in zip(issues, issues[1:]))


def test_persistence_ends_when_a_beat_arrives():
    model = RuUplink(CFG)
    for number in range(4):
        model.descriptor(desc(300 + number, 10, 0x3), 0)
    cycle = 2
    data = [rows(20, 40 + n) for n in range(4)]
    for number in range(4):
        cycle = send(model, 0, source_section(300 + number, data[number]), cycle)
    # Source 1 returns with section 303 in the middle of section 302
    back = rows(20, 50)
    send(model, 1, source_section(303, back), 2 + WINDOW + 50)
    result = model.run()
    assert result.exact
    assert counter(result, "late", 1) == 3
    assert [values(x) for x in section_of(result, 3)] == sums([data[3], back])


def test_zero_section_when_every_source_is_lost():
    model = RuUplink(CFG)
    model.descriptor(desc(400, 2, 0x3, tag=4), 0)
    model.descriptor(desc(401, 1, 0x3, tag=5), 0)
    a, b = rows(2, 51), rows(2, 52)
    send(model, 0, source_section(401, a), 2)
    send(model, 1, source_section(401, b), 2)
    result = model.run()
    zero = section_of(result, 0)
    assert [x.fill for x in zero] == [1] * 4
    assert all(values(x) == [0] * 12 for x in zero)
    assert [unpack_ul_user(x.tuser)["tag"] for x in result.beats] == [4] * 4 + [5] * 2
    assert counter(result, "ul_zero_sections") == 1
    assert counter(result, "lost", 0) == 1 and counter(result, "lost", 1) == 1
    assert result.sections[0].zero


def test_common_pause_does_not_count():
    model = RuUplink(CFG)
    model.descriptor(desc(500, 1, 0x3), 0)
    a, b = rows(2, 53), rows(2, 54)
    send(model, 0, source_section(500, a), 20 * WINDOW)
    send(model, 1, source_section(500, b), 20 * WINDOW + 5)
    result = model.run()
    assert result.exact
    assert [values(x) for x in result.beats] == sums([a, b])
    assert counter(result, "late", 0) == 0 and counter(result, "late", 1) == 0


def test_silent_section_times_out_behind_other_traffic():
    model = RuUplink(CFG)
    model.descriptor(desc(600, 1, 0x1), 0)
    model.descriptor(desc(601, 1, 0x2), 0)
    b = rows(2, 55)
    send(model, 1, source_section(601, b), 500)
    result = model.run()
    assert result.exact
    assert all(x.fill for x in section_of(result, 0))
    assert [values(x) for x in section_of(result, 1)] == b
    assert counter(result, "late", 0) == 1
    assert counter(result, "ul_zero_sections") == 1
    assert result.runs[0].beats[0].issue >= 500 + WINDOW


def test_window_write_during_a_count():
    model = RuUplink(RuConfig(window_reset=512))
    model.descriptor(desc(700, 1, 0x3), 0)
    send(model, 0, source_section(700, rows(2, 56)), 2)
    model.window(50, 200)
    result = model.run()
    assert counter(result, "late", 1) == 1
    issue = result.runs[0].beats[0].issue
    assert 200 <= issue <= 210


def test_window_zero_acts_as_one():
    model = RuUplink(RuConfig(window_reset=0))
    model.descriptor(desc(710, 1, 0x3), 0)
    send(model, 0, source_section(710, rows(2, 57)), 2)
    send(model, 1, source_section(710, rows(2, 58)), 200)
    result = model.run()
    assert counter(result, "late", 1) == 1


def test_boundary_timing_is_reported():
    model = RuUplink(CFG)
    model.descriptor(desc(800, 1, 0x3), 0)
    send(model, 0, source_section(800, rows(2, 59)), 2)
    send(model, 1, source_section(800, rows(2, 60)), 2 + WINDOW + 1)
    result = model.run()
    assert not result.exact
    assert result.ambiguous


# =============================================================================
# Second expiry
# =============================================================================

SECOND = WINDOW + 4 * 273 + 2


def junk(count, seed, last_every=0):
    """Unmarked beats, TLAST on every last_every-th when it is not 0."""
    beats = []
    for index, row in enumerate(rows(count, seed)):
        last = int(last_every and (index + 1) % last_every == 0)
        beats.append((pack_components(row), src_user(0), last))
    return beats


def issue_gaps(run):
    issues = [beat.issue for beat in run.beats]
    return [b - a for a, b in zip(issues, issues[1:])]


def test_unmarked_babble_ends_at_the_second_expiry():
    model = RuUplink(CFG)
    model.descriptor(desc(1000, 4, 0x3), 0)
    a = rows(8, 70)
    send(model, 0, source_section(1000, a), 2)
    send(model, 1, junk(3000, 71), 2)
    result = model.run()
    assert result.exact
    assert [values(x) for x in result.beats] == a
    assert result.sections[0].absent == {1: "late"}
    assert counter(result, "late", 1) == 1
    # Junk is counted while the source waits and while it is absent, and
    # what follows the section stays at the head
    low, high = result.counters["unmarked[1]"]
    assert SECOND <= low <= high < 3000
    for run in result.runs:
        first = run.beats[0].issue
        assert SECOND <= first - 2 <= SECOND + run.corner.late + run.corner.head + 2
        assert max(issue_gaps(run)) == 1


def test_junk_after_the_section_waits_for_a_later_descriptor():
    model = RuUplink(CFG)
    model.descriptor(desc(1010, 2, 0x3), 0)
    model.descriptor(desc(1011, 2, 0x3), 0)
    a, n0 = rows(4, 72), rows(4, 73)
    cycle = send(model, 0, source_section(1010, a), 2)
    send(model, 0, source_section(1011, n0), cycle)
    send(model, 1, junk(2 * SECOND, 74), 2)
    result = model.run()
    assert result.exact
    assert [s.absent for s in result.sections] == [{1: "late"}, {1: "late"}]
    # Junk is counted whether the source waits or is absent, and every beat
    # of it is discarded because a section is active throughout
    assert counter(result, "unmarked", 1) == 2 * SECOND
    assert counter(result, "late", 1) == 2


def test_stale_section_drains_before_the_second_expiry_and_pairs():
    model = RuUplink(CFG)
    model.descriptor(desc(1020, 4, 0x3), 0)
    a, b = rows(8, 75), rows(8, 76)
    send(model, 0, source_section(1020, a), 2)
    cycle = send(model, 1, source_section(1020 - 3, rows(546, 77)), 2)
    send(model, 1, source_section(1020, b), cycle)
    result = model.run()
    assert result.exact
    assert [values(x) for x in result.beats] == sums([a, b])
    assert result.sections[0].absent == {}
    assert counter(result, "stale", 1) == 1
    assert counter(result, "late", 1) == 0
    assert counter(result, "unmarked", 1) == 0


def test_own_mark_after_the_second_expiry_is_absent_and_discarded():
    model = RuUplink(CFG)
    model.descriptor(desc(1030, 200, 0x3), 0)
    a, b = rows(400, 78), rows(400, 79)
    send(model, 0, source_section(1030, a), 2)
    cycle = send(model, 1, source_section(1030 - 5, rows(546, 80)), 2)
    cycle = send(model, 1, source_section(1030 - 4, rows(546, 81)), cycle)
    cycle = send(model, 1, junk(100, 82), cycle)
    send(model, 1, source_section(1030, b), cycle)
    result = model.run()
    assert result.exact
    assert [values(x) for x in result.beats] == a
    assert result.sections[0].absent == {1: "late"}
    assert counter(result, "stale", 1) == 2
    assert counter(result, "late", 1) == 1
    # The junk after the stale sections is counted, the stale sections and
    # the source's own section are not
    assert counter(result, "unmarked", 1) == 100


def test_second_expiry_in_a_stale_discard_lets_it_go_on():
    model = RuUplink(CFG)
    model.descriptor(desc(1040, 100, 0x3), 0)
    model.descriptor(desc(1041, 1, 0x3), 0)
    a = rows(200, 83)
    n0, n1 = rows(2, 84), rows(2, 85)
    cycle = send(model, 0, source_section(1040, a), 2)
    send(model, 0, source_section(1041, n0), cycle)
    # A stale section longer than the second expiry, at one beat a cycle
    cycle = send(model, 1, source_section(1040 - 1, rows(1400, 86)), 2)
    send(model, 1, source_section(1041, n1), cycle + 5)
    result = model.run()
    assert result.exact
    assert result.sections[0].absent == {1: "late"}
    assert result.sections[1].absent == {}
    assert [values(x) for x in section_of(result, 1)] == sums([n0, n1])
    assert counter(result, "stale", 1) == 1
    assert counter(result, "unmarked", 1) == 0
    assert counter(result, "late", 1) == 1


def test_tail_of_a_paired_section_is_not_counted_after_expiry():
    model = RuUplink(CFG)
    model.descriptor(desc(1050, 200, 0x3), 0)
    a, b = rows(400, 87), rows(10, 88)
    send(model, 0, source_section(1050, a), 2)
    # Source 1 stops after 4 beats and returns, while the section is still
    # active, with the rest of its 10-beat section and then junk
    beats = source_section(1050, b)
    cycle = send(model, 1, beats[:4], 2)
    cycle = send(model, 1, beats[4:], cycle + 2 * WINDOW)
    send(model, 1, junk(3, 89), cycle)
    result = model.run()
    assert result.exact
    assert result.sections[0].absent == {1: "late"}
    assert counter(result, "late", 1) == 1
    assert counter(result, "short", 1) == 0
    assert counter(result, "unmarked", 1) == 3


def test_persistence_after_the_second_expiry():
    model = RuUplink(CFG)
    model.descriptor(desc(1060, 2, 0x3), 0)
    model.descriptor(desc(1061, 2, 0x3), 0)
    a, n0 = rows(4, 90), rows(4, 91)
    cycle = send(model, 0, source_section(1060, a), 2)
    send(model, 0, source_section(1061, n0), cycle)
    send(model, 1, junk(SECOND + 10, 92), 2)
    result = model.run()
    assert result.exact
    assert [s.absent for s in result.sections] == [{1: "late"}, {1: "late"}]
    assert counter(result, "late", 1) == 2


def test_window_lowered_below_the_second_count():
    model = RuUplink(RuConfig(window_reset=65535))
    model.descriptor(desc(1070, 1, 0x3), 0)
    send(model, 0, source_section(1070, rows(2, 93)), 2)
    send(model, 1, junk(4000, 94), 2)
    model.window(100, 2000)
    result = model.run()
    assert result.exact
    assert counter(result, "late", 1) == 1
    for run in result.runs:
        assert 2000 < run.beats[0].issue <= 2010


def test_count_stops_at_its_limit():
    model = RuUplink(RuConfig(window_reset=65535))
    model.descriptor(desc(1080, 1, 0x1), 0)
    model.descriptor(desc(1081, 1, 0x2), 0)
    send(model, 1, source_section(1081, rows(2, 95)), 2)
    result = model.run()
    assert result.exact
    for run in result.runs:
        assert run.beats[0].issue >= 65535
    assert counter(result, "late", 0) == 1


# =============================================================================
# Lost beat against an expiry
# =============================================================================

FAST = CORNERS[0]
ACTIVE = 101
FIRST_EXPIRY = ACTIVE + WINDOW - 1
SECOND_EXPIRY = ACTIVE + SECOND - 1
SWEEP = range(-3, 4)


def lost_beat_run(junk_count, accepted, corners=(FAST,)):
    """Section 1300 of sources 0 and 1, then section 1301. Source 0 is on
    time. Source 1 sends junk_count unmarked beats, one a cycle from cycle
    2, and then its section 1301, whose marked beat gives d = 1 for 1300.
    With no junk the marked beat is accepted in cycle accepted. In the fast
    corner section 1300 is active from cycle 101 and its count reaches W
    and the second expiry in FIRST_EXPIRY and SECOND_EXPIRY."""
    model = RuUplink(CFG, corners)
    model.descriptor(desc(1300, 4, 0x3), ACTIVE - 1)
    model.descriptor(desc(1301, 1, 0x3), ACTIVE - 1)
    a, n0, n1 = rows(8, 96), rows(2, 97), rows(2, 98)
    cycle = send(model, 0, source_section(1300, a), 2)
    send(model, 0, source_section(1301, n0), cycle)
    cycle = send(model, 1, junk(junk_count, 99), 2) if junk_count else accepted
    send(model, 1, source_section(1301, n1), cycle)
    result = model.run()
    assert result.exact
    assert [values(x) for x in section_of(result, 0)] == a
    assert [values(x) for x in section_of(result, 1)] == sums([n0, n1])
    assert result.sections[1].absent == {}
    for name in ("stale", "short", "long"):
        assert counter(result, name, 1) == 0
    assert counter(result, "unmarked", 1) == junk_count
    return result


def source_events(result, name, source=1):
    return result.events.get(f"{name}[{source}]", [[]])[0]


@pytest.mark.parametrize("offset", SWEEP)
def test_lost_beat_at_the_second_expiry(offset):
    """Source 1 discards junk from the cycle section 1300 becomes active,
    so its head is never empty and only the second expiry applies. The
    marked beat reaches the head offset cycles after the second expiry.
    Before it the source is lost only. In the expiry cycle it is made absent
    by the expiry and counted lost and late. After it the source is absent
    and late, and the marked beat then stops the absent discard and waits
    for section 1301 with no further count."""
    arrival = SECOND_EXPIRY + offset
    result = lost_beat_run(arrival - ACTIVE, None)
    lost = source_events(result, "lost")
    late = source_events(result, "late")
    if offset < 0:
        assert (lost, late) == ([arrival], [])
        assert result.sections[0].absent == {1: "lost"}
    elif offset == 0:
        assert (lost, late) == ([arrival], [arrival])
        assert result.sections[0].absent == {1: "lost, late"}
    else:
        assert (lost, late) == ([], [SECOND_EXPIRY])
        assert result.sections[0].absent == {1: "late"}
    first_issue = result.runs[0].beats[0].issue
    assert first_issue == min(arrival, SECOND_EXPIRY) + 1


@pytest.mark.parametrize("offset", SWEEP)
def test_lost_beat_at_the_first_expiry(offset):
    """Source 1 is silent until its marked beat reaches its empty head
    offset cycles after the first expiry. A beat at the head in the expiry
    cycle prevents absence, so the source is lost only up to and including
    that cycle, and late only after it, with the marked beat waiting."""
    arrival = FIRST_EXPIRY + offset
    result = lost_beat_run(0, arrival - FAST.head)
    lost = source_events(result, "lost")
    late = source_events(result, "late")
    if offset <= 0:
        assert (lost, late) == ([arrival], [])
        assert result.sections[0].absent == {1: "lost"}
    else:
        assert (lost, late) == ([], [FIRST_EXPIRY])
        assert result.sections[0].absent == {1: "late"}


@pytest.mark.parametrize("junk_count", range(SECOND - 8, SECOND + 6))
def test_lost_beat_near_the_second_expiry_in_every_corner(junk_count):
    """In every timing corner the source is counted lost, late, or both in
    one cycle, never neither and never twice."""
    result = lost_beat_run(junk_count, None, CORNERS)
    for run in result.runs:
        events = {name: [cycle for cycle, key in run.events if key == f"{name}[1]"]
                  for name in ("lost", "late")}
        assert events["lost"] or events["late"], run.corner.name
        assert len(events["lost"]) <= 1 and len(events["late"]) <= 1, run.corner.name
        if events["lost"] and events["late"]:
            assert events["lost"] == events["late"], run.corner.name


# =============================================================================
# Descriptors
# =============================================================================

@pytest.mark.parametrize("fields", [
    dict(mask=0), dict(mask=0x4), dict(mask=0x8), dict(prb_count=0),
    dict(start_prb=200, prb_count=74), dict(start_prb=511, prb_count=1), dict(shift=3)])
def test_invalid_descriptors(fields):
    cfg = RuConfig(sources=2, window_reset=WINDOW)
    model = RuUplink(cfg)
    base = dict(section_id=900, tag=0, start_prb=0, prb_count=1, mask=0x1, shift=0)
    base.update(fields)
    model.descriptor(UlDescriptor(**base).pack(), 0)
    model.descriptor(desc(901, 1, 0x1), 0)
    good = rows(2, 61)
    send(model, 0, source_section(901, good), 2)
    result = model.run()
    assert counter(result, "ul_invalid") == 1
    assert [values(x) for x in result.beats] == good
    assert counter(result, "unmarked", 0) == 0


def test_largest_valid_descriptor():
    model = RuUplink(CFG)
    assert not UlDescriptor.unpack(desc(1, 1, 0xF, start_prb=272, shift=2)).problem(CFG)
    assert UlDescriptor.unpack(desc(1, 2, 0xF, start_prb=272)).problem(CFG)
    assert not UlDescriptor.unpack(desc(1, 273, 0xF)).problem(CFG)
    assert UlDescriptor.unpack(desc(1, 1, 0x4)).problem(RuConfig.SMALL)
    del model


# =============================================================================
# Counters and comparison
# =============================================================================

def test_stats_clear_counts_later_events():
    model = RuUplink(CFG)
    model.descriptor(desc(1000, 1, 0x1), 0)
    send(model, 0, [(0, 0, 0)] + source_section(1000, rows(2, 62)), 2)
    model.stats_clear(100)
    model.descriptor(desc(1001, 1, 0x1), 200)
    send(model, 0, [(0, 0, 0)] * 2 + source_section(1001, rows(2, 63)), 202)
    result = model.run()
    assert counter(result, "unmarked", 0) == 2
    assert counter(result, "ul_beats") == 2
    assert counter(result, "ul_sections") == 1


def test_check_counters_wraps():
    cfg = RuConfig.SMALL
    assert not check_counters(cfg, {"lost[0]": (19, 19)}, {"lost[0]": 3})
    assert check_counters(cfg, {"lost[0]": (19, 19)}, {"lost[0]": 15})
    assert check_counters(cfg, {"lost[0]": (0, 20)}, {"lost[0]": 1})


def test_compare_reports_each_field():
    model = RuUplink(CFG)
    model.descriptor(desc(1100, 1, 0x1, tag=3), 0)
    send(model, 0, source_section(1100, rows(2, 64)), 2)
    beats = model.run().beats
    observed = [b.key() for b in beats]
    assert not compare_beats(beats, observed)
    wrong = [(observed[0][0] ^ 1, observed[0][1], observed[0][2]),
             (observed[1][0], observed[1][1] ^ 2, 0)]
    errors = compare_beats(beats, wrong)
    assert len(errors) == 2 and "components [0]" in errors[0] and "TUSER" in errors[1]
    assert compare_beats(beats, observed[:1])
    assert not compare_beats(beats, observed[:1], complete=False)


def test_random_traffic_is_consistent():
    """Random sections with every source on time: each output beat is the
    sum of its sources' beats and every counter but the totals is zero."""
    rng = random.Random(77)
    model = RuUplink(RuConfig())
    data = {s: [] for s in range(4)}
    cycles = [0] * 4
    expected = []
    for number in range(30):
        mask = rng.randint(1, 15)
        prbs = rng.randint(1, 5)
        shift = rng.randint(0, 2)
        model.descriptor(desc(number, prbs, mask, shift=shift), number * 3)
        parts = []
        for source in range(4):
            if mask >> source & 1:
                block = rows(2 * prbs, 1000 * number + source, SAMPLE_MIN, SAMPLE_MAX)
                cycles[source] = send(model, source, source_section(number, block),
                                      cycles[source] + rng.randint(0, 20))
                parts.append(block)
        expected += [combine(list(p), shift)[0] for p in zip(*parts)]
    result = model.run()
    assert result.exact
    assert [values(b) for b in result.beats] == expected
    for name, s in itertools.product(("lost", "stale", "unmarked", "late", "short", "long"),
                                     range(4)):
        assert counter(result, name, s) == 0
    assert counter(result, "ul_sections") == 30
