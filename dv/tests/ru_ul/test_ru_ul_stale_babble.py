# =============================================================================
# test_ru_ul_stale_babble.py : second expiry against back-to-back stale sections
# =============================================================================

import bisect

import cocotb

from model.ru_ul_model import unpack_ul_user
from tb.ru_ul_env import RuEnv, figure, section_beats, watchdog
from test_ru_ul_window import (OUTPUT_SLACK, SMALL_WINDOW, STALE_PRBS, check_gaps, preload,
                               second_expiry)

STALE_BEATS     = 2 * STALE_PRBS
MASK            = 0x7
PHASE_MARGIN    = 8
OWN_PAUSE       = 40


# =============================================================================
# Stimulus
# =============================================================================

def stale_ids(env, first_id, sections, count):
    """IDs that are stale against every descriptor of the run. The first
    stale section meets the first descriptor at d = 65535, the last has the
    lowest d, 32768 against the last descriptor, and the others lie between."""
    base = (first_id + sections - 1 + 32768) & 0xFFFF
    room = 32767 - (sections - 1)
    ids = [(first_id - 1) & 0xFFFF]
    for _ in range(count - 2):
        ids.append((base + int(env.rng.integers(1, room))) & 0xFFFF)
    ids.append(base)
    return ids


def babble(env, ids, cut=()):
    """Back-to-back 273-PRB stale sections. A section listed in cut has no
    TLAST, so its discard ends at the next marked beat."""
    beats = []
    for number, section_id in enumerate(ids):
        rows = env.random_rows(STALE_BEATS)
        beats += section_beats(section_id, rows, last=number not in cut)
    return beats


# =============================================================================
# Checks
# =============================================================================

def accepted_by(cycles, cycle):
    """Source beats accepted up to and including a cycle."""
    return bisect.bisect_right(cycles, cycle)


def section_spans(env):
    """(first, last) output beat of every section, in order."""
    spans = []
    first = None
    for number, beat in enumerate(env.epoch_beats()):
        if unpack_ul_user(beat.tuser)["mark"]:
            first = number
        if beat.tlast and first is not None:
            spans.append((first, number))
            first = None
    return spans


def check_rate(env, errors, name):
    """Once its first beat is out, every masked source of a section is
    paired or absent and the output is always ready, so the rest of the
    section leaves one beat a cycle."""
    beats = env.epoch_beats()
    worst = 0
    for first, last in section_spans(env):
        for index in range(first + 1, last + 1):
            gap = beats[index].valid_cycle - beats[index - 1].valid_cycle
            worst = max(worst, gap)
            if gap != 1:
                errors.append(f"{name}: beat {index - first} of the section at cycle "
                              f"{beats[index].valid_cycle} came {gap} cycles after the one "
                              "before it, expected 1")
    figure(env.dut._log, f"{name}_longest_gap_inside_section_cycles", worst)


def check_discards(env, errors, name, babbler, sections, held, marks, second):
    """The babbler's port is full and its head is popped once a cycle while
    it discards, so the beats popped by a cycle are those accepted less C.
    At the first beat of each listed section the head must be in the middle
    of a stale section. The discard then goes on, while the source is
    absent or outside the mask, up to the next marked beat, which stays at
    the head, so once the discard is done and until the section ends the
    port holds exactly C beats behind that mark. A held section must also
    wait for its second expiry. Once the source has sent its last beat its
    port is no longer full, so the head is not measured after that. Returns
    the sections measured and those in which the mark was seen held."""
    depth = env.cfg.src_fifo_depth
    cycles = [item.cycle for item in env.accepted(babbler)]
    beats = env.epoch_beats()
    spans = section_spans(env)
    measured = checked = 0
    for number in sections:
        first, last = spans[number]
        start = beats[first].valid_cycle
        end = beats[last].valid_cycle
        wait = start - (beats[first - 1].valid_cycle if first else env.desc.accepted[0].cycle)
        if number in held and wait < second:
            errors.append(f"{name}: section {number} first beat {wait} cycles after the beat "
                          f"before it, before the second expiry at a count of {second}")
        if accepted_by(cycles, start) >= len(cycles):
            figure(env.dut._log, f"{name}_section{number}_head_at_release",
                   "not measured, the source has sent every beat")
            continue
        measured += 1
        head = accepted_by(cycles, start) - depth
        stale = head // STALE_BEATS
        phase = head - stale * STALE_BEATS
        figure(env.dut._log, f"{name}_section{number}_head_at_release",
               f"stale {stale} beat {phase}")
        if stale >= len(marks) - 1 or not PHASE_MARGIN <= phase <= STALE_BEATS - PHASE_MARGIN:
            errors.append(f"{name}: section {number} released with the babbler's head at "
                          f"beat {head} (stale section {stale}, beat {phase}), not inside a "
                          "stale discard")
            continue

        # Discard done with time to spare before the section ends
        mark = marks[stale + 1]
        probe = end - OUTPUT_SLACK
        if mark - head + PHASE_MARGIN >= probe - start:
            continue
        held_beats = accepted_by(cycles, probe)
        stalled = env.stall_cycles(babbler, probe - PHASE_MARGIN, probe + 1)
        figure(env.dut._log, f"{name}_section{number}_babbler_accepted_before_end",
               held_beats)
        if mark + depth > len(cycles):
            errors.append(f"{name}: section {number}, the babbler sends only {len(cycles)} "
                          f"beats, too few to fill its port behind beat {mark}")
        elif held_beats != mark + depth:
            errors.append(f"{name}: section {number}, {OUTPUT_SLACK} cycles before its last "
                          f"beat the babbler had {held_beats} beats accepted, expected "
                          f"{mark + depth} (discard through beat {mark - 1}, the marked beat "
                          f"{mark} held at the head, C = {depth})")
        if stalled != PHASE_MARGIN + 1:
            errors.append(f"{name}: section {number}, the babbler was stalled in {stalled} of "
                          f"the {PHASE_MARGIN + 1} cycles before cycle {probe + 1} while "
                          "its marked beat waits at the head")
        checked += 1
    figure(env.dut._log, f"{name}_sections_measured", measured)
    figure(env.dut._log, f"{name}_sections_with_mark_held_checked", checked)
    return measured, checked


def expect_counters(result, errors, expected):
    for counter, value in expected.items():
        if result.counters[counter] != (value, value):
            errors.append(f"model counts {counter} {result.counters[counter]}, the test "
                          f"meant {value}")


# =============================================================================
# Run
# =============================================================================

async def stale_babble_run(dut, seed, window, sizes, stale_count, cut=(), own=None,
                           masks=None, held=range(4), babbler=2, backpressure=0.0,
                           max_cycles=12_000):
    """The babbler sends stale_count back-to-back 273-PRB stale sections
    without a pause, while the other sources of the masks carry sections of
    the given sizes, of mask 0x7 unless masks gives others. Each held
    section waits for its second expiry, which falls in the middle of a
    stale discard. With own set, the babbler pauses after its stale
    sections and then sends its own section for that descriptor, which
    pairs. With backpressure on the output the window counts only while the
    output has room, which the ports do not show, so the output and
    counters are checked against the model but not the timing."""
    env = RuEnv(dut, seed=seed, max_cycles=max_cycles, backpressure=backpressure)
    await env.start()
    if window != env.cfg.window_reset:
        await env.set_window(window)
    second = second_expiry(env, window)
    name = (f"stale_babble_window{window}" + ("_own" if own is not None else "")
            + ("_unmasked" if masks and babbler == 2 else "")
            + (f"_source{babbler}" if babbler != 2 else "")
            + ("_backpressure" if backpressure else ""))

    masks = masks or [MASK] * len(sizes)
    plan = [env.section(prbs, mask) for prbs, mask in zip(sizes, masks)]
    ids = stale_ids(env, plan[0].desc.section_id, len(plan), stale_count)
    union = 0
    for mask in masks:
        union |= mask
    carriers = [source for source in range(env.cfg.sources)
                if (union >> source) & 1 and source != babbler]
    traffic = {source: [beat for section in plan for beat in section.beats.get(source, [])]
               for source in carriers}
    traffic[babbler] = babble(env, ids, cut)
    masked = [number for number, mask in enumerate(masks) if (mask >> babbler) & 1]
    marks = [number * STALE_BEATS for number in range(stale_count + 1)]
    if own is not None:
        own_beats = list(plan[own].beats[babbler])
        own_beats[0].gap = OWN_PAUSE
        traffic[babbler] += own_beats
    await preload(env, traffic)
    for section in plan:
        env.send_desc(section.desc)
    await env.drain(quiet=second + 64, limit=max_cycles - 1_000)
    result = await env.finish(log=dut._log)

    errors = []
    count = len(plan)
    total = sum(2 * prbs for prbs in sizes)
    if len(env.epoch_beats()) != total:
        errors.append(f"{len(env.epoch_beats())} output beats, expected {total}")
    if not backpressure:
        check_gaps(env, second, errors, name, held=True)
        check_rate(env, errors, name)
        watched = sorted(set(held) | {number for number in range(count)
                                      if number not in masked and number - 1 in held})
        measured, checked = check_discards(env, errors, name, babbler, watched, set(held),
                                           marks, second)
        if measured < 4:
            errors.append(f"{name}: the babbler's head measured at the release of only "
                          f"{measured} sections, the test needs 4")
        if checked < 2:
            errors.append(f"{name}: only {checked} sections end with the babbler's marked "
                          "beat waiting at its head, the test needs 2")

    # Model against the intent of the stimulus
    absent = [section.absent for section in result.sections]
    figure(dut._log, f"{name}_absent", absent)
    intended = [{babbler: "late"} if number in masked and number != own else {}
                for number in range(count)]
    if absent != intended:
        errors.append(f"model absence {absent}, the test meant {intended}")
    late = len(masked) - (own is not None)
    expected = {"stale": stale_count, "late": late, "unmarked": 0, "lost": 0, "short": 0,
                "long": 0}
    expected = {f"{counter}[{babbler}]": value for counter, value in expected.items()}
    expected["ul_sections"] = count
    expect_counters(result, errors, expected)
    if own is not None:
        section = result.sections[own].number
        contributing = [beat for beat in result.beats if beat.section == section
                        and any(source == babbler for source, _ in beat.inputs)]
        if len(contributing) != 2 * sizes[own]:
            errors.append(f"model takes {len(contributing)} beats of section {own} from "
                          f"source {babbler}, expected {2 * sizes[own]}")
    assert not errors, "\n".join(errors)


# =============================================================================
# Tests
# =============================================================================

BABBLE_SIZES    = [8, 273, 20, 273, 6]
UNMASKED_SIZES  = [2, 273, 20, 273, 6]
UNMASKED_MASKS  = [MASK, 0x3, MASK, MASK, MASK]


@cocotb.test(**watchdog(12_000))
async def test_stale_babble_small_window(dut):
    """WINDOW 16: 11 stale sections, the tenth without TLAST, against five
    sections of 8, 273, 20, 273 and 6 PRBs."""
    await stale_babble_run(dut, 71, SMALL_WINDOW, BABBLE_SIZES, 11, cut=(9,))


@cocotb.test(**watchdog(14_000))
async def test_stale_babble_window_512(dut):
    """WINDOW 512: 13 stale sections, the twelfth without TLAST, against the
    same five section sizes."""
    await stale_babble_run(dut, 72, 512, BABBLE_SIZES, 13, cut=(11,), max_cycles=14_000)


@cocotb.test(**watchdog(12_000))
async def test_stale_babble_then_own_section(dut):
    """WINDOW 16: 10 stale sections, a pause, then source 2's own 80-PRB
    section for the fifth descriptor, which waits at the head while the
    fourth section completes and then pairs."""
    await stale_babble_run(dut, 73, SMALL_WINDOW, BABBLE_SIZES[:4] + [80, 4], 10, own=4)


@cocotb.test(**watchdog(12_000))
async def test_stale_babble_unmasked_small_window(dut):
    """WINDOW 16: the second section leaves source 2 out of its mask, and
    the discard under way when it becomes active goes on to the third stale
    section's mark. The third stale section has no TLAST. The last section
    ends while the last stale section is still being discarded."""
    await stale_babble_run(dut, 74, SMALL_WINDOW, UNMASKED_SIZES, 11, cut=(2,),
                           masks=UNMASKED_MASKS, held=(0, 2, 3, 4))


@cocotb.test(**watchdog(14_000))
async def test_stale_babble_unmasked_window_512(dut):
    """WINDOW 512, the same masks and section sizes with 12 stale
    sections."""
    await stale_babble_run(dut, 75, 512, UNMASKED_SIZES, 12, cut=(2,),
                           masks=UNMASKED_MASKS, held=(0, 2, 3, 4), max_cycles=14_000)


@cocotb.test(**watchdog(14_000))
async def test_stale_babble_source0_four_sources(dut):
    """WINDOW 512: source 0 babbles with 13 stale sections, the twelfth
    without TLAST, and sources 1 to 3 carry the five sections, all of mask
    0xF."""
    await stale_babble_run(dut, 76, 512, BABBLE_SIZES, 13, cut=(11,), masks=[0xF] * 5,
                           babbler=0, max_cycles=14_000)


@cocotb.test(**watchdog(20_000))
async def test_stale_babble_backpressure(dut):
    """WINDOW 16 with TREADY of the output low in 30% of the cycles: the
    count stops while the output is full and the stale discard does not, and
    the output and counters still match the model."""
    await stale_babble_run(dut, 77, SMALL_WINDOW, BABBLE_SIZES, 11, backpressure=0.3,
                           max_cycles=20_000)
