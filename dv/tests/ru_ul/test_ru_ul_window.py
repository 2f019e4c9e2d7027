# =============================================================================
# test_ru_ul_window.py : window limits and the second expiry
# =============================================================================

import cocotb

from model.ru_ul_model import pack_components, src_user, unpack_ul_user
from tb.ru_ul_env import RuEnv, SrcBeat, figure, section_beats, watchdog

PRELOAD_CYCLES  = 300
OUTPUT_SLACK    = 16
STALE_PRBS      = 273
SMALL_WINDOW    = 16


def second_expiry(env, window):
    return max(window, 1) + 4 * env.cfg.prb_limit + 2


def junk_beats(env, count, last_every=0):
    """Unmarked beats with random data, TLAST on every last_every-th."""
    beats = []
    for index, row in enumerate(env.random_rows(count)):
        last = int(bool(last_every) and (index + 1) % last_every == 0)
        beats.append(SrcBeat(pack_components(row), src_user(0), last))
    return beats


def stale_beats(env, section_id, prbs=STALE_PRBS):
    return section_beats(section_id, env.random_rows(2 * prbs))


async def preload(env, plan):
    """Queues the source traffic, waits until every FIFO has filled with no
    section active, then queues the descriptors. Sources that stream junk
    then have a beat at their head in every cycle of the sections."""
    for source, beats in plan.items():
        env.send_beats(source, beats)
    await env.cycles(PRELOAD_CYCLES)


def check_gaps(env, second, errors, name, held=False):
    """The next output beat is issued no later than the cycle after the
    count reaches the second expiry, and every cycle counts while a source
    streams and the output is ready. The count also clears in the cycle a
    section becomes active, one cycle after the last beat of the section
    before. With the output always ready the issue and valid cycles differ
    by a constant, so the gaps are those of the issue. The first beat is
    measured from the first descriptor's acceptance, with OUTPUT_SLACK
    cycles for the queue and output latency that the specification leaves
    free. With held true a source holds the first section with a beat at
    its head in every cycle, so the count must reach the second expiry
    before its first beat."""
    beats = env.epoch_beats()
    worst = 0
    if beats:
        wait = beats[0].valid_cycle - env.desc.accepted[0].cycle
        figure(env.dut._log, f"{name}_first_beat_wait_cycles", wait)
        if wait > second + OUTPUT_SLACK:
            errors.append(f"{name}: first output beat {wait} cycles after the first "
                          f"descriptor, bound {second + OUTPUT_SLACK}")
        if held and wait < second:
            errors.append(f"{name}: first output beat {wait} cycles after the first "
                          f"descriptor, before the second expiry at a count of {second}")
    for before, beat in zip(beats, beats[1:]):
        first = unpack_ul_user(beat.tuser)["mark"]
        limit = second + (2 if first else 1)
        gap = beat.valid_cycle - before.valid_cycle
        worst = max(worst, gap)
        if gap > limit:
            where = "first beat of a section" if first else "beat inside a section"
            errors.append(f"{name}: {where} {gap} cycles after the beat before it at cycle "
                          f"{beat.valid_cycle}, bound {limit}")
    figure(env.dut._log, f"{name}_longest_output_gap_cycles", worst)
    return worst


# =============================================================================
# Window of 0 and 1
# =============================================================================

async def small_window_run(dut, seed, window):
    """Section A is paired from preloaded heads and source 1 stops after 6
    beats, so it expires at once. Section B finds source 1 empty and keeps
    it absent. Section C pairs again from preloaded heads. In section D
    source 1 is 12 cycles behind source 0 and is absent."""
    env = RuEnv(dut, seed=seed, max_cycles=3_000)
    await env.start()
    await env.set_window(window)

    first = env.section(10, 0x3)
    hold = env.section(4, 0x3)
    env.send_beats(0, first.beats[0] + hold.beats[0])
    env.send_beats(1, first.beats[1][:6])
    await env.cycles(40)
    env.send_desc(first.desc)
    env.send_desc(hold.desc)
    await env.output_count(28, limit=300)

    back = env.section(3, 0x3)
    env.send(back, desc=False)
    await env.cycles(40)
    env.send_desc(back.desc)
    await env.output_count(34, limit=300)

    # Source 1 sends 10 beats of its section, all of them discarded while
    # section D is active
    behind = env.section(20, 0x3)
    env.send_desc(behind.desc)
    await env.cycles(20)
    env.send_beats(0, behind.beats[0])
    short = section_beats(behind.desc.section_id, behind.data[1][:10])
    env.send_beats(1, short, first_gap=12)
    await env.drain(quiet=64)
    result = await env.finish(log=dut._log)

    absent = [section.absent for section in result.sections]
    assert absent == [{1: "late"}, {1: "late"}, {}, {1: "late"}], f"model absence {absent}"
    beats = env.epoch_beats()
    figure(dut._log, f"window{window}_gap_after_stop_cycles",
           beats[6].valid_cycle - beats[5].valid_cycle)


@cocotb.test(**watchdog(3_000))
async def test_window_zero(dut):
    """WINDOW 0 acts as 1: a source that stops in mid-section, is empty when
    the next section starts, or is 12 cycles behind is absent, and preloaded
    heads pair."""
    await small_window_run(dut, 51, 0)


@cocotb.test(**watchdog(3_000))
async def test_window_one(dut):
    """WINDOW 1, the same sections as with 0."""
    await small_window_run(dut, 52, 1)


# =============================================================================
# Window of 65535
# =============================================================================

@cocotb.test(**watchdog(6_000))
async def test_window_max_late_source_pairs(dut):
    """WINDOW 65535: source 1 is 3000 cycles behind source 0 and still
    pairs."""
    env = RuEnv(dut, seed=53, max_cycles=6_000)
    await env.start()
    await env.set_window(65535)
    section = env.section(100, 0x3)
    env.send_desc(section.desc)
    env.send_beats(0, section.beats[0])
    env.send_beats(1, section.beats[1], first_gap=3_000)
    await env.drain(quiet=64, limit=5_000)
    result = await env.finish(log=dut._log)
    assert result.sections[0].absent == {}, f"model absence {result.sections[0].absent}"
    lead = env.accepted(1)[0].cycle - env.accepted(0)[0].cycle
    assert lead >= 3_000, f"source 1 only {lead} cycles behind"


@cocotb.test(**watchdog(6_000))
async def test_window_max_written_down(dut):
    """WINDOW 65535 with source 1 silent. Written to 1000 with the count near
    1500, the section expires at the next counting cycle. In the next
    section, of sources 0 and 2 with source 2 silent, WINDOW 65535 is
    written to 800 with the count near 300, and the section expires when
    the count reaches 800."""
    env = RuEnv(dut, seed=54, max_cycles=6_000)
    await env.start()
    errors = []
    await env.set_window(65535)

    first = env.section(2, 0x3)
    env.send(first, sources=(0,))
    await env.wait_for(lambda: env.src.empty, 100, "source 0 beats")
    await env.cycles(1_500)
    written = await env.set_window(1_000)
    await env.output_count(4, limit=200)
    expiry = env.epoch_beats()[0].valid_cycle - written.cycle
    figure(dut._log, "window_max_lowered_first_beat_after_write_cycles", expiry)
    if expiry > OUTPUT_SLACK:
        errors.append(f"first beat {expiry} cycles after WINDOW was lowered below the count")

    # Source 1 stays silent and absent by persistence, so the second
    # section waits for source 2
    await env.cycles(40)
    await env.set_window(65535)
    second = env.section(2, 0x5)
    env.send(second, sources=(0,))
    await env.wait_for(lambda: env.src.empty, 100, "source 0 beats")
    start = env.accepted(0)[-4].cycle
    await env.cycles(300)
    await env.set_window(800)
    await env.output_count(8, limit=1_000)
    wait = env.epoch_beats()[4].valid_cycle - start
    figure(dut._log, "window_lowered_above_count_first_beat_cycles", wait)
    if not 800 <= wait <= 800 + OUTPUT_SLACK:
        errors.append(f"first beat {wait} cycles after the marked beat of source 0, "
                      f"window 800")
    await env.drain(quiet=64)
    result = await env.finish(log=dut._log)
    absent = [section.absent for section in result.sections]
    if absent != [{1: "late"}, {2: "late"}]:
        errors.append(f"model absence {absent}")
    assert not errors, "\n".join(errors)


# =============================================================================
# Second expiry
# =============================================================================

async def babble_run(dut, seed, window):
    """The last source but one streams unmarked beats without a pause and
    the last source a stale 273-PRB section and then unmarked beats, while
    the others (sources 0 and 1 of four) carry eight 20-PRB sections of
    every source. Every section completes, the output waits no longer than
    the second expiry, and the output and counters match the model."""
    env = RuEnv(dut, seed=seed, max_cycles=20_000)
    await env.start()
    if window != env.cfg.window_reset:
        await env.set_window(window)
    second = second_expiry(env, window)
    junk, stale = env.cfg.sources - 2, env.cfg.sources - 1
    plan = [env.section(20, env.full_mask, shift=1) for _ in range(8)]
    traffic = {source: [beat for section in plan for beat in section.beats[source]]
               for source in range(junk)}
    traffic[junk] = junk_beats(env, 5_000, last_every=37)
    first_id = plan[0].desc.section_id
    traffic[stale] = stale_beats(env, (first_id - 9) & 0xFFFF) + junk_beats(env, 3_000)
    await preload(env, traffic)
    for section in plan:
        env.send_desc(section.desc)
    await env.drain(quiet=second + 64, limit=18_000)
    result = await env.finish(log=dut._log)

    errors = []
    if len(env.epoch_beats()) != 8 * 40:
        errors.append(f"{len(env.epoch_beats())} output beats, expected {8 * 40}")
    check_gaps(env, second, errors, f"babble_window{window}", held=True)
    late = [section.absent for section in result.sections]
    figure(dut._log, f"babble_window{window}_absent", late)
    for source, count in ((junk, 5_000), (stale, 3_000)):
        counted = result.counters[f"unmarked[{source}]"]
        if counted != (count, count):
            errors.append(f"model counts {counted} unmarked at source {source}")
    if not all(junk in absent and stale in absent for absent in late):
        errors.append(f"model absence {late}")
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(20_000))
async def test_babble_window_512(dut):
    """Junk without a pause at two masked sources, WINDOW 512."""
    await babble_run(dut, 55, 512)


@cocotb.test(**watchdog(20_000))
async def test_babble_small_window(dut):
    """Junk without a pause at two masked sources, WINDOW 16."""
    await babble_run(dut, 56, SMALL_WINDOW)


@cocotb.test(**watchdog(70_000))
async def test_babble_window_max(dut):
    """WINDOW 65535: source 1 streams unmarked beats without a pause, so
    the section waits until the count reaches 66629, beyond 16 bits, and
    then completes with source 1 absent and every junk beat counted."""
    env = RuEnv(dut, seed=61, max_cycles=70_000)
    await env.start()
    await env.set_window(65535)
    second = second_expiry(env, 65535)
    section = env.section(STALE_PRBS, 0x3)
    junk = second + 300
    await preload(env, {0: section.beats[0], 1: junk_beats(env, junk)})
    env.send_desc(section.desc)
    await env.drain(quiet=256, limit=69_000)
    result = await env.finish(log=dut._log)

    errors = []
    check_gaps(env, second, errors, "babble_window65535", held=True)
    if result.sections[0].absent != {1: "late"}:
        errors.append(f"model absence {result.sections[0].absent}")
    if result.counters["unmarked[1]"] != (junk, junk):
        errors.append(f"model counts {result.counters['unmarked[1]']} unmarked, "
                      f"expected {junk}")
    assert not errors, "\n".join(errors)


async def stale_then_own_run(dut, seed, window, after):
    """Source 1 sends stale 273-PRB sections and then its own section of a
    273-PRB section, source 0 its own at once. With after false one stale
    section drains well before the second expiry and source 1 pairs. With
    after true two stale sections and unmarked beats hold its marked beat
    back past the second expiry, so it is absent, and its own section, cut
    to 40 beats with TLAST, is discarded while the section is active. It
    pairs in the next section."""
    env = RuEnv(dut, seed=seed, max_cycles=12_000)
    await env.start()
    if window != env.cfg.window_reset:
        await env.set_window(window)
    second = second_expiry(env, window)
    section = env.section(STALE_PRBS, 0x3)
    follow = env.section(4, 0x3)
    section_id = section.desc.section_id
    late = stale_beats(env, (section_id - 3) & 0xFFFF)
    junk = 0
    own = section.beats[1]
    if after:
        late += stale_beats(env, (section_id - 2) & 0xFFFF)
        junk = max(0, second + 150 - len(late))
        late += junk_beats(env, junk)
        own = section_beats(section_id, section.data[1][:40])
    await preload(env, {0: section.beats[0] + follow.beats[0],
                        1: late + own + follow.beats[1]})
    env.send_desc(section.desc)
    env.send_desc(follow.desc)
    await env.drain(quiet=second + 64, limit=10_000)
    result = await env.finish(log=dut._log)

    errors = []
    name = f"stale_{'after' if after else 'before'}_window{window}"
    check_gaps(env, second, errors, name, held=after)
    absent = [s.absent for s in result.sections]
    expected = [{1: "late"}, {}] if after else [{}, {}]
    if absent != expected:
        errors.append(f"model absence {absent}, the test meant {expected}")
    stale = 2 if after else 1
    if result.counters["stale[1]"] != (stale, stale):
        errors.append(f"model counts {result.counters['stale[1]']} stale, expected {stale}")
    if result.counters["unmarked[1]"] != (junk, junk):
        errors.append(f"model counts {result.counters['unmarked[1]']} unmarked, "
                      f"expected {junk}")
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(8_000))
async def test_stale_drains_before_second_expiry_512(dut):
    """A 273-PRB stale section drains and source 1 pairs, WINDOW 512."""
    await stale_then_own_run(dut, 57, 512, after=False)


@cocotb.test(**watchdog(8_000))
async def test_stale_drains_before_second_expiry_small(dut):
    """A 273-PRB stale section drains and source 1 pairs, WINDOW 16."""
    await stale_then_own_run(dut, 58, SMALL_WINDOW, after=False)


@cocotb.test(**watchdog(10_000))
async def test_own_mark_after_second_expiry_512(dut):
    """Source 1's marked beat comes after the second expiry, WINDOW 512."""
    await stale_then_own_run(dut, 59, 512, after=True)


@cocotb.test(**watchdog(10_000))
async def test_own_mark_after_second_expiry_small(dut):
    """Source 1's marked beat comes after the second expiry, WINDOW 16."""
    await stale_then_own_run(dut, 60, SMALL_WINDOW, after=True)


# =============================================================================
# Junk while absent
# =============================================================================

@cocotb.test(**watchdog(3_000))
async def test_absent_tail_and_junk(dut):
    """WINDOW 64: source 1 pairs, stops after 4 beats of its 10-beat section
    and is made absent. While the 300-beat section is still active it sends
    the other 6 beats, through TLAST, and 5 unmarked beats. The tail is
    discarded without a count and the 5 beats are counted unmarked."""
    env = RuEnv(dut, seed=62, max_cycles=3_000)
    await env.start()
    await env.set_window(64)
    section = env.section(150, 0x3)
    env.send_desc(section.desc)
    env.send_beats(0, section.beats[0])
    own = section_beats(section.desc.section_id, section.data[1][:10])
    env.send_beats(1, own[:4])
    tail = own[4:] + junk_beats(env, 5)
    tail[0].gap = 200
    env.send_beats(1, tail)
    await env.drain(quiet=128)
    result = await env.finish(log=dut._log)

    errors = []
    taken = [item.cycle for item in env.accepted(1)]
    last_out = env.epoch_beats()[-1].valid_cycle
    if taken[-1] + 16 > last_out:
        errors.append(f"the last junk beat was taken in cycle {taken[-1]}, too close to the "
                      f"end of the section in cycle {last_out}")
    for name, value in (("late[1]", 1), ("unmarked[1]", 5), ("short[1]", 0)):
        if result.counters[name] != (value, value):
            errors.append(f"model counts {name} {result.counters[name]}, expected {value}")
    assert not errors, "\n".join(errors)


# =============================================================================
# Reset
# =============================================================================

@cocotb.test(**watchdog(4_000))
async def test_reset_in_second_expiry_count(dut):
    """WINDOW 16. Source 1 is made absent in a section of sources 0 and 1
    and stays silent. A section of sources 0 and 2 is then counting towards
    its second expiry against unmarked beats at source 2 when the block is
    reset. In the first cycle after the reset WINDOW is written to 100,
    and a section of sources 0 and 1 with source 1 silent waits out that
    window, because the reset ended the persistence of source 1."""
    env = RuEnv(dut, seed=63, max_cycles=4_000)
    await env.start()
    await env.set_window(SMALL_WINDOW)
    second = second_expiry(env, SMALL_WINDOW)

    first = env.section(2, 0x3)
    env.send(first, sources=(0,))
    await env.output_count(4, limit=200)
    held = env.section(4, 0x5)
    env.send_beats(2, junk_beats(env, 3_000))
    await env.cycles(200)
    env.send(held, sources=(0,))
    await env.cycles(second // 2)

    errors = []
    if len(env.epoch_beats()) != 4:
        errors.append(f"{len(env.epoch_beats())} beats before the reset, expected the 4 of "
                      "the first section")
    await env.reset(cycles=4)
    await env.set_window(100)
    await env.enable_traffic()

    after = env.section(2, 0x3)
    env.send(after, sources=(0,))
    await env.drain(quiet=256)
    result = await env.finish(log=dut._log)

    marked = env.accepted(0)[0].cycle
    wait = env.epoch_beats()[0].valid_cycle - marked
    figure(dut._log, "window_after_reset_first_beat_wait_cycles", wait)
    if not 100 <= wait <= 100 + OUTPUT_SLACK:
        errors.append(f"first beat after the reset {wait} cycles after the marked beat of "
                      "source 0, window 100")
    if result.sections[0].absent != {1: "late"}:
        errors.append(f"model absence {result.sections[0].absent}")
    assert not errors, "\n".join(errors)
