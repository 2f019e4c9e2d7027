# =============================================================================
# test_ru_ul_review.py : design review cases RU-1, RU-2, RU-3 and RU-5
# =============================================================================

import cocotb

from model.ru_ul_model import unpack_ul_user
from tb.ru_ul_env import RuEnv, figure, watchdog


def sections_out(beats):
    """Output beats grouped by section, by their marks."""
    groups = []
    for beat in beats:
        if unpack_ul_user(beat.tuser)["mark"] or not groups:
            groups.append([])
        groups[-1].append(beat)
    return groups


def fills(group):
    return [unpack_ul_user(beat.tuser)["fill"] for beat in group]


# =============================================================================
# RU-1
# =============================================================================

@cocotb.test(**watchdog(4_000))
async def test_ru1_link_down(dut):
    """RU-1: descriptor N masks the last source only and N+1 sources 0 and
    1, and the last source's link is down. The window runs out with the
    traffic of sources 0 and 1 waiting, section N completes as zeros and
    the later sections, which leave the last source out, arrive whole."""
    env = RuEnv(dut, seed=21, max_cycles=4_000)
    await env.start()
    dead = env.cfg.sources - 1
    window = env.ctrl["window"]
    plan = [env.section(6, 1 << dead), env.section(4, 0x3)]
    plan += [env.section(int(env.rng.integers(1, 9)),
                         int(env.rng.choice(list(range(1, 1 << dead)))))
             for _ in range(6)]
    for section in plan:
        env.send_desc(section.desc)
    for section in plan[1:]:
        env.send(section, desc=False)
    await env.drain()
    result = await env.finish(log=dut._log)

    errors = []
    groups = sections_out(env.epoch_beats())
    if len(groups) != len(plan):
        errors.append(f"{len(groups)} sections sent, expected {len(plan)}")
    elif fills(groups[0]) != [1] * 12:
        errors.append(f"section N fill flags {fills(groups[0])}, expected all set")
    elif any(any(fills(group)) for group in groups[1:]):
        errors.append("a later section has fill flags")
    first_in = min(env.accepted(s)[0].cycle for s in (0, 1))
    wait = groups[0][0].valid_cycle - first_in
    figure(dut._log, "ru1_window_wait_cycles", wait)
    if wait < window:
        errors.append(f"section N sent {wait} cycles after traffic waited, window {window}")
    late = result.counters[f"late[{dead}]"]
    if late != (1, 1) or result.counters["ul_zero_sections"] != (1, 1):
        errors.append(f"model counts {late} late, "
                      f"{result.counters['ul_zero_sections']} zero sections")
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(4_000))
async def test_ru1_sources_stop_mid_section(dut):
    """RU-1: both masked sources of a section stop in mid-section while
    source 2 has traffic for the next section. The window runs out, the
    rest of the section is zeros with the fill flag, the next section is
    whole, and the two sources are paired again once they return."""
    env = RuEnv(dut, seed=22, max_cycles=4_000)
    await env.start()
    cut = env.section(20, 0x3)
    follow = env.section(5, 0x4)
    env.send_desc(cut.desc)
    env.send_desc(follow.desc)
    for source in (0, 1):
        beats = list(cut.beats[source][:15])
        env.send_beats(source, beats)
    env.send(follow, desc=False)
    await env.output_count(40 + 10, limit=2_000)

    # The sources return with a new section before its descriptor
    back = env.section(3, 0x3)
    env.send(back, desc=False)
    await env.wait_for(lambda: env.src.empty, 200, "returning beats")
    await env.cycles(50)
    env.send_desc(back.desc)
    await env.drain()
    result = await env.finish(log=dut._log)

    errors = []
    groups = sections_out(env.epoch_beats())
    if [len(g) for g in groups] != [40, 10, 6]:
        errors.append(f"section lengths {[len(g) for g in groups]}, expected [40, 10, 6]")
    else:
        if fills(groups[0]) != [0] * 15 + [1] * 25:
            errors.append(f"fill flags of the cut section {fills(groups[0])}")
        if any(fills(groups[1])) or any(fills(groups[2])):
            errors.append("fill flags after the cut section")
    absent = result.sections[0].absent
    if absent != {0: "late", 1: "late"} or result.sections[2].absent:
        errors.append(f"model absence {[s.absent for s in result.sections]}")
    assert not errors, "\n".join(errors)


# =============================================================================
# RU-2
# =============================================================================

@cocotb.test(**watchdog(7_000))
async def test_ru2_dead_source(dut):
    """RU-2: every section masks every built source, the last source is dead
    for five 273-PRB sections at full load. After the first window the
    output carries one beat a cycle; the source then returns and is paired
    again."""
    env = RuEnv(dut, seed=23, max_cycles=7_000)
    await env.start()
    plan = [env.section(273, env.full_mask, shift=2, start_prb=0) for _ in range(8)]
    dead = 5
    last = env.cfg.sources - 1
    for section in plan:
        env.send_desc(section.desc)
    for source in range(last):
        env.send_beats(source, [b for s in plan for b in s.beats[source]])

    # The last source returns in the middle of the last dead section
    await env.output_count(546 * (dead - 1) + 273, limit=5_000)
    env.send_beats(last, [b for s in plan[dead:] for b in s.beats[last]])
    await env.drain()
    result = await env.finish(log=dut._log)

    errors = []
    beats = env.epoch_beats()
    dead_beats = beats[:546 * dead]
    span = dead_beats[-1].cycle - dead_beats[0].cycle
    rate = (len(dead_beats) - 1) / span
    whole = (len(beats) - 1) / (beats[-1].cycle - beats[0].cycle)
    figure(dut._log, "ru2_dead_beats_per_cycle", rate)
    figure(dut._log, "ru2_all_beats_per_cycle", whole)
    first_in = min(env.accepted(s)[0].cycle for s in range(last))
    figure(dut._log, "ru2_first_beat_wait_cycles", beats[0].valid_cycle - first_in)
    if span != len(dead_beats) - 1:
        errors.append(f"{len(dead_beats)} beats of the dead sections took {span + 1} cycles")
    if whole < 0.999:
        errors.append(f"{whole:.4f} beats a cycle over the whole run")
    wanted = {number: {last: "late"} for number in range(dead)}
    got = {s.number: s.absent for s in result.sections if s.absent}
    if got != wanted:
        errors.append(f"model absence {got}, expected {wanted}")
    assert not errors, "\n".join(errors)


# =============================================================================
# RU-3
# =============================================================================

def check_sequence(groups, plan, zero_numbers):
    errors = []
    if len(groups) != len(plan):
        return [f"{len(groups)} sections sent, expected {len(plan)}"]
    tags = [unpack_ul_user(group[0].tuser)["tag"] for group in groups]
    expected = [(tags[0] + number) % 16 for number in range(len(plan))]
    if tags != expected:
        errors.append(f"output tags {tags}, expected consecutive {expected}")
    for number, (group, section) in enumerate(zip(groups, plan)):
        if len(group) != section.length:
            errors.append(f"section {number}: {len(group)} beats, expected {section.length}")
        want = 1 if number in zero_numbers else 0
        if fills(group) != [want] * len(group):
            errors.append(f"section {number}: fill flags {fills(group)}")
        ids = {unpack_ul_user(beat.tuser)["section_id"] for beat in group}
        if ids != {section.desc.section_id}:
            errors.append(f"section {number}: section IDs {ids}")
    return errors


@cocotb.test(**watchdog(3_000))
async def test_ru3_sixteen_lost_sections(dut):
    """RU-3: sixteen consecutive sections whose masked sources have all lost
    their sections, then good sections: every section in order with
    consecutive tags, the fill flag on exactly the sixteen, and each later
    section paired."""
    env = RuEnv(dut, seed=24, max_cycles=3_000, backpressure=0.3)
    await env.start()
    rng = env.rng
    plan = [env.section(2, env.full_mask)]
    plan += [env.section(int(rng.integers(1, 4)), int(rng.integers(1, env.full_mask + 1)))
             for _ in range(16)]
    plan += [env.section(int(rng.integers(1, 6)), env.full_mask) for _ in range(6)]
    for section in plan:
        env.send_desc(section.desc)
    for number, section in enumerate(plan):
        if not 1 <= number <= 16:
            env.send(section, desc=False)
    await env.drain()
    await env.finish(log=dut._log)
    errors = check_sequence(sections_out(env.epoch_beats()), plan, range(1, 17))
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(4_000))
async def test_ru3_sixteen_absent_by_window(dut):
    """RU-3: sixteen consecutive sections masking sources 0 and 1 while both
    are down and source 2 has traffic waiting. The first runs out the window
    and the other fifteen go without a wait; then the good sections follow,
    all in order with consecutive tags."""
    env = RuEnv(dut, seed=25, max_cycles=4_000)
    await env.start()
    plan = [env.section(1, 0x3) for _ in range(16)]
    plan.append(env.section(4, 0x4))
    for section in plan:
        env.send_desc(section.desc)
    env.send(plan[-1], desc=False)
    await env.output_count(2 * 16 + 8, limit=2_000)
    await env.cycles(100)

    # Sources 0 and 1 return before the descriptors of the good sections
    masks = [mask for mask in range(env.full_mask + 1) if mask & 0x3 == 0x3]
    good = [env.section(int(env.rng.integers(1, 5)), int(env.rng.choice(masks)))
            for _ in range(5)]
    for section in good:
        env.send(section, desc=False)
    await env.wait_for(lambda: env.src[0].empty and env.src[1].empty, 300, "returning beats")
    await env.cycles(50)
    for section in good:
        env.send_desc(section.desc)
    await env.drain()
    result = await env.finish(log=dut._log)

    plan += good
    errors = check_sequence(sections_out(env.epoch_beats()), plan, range(16))
    beats = env.epoch_beats()
    zero_span = beats[31].cycle - beats[0].cycle
    figure(dut._log, "ru3_sixteen_zero_sections_cycles", zero_span + 1)
    if zero_span != 31:
        errors.append(f"the 32 beats of the sixteen zero sections took {zero_span + 1} cycles")
    if result.counters["late[0]"] != (16, 16):
        errors.append(f"model counts {result.counters['late[0]']} late for source 0")
    assert not errors, "\n".join(errors)


# =============================================================================
# RU-5
# =============================================================================

@cocotb.test(**watchdog(3_000))
async def test_ru5_skew_200(dut):
    """RU-5: the last source runs 200 cycles behind the others through
    back-to-back sections with WINDOW at its reset value (512 shipped, 300
    at the medium size): nothing is lost or late."""
    env = RuEnv(dut, seed=26, max_cycles=3_000)
    await env.start()
    last = env.cfg.sources - 1
    plan = [env.section(int(env.rng.integers(20, 80)), env.full_mask, shift=1)
            for _ in range(6)]
    for section in plan:
        env.send_desc(section.desc)
    for source in range(env.cfg.sources):
        env.send_beats(source, [b for s in plan for b in s.beats[source]],
                       first_gap=200 if source == last else 0)
    await env.drain()
    result = await env.finish(log=dut._log)
    absent = [s.absent for s in result.sections if s.absent]
    assert not absent, f"sources absent at a skew of 200: {absent}"


@cocotb.test(**watchdog(5_000))
async def test_ru5_skew_600(dut):
    """RU-5: the last source sends each of three sections 600 cycles after
    the others with WINDOW at its reset value (512 shipped, 300 at the
    medium size). Each section goes out with zeros for that source and
    counts it late, its late section is stale for the next one, and a last
    section with every source on time is whole."""
    env = RuEnv(dut, seed=27, max_cycles=5_000)
    await env.start()
    episodes = 3
    late = env.cfg.sources - 1
    for episode in range(episodes):
        section = env.section(16, env.full_mask)
        env.send_desc(section.desc)
        for source in range(late):
            env.send_beats(source, section.beats[source], first_gap=50)
        env.send_beats(late, section.beats[late], first_gap=650)
        await env.wait_for(lambda: env.src.empty, 1_000, "late section")
        await env.cycles(60)
    last = env.section(16, env.full_mask)
    env.send(last)
    await env.drain()
    result = await env.finish(log=dut._log)

    errors = []
    got = {s.number: s.absent for s in result.sections if s.absent}
    wanted = {number: {late: "late"} for number in range(episodes)}
    if got != wanted:
        errors.append(f"model absence {got}, expected {wanted}")
    counted = (result.counters[f"late[{late}]"], result.counters[f"stale[{late}]"])
    if counted != ((3, 3), (3, 3)):
        errors.append(f"model counts late {counted[0]}, stale {counted[1]}")
    assert not errors, "\n".join(errors)
