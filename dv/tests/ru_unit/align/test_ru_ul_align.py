# =============================================================================
# test_ru_ul_align.py : uplink aligner with real source ports
# =============================================================================

import cocotb

from align_env import HEAD_BOUND, Gap, WINDOW_RESET, source_section, start_env, unmarked_beats
from align_model import EVENTS, Desc

PRB_LIMIT = 273
ID_MASK = 0xFFFF


# =============================================================================
# Helpers
# =============================================================================


def all_sources(env):
    return (1 << env.sources) - 1


def desc(env, section_id, prbs, mask, tag=None, shift=None, start=0):
    rng = env.rng
    return Desc(section_id=section_id & ID_MASK,
                tag=(section_id & 0xF) if tag is None else tag,
                start_prb=start, prb_count=prbs, mask=mask,
                shift=int(rng.integers(0, 3)) if shift is None else shift)


def send_sections(env, descs, sources=None, skip=()):
    """Each masked source sends exactly the section of each descriptor,
    except the (section index, source) pairs in skip."""
    for index, item in enumerate(descs):
        for s in range(env.sources):
            if sources is not None and s not in sources:
                continue
            if item.mask >> s & 1 and (index, s) not in skip:
                env.send(s, source_section(env.rng, item.section_id, item.beats))


def expect_totals(env, **expected):
    totals = env.totals()
    for name in EVENTS:
        want = expected.get(name, 0)
        assert totals[name] == want, f"{name}: {totals[name]} events, expected {want}"
    assert env.invalid == expected.get("invalid", 0), f"invalid: {env.invalid}"
    assert env.zero_sections == expected.get("zero", 0), f"zero sections: {env.zero_sections}"


def expect_section(record, item, adds, fills=None):
    """adds: one mask for every beat, or a list of one a beat."""
    beats = item.beats
    assert record.section_id == item.section_id, (
        f"section {record.section_id:#06x} sent where {item.section_id:#06x} was due"
    )
    assert record.tag == item.tag and record.shift == item.shift
    assert len(record.adds) == beats, f"section {item.section_id:#06x}: {len(record.adds)} beats"
    adds = adds if isinstance(adds, list) else [adds] * beats
    assert record.adds == adds, (
        f"section {item.section_id:#06x}: adds {[f'{a:b}' for a in record.adds]}, "
        f"expected {[f'{a:b}' for a in adds]}"
    )
    fills = [int(a == 0) for a in adds] if fills is None else fills
    assert record.fills == fills, f"section {item.section_id:#06x}: fills {record.fills}"


def consecutive(cycles):
    return all(b == a + 1 for a, b in zip(cycles, cycles[1:]))


def beats_per_cycle(sections):
    cycles = [c for record in sections for c in record.cycles]
    return len(cycles) / (cycles[-1] - cycles[0] + 1)


# =============================================================================
# Pairing
# =============================================================================


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_paired_sections(dut):
    """Random masks, lengths and pauses: every masked source adds every beat."""
    env = await start_env(dut)
    rng = env.rng
    for idle, extra in ((0.0, 0), (0.4, 0), (0.1, 12)):
        for driver in env.src + [env.desc]:
            driver.idle_rate = idle
        env.returner.extra = extra
        first = len(env.sections)
        base = int(rng.integers(0, 1 << 16))
        descs = []
        for k in range(40):
            prbs = int(rng.integers(1, 13))
            descs.append(desc(env, base + k, prbs, int(rng.integers(1, all_sources(env) + 1)),
                              start=int(rng.integers(0, PRB_LIMIT - prbs + 1))))
        send_sections(env, descs)
        env.send_desc(descs)
        await env.run_until_done()
        for record, item in zip(env.sections[first:], descs):
            expect_section(record, item, item.mask)
        assert len(env.sections) - first == len(descs)
    expect_totals(env)
    dut._log.info("head latency from acceptance: max %d, issue latency max %d",
                  max(env.head_latency), max(env.issue_latency))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_id_wrap_and_boundaries(dut):
    """Section IDs across 65535 to 0, and the PRB range limits that are valid."""
    env = await start_env(dut)
    full = all_sources(env)
    descs = [desc(env, 0xFFFE, 1, full), desc(env, 0xFFFF, 2, full), desc(env, 0x0000, 1, full),
             desc(env, 0x0001, 1, full, start=272), desc(env, 0x0002, 273, full, start=0)]
    descs[-1].reserved = 0xABCDE
    send_sections(env, descs)
    env.send_desc(descs)
    await env.run_until_done()
    assert len(env.sections) == len(descs)
    for record, item in zip(env.sections, descs):
        expect_section(record, item, full)
    expect_totals(env)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_lost_sections(dut):
    """d from 1 to 32767: the source is absent, counted lost, and its beat
    waits for the later descriptor."""
    env = await start_env(dut)
    full = all_sources(env)
    lossy = env.sources - 1

    # d = 1: the source skips one section
    descs = [desc(env, 100 + k, 2, full) for k in range(4)]
    send_sections(env, descs, skip={(1, lossy)})
    env.send_desc(descs)
    await env.run_until_done()
    expect_section(env.sections[1], descs[1], full & ~(1 << lossy))
    for k in (0, 2, 3):
        expect_section(env.sections[k], descs[k], full)
    expect_totals(env, lost=1)
    assert env.events["lost"][lossy] == 1

    # d = 32767 and d = 2
    far = [desc(env, 0x1000, 1, full), desc(env, 0x1000 + 0x7FFF, 1, full),
           desc(env, 0x1000 + 0x8001, 1, full)]
    send_sections(env, far, skip={(0, 0), (1, 1)})
    env.send_desc(far)
    await env.run_until_done()
    expect_section(env.sections[4], far[0], full & ~1)
    expect_section(env.sections[5], far[1], full & ~2)
    expect_section(env.sections[6], far[2], full)
    counts = [0] * env.sources
    for s in (lossy, 0, 1):
        counts[s] += 1
    assert env.events["lost"] == counts, f"lost per source {env.events['lost']}"
    expect_totals(env, lost=3)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stale_sections(dut):
    """Lost descriptors: d from 32768 to 65535 discards the source section
    through TLAST or to the next mark, once counted."""
    env = await start_env(dut)
    full = all_sources(env)

    # one lost descriptor between two: d = 65535 at every masked source
    kept = [desc(env, 200, 2, full), desc(env, 202, 3, full)]
    every = [kept[0], desc(env, 201, 2, full), kept[1]]
    send_sections(env, every)
    env.send_desc(kept)
    await env.run_until_done()
    for record, item in zip(env.sections, kept):
        expect_section(record, item, full)
    expect_totals(env, stale=env.sources)

    # d = 32768, a stale section cut by a mark rather than TLAST, and a
    # one-beat stale section
    item = desc(env, 0x0300, 1, full)
    env.send(0, source_section(env.rng, 0x0300 + 0x8000, 3))
    env.send(1, source_section(env.rng, 0x02FF, 5, last=False))
    if env.sources > 2:
        env.send(2, source_section(env.rng, 0x02F0, 1))
    send_sections(env, [item])
    env.send_desc(Gap(30))
    env.send_desc(item)
    await env.run_until_done()
    expect_section(env.sections[2], item, full)
    stale = env.sources + (3 if env.sources > 2 else 2)
    expect_totals(env, stale=stale)

    # a one-beat stale section ends its discard at its TLAST, so the unmarked
    # beats behind it are counted
    item = desc(env, 0x0310, 1, 0b1)
    env.send(0, source_section(env.rng, 0x030F, 1) + unmarked_beats(env.rng, 2)
             + source_section(env.rng, 0x0310, 2))
    env.send_desc([Gap(30), item])
    await env.run_until_done()
    expect_section(env.sections[3], item, 0b1)
    expect_totals(env, stale=stale + 1, unmarked=2)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_unmarked_beats(dut):
    """Unmarked beats ahead of the mark are discarded one by one and counted.
    A source outside the mask keeps them until it is masked."""
    env = await start_env(dut)
    full = all_sources(env)
    first = desc(env, 300, 2, 0b01)
    second = desc(env, 301, 2, full)
    env.send(0, unmarked_beats(env.rng, 3))
    env.send(0, source_section(env.rng, 300, 4))
    env.send(1, unmarked_beats(env.rng, 2, last_at_end=True))
    send_sections(env, [second])
    env.send_desc(Gap(20))
    env.send_desc([first, second])
    await env.run_until_done()
    expect_section(env.sections[0], first, 0b01)
    expect_section(env.sections[1], second, full)
    expect_totals(env, unmarked=5)
    assert env.events["unmarked"][0] == 3 and env.events["unmarked"][1] == 2


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_short_and_long(dut):
    """Short by TLAST and by a mark, long through TLAST and to a mark. A long
    discard goes on across a section that leaves the source out."""
    env = await start_env(dut)
    rng = env.rng
    full = all_sources(env)
    a, b, c = desc(env, 400, 3, full), desc(env, 401, 2, 0b01), desc(env, 402, 2, full)

    # Source 0 is normal. Source 1 ends after 2 beats of 6 with TLAST, then
    # runs 3 beats long through TLAST in section c.
    env.send(0, source_section(rng, 400, 6) + source_section(rng, 401, 4)
             + source_section(rng, 402, 4))
    env.send(1, source_section(rng, 400, 2) + source_section(rng, 402, 7))
    if env.sources > 2:
        # source 2 ends short at a mark, then runs long up to the next mark
        env.send(2, source_section(rng, 400, 3, last=False) + source_section(rng, 402, 5, last=False))
    if env.sources > 3:
        # source 3 runs long to the mark of section c, across section b
        env.send(3, source_section(rng, 400, 6, last=False) + unmarked_beats(rng, 4)
                 + source_section(rng, 402, 4))
    env.send_desc([a, b, c])
    if env.sources > 2:
        env.send(2, source_section(rng, 403, 2))
        tail = desc(env, 403, 1, 0b100)
        env.send_desc(tail)
    await env.run_until_done()

    adds_a = []
    for beat in range(6):
        add = 0b01 | (0b10 if beat < 2 else 0)
        if env.sources > 2 and beat < 3:
            add |= 0b100
        if env.sources > 3:
            add |= 0b1000
        adds_a.append(add)
    expect_section(env.sections[0], a, adds_a)
    expect_section(env.sections[1], b, 0b01)
    expect_section(env.sections[2], c, full)
    short = 1 + (1 if env.sources > 2 else 0)
    long = 1 + (1 if env.sources > 2 else 0) + (1 if env.sources > 3 else 0)
    expect_totals(env, short=short, long=long)
    assert env.events["short"][1] == 1 and env.events["long"][1] == 1


# =============================================================================
# Descriptors
# =============================================================================


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_invalid_descriptors(dut):
    """Every kind of invalid descriptor is dropped at the head, counted, and
    takes no source beat."""
    env = await start_env(dut)
    full = all_sources(env)
    bad = [
        desc(env, 500, 2, 0),                         # mask 0
        desc(env, 501, 0, full),                      # prb_count 0
        desc(env, 502, 74, full, start=200),          # start + count = 274
        desc(env, 503, 1, full, start=273),           # start beyond the last PRB
        desc(env, 504, 2, full, shift=3),             # shift 3
        desc(env, 505, 511, full, start=511),         # both fields at their maximum
    ]
    if env.sources < 4:
        bad.append(desc(env, 506, 1, 1 << env.sources))        # source not built
        bad.append(desc(env, 507, 1, full | 1 << 3))
    good = [desc(env, 600 + k, 1 + k, full) for k in range(3)]
    order = [good[0]] + bad[:3] + [good[1]] + bad[3:] + [good[2]]
    send_sections(env, good)
    env.send_desc(order)
    await env.run_until_done()
    assert len(env.sections) == len(good)
    for record, item in zip(env.sections, good):
        expect_section(record, item, full)
    expect_totals(env, invalid=len(bad))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_queue_room_and_enable(dut):
    """The queue holds the configured depth with the active section, and
    UL_ENABLE stops only the descriptor port."""
    env = await start_env(dut)
    full = all_sources(env)
    depth = env.desc_depth
    descs = [desc(env, 700 + k, 1, full) for k in range(depth + 3)]
    env.send_desc(descs)
    await env.idle(30)
    assert env.desc_taken == depth, f"{env.desc_taken} descriptors taken, queue depth {depth}"
    assert env.read("s_axis_uldesc_tready") == 0 and env.read("busy") == 1

    # clear the enable: queued sections still complete
    env.ul_enable = 0
    send_sections(env, descs)
    await env.run_until(lambda: env.model.idle, 5000)
    assert len(env.sections) == depth, f"{len(env.sections)} sections with the port stopped"
    assert env.read("s_axis_uldesc_tready") == 0
    env.ul_enable = 1
    await env.run_until_done()
    assert len(env.sections) == depth + 3
    for record, item in zip(env.sections, descs):
        expect_section(record, item, full)
    expect_totals(env)


# =============================================================================
# Window and absence
# =============================================================================


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_ru1_silent_mask(dut):
    """RU-1: a common pause never counts. With every masked source silent,
    traffic of another source makes them absent after one window."""
    env = await start_env(dut)
    env.window = 300
    rng = env.rng
    waiting = env.sources - 1
    silent_mask = all_sources(env) & ~(1 << waiting)

    # every source silent: the section waits, nothing counts
    first = desc(env, 800, 2, silent_mask)
    env.send_desc(first)
    await env.idle(3 * env.window)
    assert env.totals()["late"] == 0 and not env.sections

    # another source's beat waits behind the section: one window, then zeros
    later = desc(env, 801, 1, 1 << waiting)
    env.send(waiting, source_section(rng, 801, 2))
    env.send_desc(later)
    sent = env.cycle + 1
    await env.run_until_done()
    expect_section(env.sections[0], first, 0)
    expect_section(env.sections[1], later, 1 << waiting)
    expect_totals(env, late=env.sources - 1, zero=1)
    late = min(cycle for cycle, _ in env.late_cycles)
    start = env.sections[0].cycles[0]
    assert 0 < start - late <= 2, f"zero section {start - late} cycles after the expiry"
    waited = late - sent
    assert env.window <= waited <= env.window + 8, f"expiry {waited} cycles after the waiting beat"

    # a held output does not count: credits all taken, then returned. Source
    # 0's beats reach its head first, which ends its persistence.
    blocker = 1 << waiting
    hold = desc(env, 810, 4, 0b1)
    blocked = desc(env, 811, 1, 0b1 | blocker)
    env.send(0, source_section(rng, 810, 8) + source_section(rng, 811, 2))
    env.send(waiting, [Gap(10 * env.window)] + source_section(rng, 811, 2))
    env.send_desc([Gap(20), hold, blocked])
    env.returner.hold = True
    await env.idle(3 * env.window)
    before = env.totals()["late"]
    assert env.model.credits == 0 and before == env.sources - 1, "window counted with no room"
    env.returner.hold = False
    released = env.cycle + 1
    await env.run_until(lambda: env.totals()["late"] > before, 2 * env.window)
    waited = env.late_cycles[-1][0] - released + 1
    assert env.window <= waited <= env.window + 2, f"expiry {waited} cycles after room returned"
    env.src[waiting].reset()
    await env.run_until_done()
    expect_section(env.sections[2], hold, 0b1)
    expect_section(env.sections[3], blocked, 0b1)
    expect_totals(env, late=env.sources, zero=1)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_absent_discards(dut):
    """An absent source discards its late section while that section is
    active. A stale discard under way at expiry goes on after the section."""
    env = await start_env(dut)
    env.window = 100
    rng = env.rng
    full = all_sources(env)
    late = env.sources - 1

    # the late source's own section arrives inside the active section
    first, second = desc(env, 0x0A00, 60, full), desc(env, 0x0A01, 2, full)
    send_sections(env, [first, second], sources=set(range(late)))
    env.send(late, [Gap(150)] + source_section(rng, 0x0A00, 4) + source_section(rng, 0x0A01, 4))
    env.send_desc([first, second])
    await env.run_until_done()
    expect_section(env.sections[0], first, full & ~(1 << late))
    expect_section(env.sections[1], second, full)
    expect_totals(env, late=1)

    # expiry while a stale section is discarded: the source is made absent,
    # and the rest of the stale section is discarded after the section ends.
    # Those beats reach the head with no section active, which ends the
    # persistence, so the next section waits for the source again.
    third, fourth = desc(env, 0x0B00, 2, full), desc(env, 0x0B01, 2, full)
    send_sections(env, [third, fourth], sources=set(range(late)))
    env.send(late, source_section(rng, 0x0AF0, 1, last=False) + [Gap(400)]
             + unmarked_beats(rng, 3, last_at_end=True) + [Gap(250)]
             + source_section(rng, 0x0B01, 4))
    env.send_desc([Gap(10), third, Gap(600), fourth])
    await env.run_until_done()
    expect_section(env.sections[2], third, full & ~(1 << late))
    expect_section(env.sections[3], fourth, full)
    expect_totals(env, late=2, stale=1)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_ru2_dead_source(dut):
    """RU-2: a dead source costs one window, then the others run at one beat
    a cycle, and it pairs again once its beats reach its head."""
    env = await start_env(dut)
    full = all_sources(env)
    dead = env.sources - 1
    live = full & ~(1 << dead)
    descs = [desc(env, 900 + k, 4, full) for k in range(30)]
    send_sections(env, descs, sources=set(range(dead)))
    env.send_desc(descs)
    await env.run_until_done(limit=20_000)
    for record, item in zip(env.sections, descs):
        expect_section(record, item, live)
    expect_totals(env, late=len(descs))
    assert env.events["late"][dead] == len(descs)
    rate = beats_per_cycle(env.sections[1:])
    dut._log.info("dead source: %.3f beats a cycle after the first window", rate)
    assert rate == 1.0, f"{rate:.3f} beats a cycle with a dead source"

    # the source returns: its beats are at its head before the next section
    again = [desc(env, 930 + k, 4, full) for k in range(10)]
    send_sections(env, again)
    env.send_desc([Gap(20)] + again)
    await env.run_until_done()
    for record, item in zip(env.sections[30:], again):
        expect_section(record, item, full)
    expect_totals(env, late=len(descs))


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_ru3_zero_sections(dut):
    """RU-3: sixteen sections with every masked source absent are sent as
    zeros at full length, then good sections pair again."""
    env = await start_env(dut)
    env.window = 200
    rng = env.rng
    other = env.sources - 1
    silent = all_sources(env) & ~(1 << other)
    empty = [desc(env, 1000 + k, 1 + k % 5, silent) for k in range(16)]
    tail = desc(env, 1016, 2, 1 << other)
    env.send(other, source_section(rng, 1016, 4))
    env.send_desc(empty + [tail])
    await env.run_until_done()
    for record, item in zip(env.sections, empty):
        expect_section(record, item, 0)
    expect_section(env.sections[16], tail, 1 << other)
    expect_totals(env, late=16 * (env.sources - 1), zero=16)
    rate = beats_per_cycle(env.sections[1:16])
    assert rate == 1.0, f"zero sections at {rate:.3f} beats a cycle"

    good = [desc(env, 1017 + k, 3, all_sources(env)) for k in range(6)]
    send_sections(env, good)
    env.send_desc([Gap(20)] + good)
    await env.run_until_done()
    for record, item in zip(env.sections[17:], good):
        expect_section(record, item, all_sources(env))
    expect_totals(env, late=16 * (env.sources - 1), zero=16)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_skew(dut):
    """Skew of C - 5 beats: no backpressure. Skew of C - 4: the leading
    sources are held by TREADY, the lagging one never. Skew of 200 cycles
    with a window of 512: nothing lost. Skew of 600: late, then stale until
    the source catches up (RU-5)."""
    env = await start_env(dut)
    full = all_sources(env)
    lag = env.sources - 1
    depth = env.fifo_depth

    # TREADY rises at the first edge after the reset, so start past it
    await env.idle(2)

    async def run(skew, count, base):
        descs = [desc(env, base + k, 2, full) for k in range(count)]
        send_sections(env, descs, sources=set(range(lag)))
        env.send(lag, [Gap(skew)])
        send_sections(env, descs, sources={lag})
        env.send_desc(descs)
        env.ready_low = [0] * env.sources
        first = len(env.sections)
        await env.run_until_done(limit=30_000)
        return descs, env.sections[first:]

    # a port holds C beats and a beat reaches an empty port's head within 4
    # cycles, so C - 5 is the largest skew without backpressure
    free = depth - 1 - HEAD_BOUND
    descs, records = await run(free, 60, 0x2000)
    for record, item in zip(records, descs):
        expect_section(record, item, full)
    assert env.ready_low == [0] * env.sources, (
        f"backpressure at a skew of {free} beats with {depth}-beat ports: {env.ready_low}"
    )
    expect_totals(env)

    descs, records = await run(free + 1, 60, 0x2100)
    for record, item in zip(records, descs):
        expect_section(record, item, full)
    held = env.ready_low[:lag]
    assert all(held) and env.ready_low[lag] == 0, (
        f"skew of {free + 1} beats with {depth}-beat ports: TREADY low for {env.ready_low} "
        "cycles, expected on every leading source and never on the lagging one"
    )
    expect_totals(env)
    dut._log.info("skew %d: leading sources held for %s cycles", free + 1, held)

    env.window = WINDOW_RESET
    descs, records = await run(200, 200, 0x3000)
    for record, item in zip(records, descs):
        expect_section(record, item, full)
    expect_totals(env)
    dut._log.info("skew 200: leading sources held for %s cycles", env.ready_low[:lag])

    descs, records = await run(600, 200, 0x4000)
    late = env.events["late"][lag]
    stale = env.events["stale"][lag]
    dut._log.info("skew 600: source %d late in %d sections, stale in %d", lag, late, stale)
    assert late >= 1 and late == stale, f"late {late}, stale {stale}"
    expect_totals(env, late=late, stale=stale)
    for index, (record, item) in enumerate(zip(records, descs)):
        expect_section(record, item, full & ~(1 << lag) if index < late else full)
    first_late = min(cycle for cycle, _ in env.late_cycles)
    assert records[0].cycles[0] > first_late, "first section sent before its late source expired"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_window_write(dut):
    """CTRL.WINDOW written during a count applies from the next cycle. A
    count already at or above it expires at once, and 0 acts as 1."""
    env = await start_env(dut)
    rng = env.rng

    async def blocked_section(section_id, window, change_at=None, change_to=None):
        env.window = window
        item = desc(env, section_id, 1, 0b11)
        env.send(0, source_section(rng, section_id, 2))
        env.send(1, [Gap(5000)] + source_section(rng, section_id, 2))
        env.send_desc(item)
        before = len(env.late_cycles)
        await env.run_until(lambda: env.model.active is item, 200)
        active = env.cycle + 1
        changed = None
        while len(env.late_cycles) == before:
            if change_at is not None and changed is None and env.model.count >= change_at:
                env.window = change_to
                changed = env.cycle + 1
            await env.tick()
            assert env.cycle < active + 5000
        late = env.late_cycles[before][0]

        # a beat at source 1's head ends its persistence before the next case
        flush = desc(env, section_id + 0x80, 1, 0b10)
        env.src[1].reset()
        env.send(1, source_section(rng, section_id + 0x80, 2))
        env.send_desc([Gap(20), flush])
        await env.run_until_done()
        return active, changed, late

    # lowered below the count: expiry in the first cycle of the new value
    active, changed, late = await blocked_section(1100, 2000, change_at=300, change_to=100)
    assert late == changed, f"expiry in cycle {late}, new window from cycle {changed}"

    # lowered above the count: expiry when the count reaches the new value
    active, changed, late = await blocked_section(1101, 2000, change_at=100, change_to=400)
    assert 400 <= late - active + 1 <= 400 + 5, f"expiry {late - active + 1} cycles into the section"

    # raised during the count
    active, changed, late = await blocked_section(1102, 300, change_at=200, change_to=700)
    assert 700 <= late - active + 1 <= 700 + 5, f"expiry {late - active + 1} cycles into the section"

    # 0 acts as 1
    active, changed, late = await blocked_section(1103, 0)
    assert late - active <= 5, f"window 0 expired {late - active} cycles into the section"
    expect_totals(env, late=4)


# =============================================================================
# Second expiry
# =============================================================================


def second_gap(env):
    return 4 * env.prb_limit + 2


async def activation(env, item, limit=400):
    await env.run_until(lambda: env.model.active is item, limit)
    return env.cycle + 1


def late_at(env, source):
    return [cycle for cycle, s in env.late_cycles if s == source]


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_babbling_source(dut):
    """A masked source that sends unmarked beats without a pause holds the
    section until the second expiry, is made absent then, and every beat it
    discards in the section counts as unmarked."""
    env = await start_env(dut)
    env.window = 100
    rng = env.rng
    full = all_sources(env)
    babbler = env.sources - 1
    junk = env.window + second_gap(env) + 150
    item = desc(env, 0x0C00, 150, full)
    send_sections(env, [item], sources=set(range(babbler)))
    env.send(babbler, unmarked_beats(rng, junk))
    env.send_desc([Gap(20), item])
    active = await activation(env, item)
    await env.run_until_done()

    expect_section(env.sections[0], item, full & ~(1 << babbler))
    expect_totals(env, late=1, unmarked=junk)
    late = late_at(env, babbler)
    waited = late[0] - active + 1
    threshold = env.window + second_gap(env)
    assert threshold <= waited <= threshold + 4, f"second expiry {waited} counting cycles in"
    start = env.sections[0].cycles[0]
    assert start == late[0] + 1, f"first beat {start - late[0]} cycles after the second expiry"


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_babbling_stale_sections(dut):
    """Stale sections sent back to back: the second expiry makes the source
    absent while a stale discard is under way, the discard goes on without
    an unmarked count, and the next section discards the rest as stale."""
    env = await start_env(dut)
    env.window = 64
    rng = env.rng
    full = all_sources(env)
    babbler = env.sources - 1
    first, second = desc(env, 0x0D00, 2, full), desc(env, 0x0D01, 2, full)
    length = 40
    count = (env.window + second_gap(env) + 200) // length
    stale = []
    for k in range(count):
        stale += source_section(rng, 0x0D00 - 1 - k % 30, length)
    send_sections(env, [first, second], sources=set(range(babbler)))
    env.send(babbler, stale + source_section(rng, 0x0D01, 4))
    env.send_desc([Gap(20), first, second])
    await env.run_until_done()

    expect_section(env.sections[0], first, full & ~(1 << babbler))
    expect_section(env.sections[1], second, full)
    expect_totals(env, late=1, stale=count)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_two_largest_stale_pair(dut):
    """A source late by less than the window that discards two stale sections
    of the largest size before its own mark still pairs."""
    env = await start_env(dut)
    env.window = 100
    rng = env.rng
    full = all_sources(env)
    slow = env.sources - 1
    largest = 2 * env.prb_limit
    item = desc(env, 0x0E00, 8, full)
    send_sections(env, [item], sources=set(range(slow)))
    env.send_desc([Gap(20), item])
    active = await activation(env, item)
    env.send(slow, [Gap(env.window // 2)] + source_section(rng, 0x0DFE, largest)
             + source_section(rng, 0x0DFF, largest) + source_section(rng, 0x0E00, item.beats))
    await env.run_until_done()

    expect_section(env.sections[0], item, full)
    expect_totals(env, stale=2)
    waited = env.sections[0].cycles[0] - active
    dut._log.info("paired after two largest stale sections, first beat %d cycles in", waited)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_mark_at_second_expiry(dut):
    """Unmarked beats, then the source's own section, with the mark reaching
    the head around the second expiry: the source pairs while its mark is at
    its head no later than the expiry cycle, and is absent after it, with
    its own section discarded without an unmarked count. The source's own
    section is 2 beats, so that the absent source clears it and the junk
    left at the expiry within the 32-beat section."""
    env = await start_env(dut)
    env.window = 1
    rng = env.rng
    threshold = 1 + second_gap(env)
    outcomes = []
    for step, junk in enumerate(range(threshold - 8, threshold + 4)):
        section_id = 0x0F00 + step
        item = desc(env, section_id, 16, 0b11)
        env.send(0, source_section(rng, section_id, item.beats))
        env.send(1, unmarked_beats(rng, junk) + source_section(rng, section_id, 2))
        before = env.totals()
        env.send_desc([Gap(20), item])
        await env.run_until_done()
        after = env.totals()
        late = after["late"] - before["late"]
        short = after["short"] - before["short"]
        record = env.sections[-1]
        assert record.section_id == section_id
        paired = [0b11] * 2 + [0b01] * (item.beats - 2)
        absent = [0b01] * item.beats
        assert record.adds == (absent if late else paired) and short == 1 - late, (
            f"{junk} unmarked beats: late {late}, short {short}, adds {record.adds}"
        )
        assert after["unmarked"] - before["unmarked"] == junk, (
            f"{junk} unmarked beats ahead, {after['unmarked'] - before['unmarked']} counted"
        )
        outcomes.append(late)
    dut._log.info("late by unmarked beats ahead of the mark: %s", outcomes)
    assert outcomes == sorted(outcomes) and outcomes[0] == 0 and outcomes[-1] == 1, (
        f"pairing does not turn into absence at one point: {outcomes}"
    )


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_absent_unmarked(dut):
    """An absent source counts the unmarked beats it discards, except the
    rest of a section it was paired in and a section with the active ID."""
    env = await start_env(dut)
    env.window = 100
    rng = env.rng
    full = all_sources(env)
    late = env.sources - 1

    # made absent while silent, then junk, its own section and junk again
    item = desc(env, 0x1200, 100, full)
    send_sections(env, [item], sources=set(range(late)))
    env.send(late, [Gap(env.window + 60)] + unmarked_beats(rng, 5)
             + source_section(rng, 0x1200, 10) + unmarked_beats(rng, 3))
    env.send_desc([Gap(20), item])
    await env.run_until_done()
    expect_section(env.sections[0], item, full & ~(1 << late))
    expect_totals(env, late=1, unmarked=8)

    # paired, then dry in its section: the rest of that section is not
    # counted, the junk after its TLAST is
    item = desc(env, 0x1201, 60, full)
    own = source_section(rng, 0x1201, 20)
    send_sections(env, [item], sources=set(range(late)))
    env.send(late, own[:4] + [Gap(env.window + 30)] + own[4:] + unmarked_beats(rng, 2))
    env.send_desc([Gap(20), item])
    await env.run_until_done()
    adds = [full if beat < 4 else full & ~(1 << late) for beat in range(item.beats)]
    expect_section(env.sections[1], item, adds)
    expect_totals(env, late=2, unmarked=10)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_window_write_second(dut):
    """CTRL.WINDOW written while a babbling source holds the section moves
    the second threshold from the next cycle."""
    env = await start_env(dut)
    rng = env.rng
    gap = second_gap(env)

    async def babbled_section(section_id, window, change_at, change_to, junk):
        env.window = window
        item = desc(env, section_id, 1, 0b11)
        env.send(0, source_section(rng, section_id, 2))
        env.send(1, unmarked_beats(rng, junk))
        env.send_desc(item)
        before = len(env.late_cycles)
        active = await activation(env, item)
        changed = None
        while len(env.late_cycles) == before:
            if changed is None and env.model.count >= change_at:
                env.window = change_to
                changed = env.cycle + 1
            await env.tick()
            assert env.cycle < active + 10_000
        late = env.late_cycles[before][0]

        # the rest of the junk is discarded by a later section of source 1
        flush = desc(env, section_id + 0x80, 1, 0b10)
        env.src[1].reset()
        env.send(1, source_section(rng, section_id + 0x80, 2))
        env.send_desc([Gap(20), flush])
        await env.run_until_done()
        return active, changed, late

    # lowered below the count: expiry in the first cycle of the new value
    active, changed, late = await babbled_section(0x1300, 2000, 1500, 100, 3000)
    assert late == changed, f"second expiry in cycle {late}, new window from cycle {changed}"

    # raised during the count
    active, changed, late = await babbled_section(0x1301, 100, 1000, 600, 3000)
    waited = late - active + 1
    assert 600 + gap <= waited <= 600 + gap + 4, f"second expiry {waited} cycles into the section"

    # 0 acts as 1 in the second threshold too
    active, changed, late = await babbled_section(0x1302, 0, 1 << 17, 0, 2000)
    waited = late - active + 1
    assert 1 + gap <= waited <= 1 + gap + 4, f"second expiry {waited} cycles in at window 0"
    assert env.totals()["late"] == 3, f"late {env.totals()['late']}, expected 3"
    assert env.events["late"][0] == 0


# =============================================================================
# Rate
# =============================================================================


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_full_rate(dut):
    """One beat a cycle with every source offering a beat a cycle, across
    section boundaries, for 1-PRB and 273-PRB sections."""
    env = await start_env(dut)
    full = all_sources(env)
    for prbs, count in ((1, 300), (273, 3), (2, 100)):
        descs = [desc(env, 0x5000 + prbs * 1000 + k, prbs, full) for k in range(count)]
        send_sections(env, descs)
        env.send_desc(descs)
        first = len(env.sections)
        await env.run_until_done(limit=20_000)
        records = env.sections[first:]
        for record, item in zip(records, descs):
            expect_section(record, item, full)
        rate = beats_per_cycle(records)
        dut._log.info("%d-PRB sections: %.4f beats a cycle over %d beats, issue latency max %d",
                      prbs, rate, sum(len(r.adds) for r in records), max(env.issue_latency))
        assert rate == 1.0, f"{prbs}-PRB sections at {rate:.4f} beats a cycle"
    expect_totals(env)


# =============================================================================
# Random traffic
# =============================================================================


def random_plan(env, count, base):
    """Sections with a random fault at each source: skipped, short, long,
    late, unmarked beats ahead, a stale copy ahead, and invalid or lost
    descriptors between them. Two clean sections close the plan."""
    rng = env.rng
    full = all_sources(env)
    descs = []
    streams = [[] for _ in range(env.sources)]
    section_id = base
    for k in range(count + 2):
        clean = k >= count
        if not clean and rng.random() < 0.08:
            descs.append(desc(env, section_id, 0, full))
        if not clean and rng.random() < 0.06:
            for s in range(env.sources):
                streams[s] += source_section(rng, section_id, 2)
            section_id += 1
        prbs = int(rng.integers(1, 6))
        mask = full if clean else int(rng.integers(1, full + 1))
        item = desc(env, section_id, prbs, mask)
        descs.append(item)
        for s in range(env.sources):
            if not mask >> s & 1:
                continue
            fault = "none" if clean else rng.choice(
                ["none"] * 6 + ["skip", "short", "cut", "long", "late", "unmarked", "stale"])
            beats = item.beats
            if fault == "skip":
                continue
            if fault == "late":
                streams[s].append(Gap(int(rng.integers(1, 3 * env.window))))
            if fault == "unmarked":
                streams[s] += unmarked_beats(rng, int(rng.integers(1, 4)))
            if fault == "stale":
                streams[s] += source_section(rng, section_id - int(rng.integers(1, 40)), 3)
            if fault == "short":
                streams[s] += source_section(rng, section_id, int(rng.integers(1, beats)))
            elif fault == "cut":
                streams[s] += source_section(rng, section_id, int(rng.integers(1, beats)), last=False)
            elif fault == "long":
                streams[s] += source_section(rng, section_id, beats + int(rng.integers(1, 4)),
                                             last=bool(rng.integers(0, 2)))
            else:
                streams[s] += source_section(rng, section_id, beats)
        section_id += 1
    return descs, streams


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_random_faults(dut):
    """Every fault mixed at random, with pauses and a slow output, checked
    cycle by cycle against the model."""
    env = await start_env(dut)
    env.window = 150
    for phase, (idle, extra) in enumerate(((0.0, 0), (0.3, 8), (0.05, 30))):
        for driver in env.src:
            driver.idle_rate = idle
        env.returner.extra = extra
        descs, streams = random_plan(env, 60, 0x6000 + 0x100 * phase)
        for s, stream in enumerate(streams):
            env.send(s, stream)
        env.send_desc(descs)
        await env.settle()
        await env.drain(descs[-1].section_id + 1)
    totals = env.totals()
    dut._log.info("%d sections, events %s, invalid %d, zero %d", len(env.sections), totals,
                  env.invalid, env.zero_sections)
    for name in EVENTS:
        assert totals[name] > 0, f"no {name} event in the random run"
    assert env.invalid > 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ready_at_release(dut):
    """Every source port is empty after a reset, so its TREADY is high from
    the first rising edge after rst_n is released, after the first reset
    and after one that follows traffic."""
    env = await start_env(dut)
    full = all_sources(env)
    width = env.sources
    await env.idle(2)
    first = env.release_ready

    descs = [desc(env, 0x7400 + k, 2, full) for k in range(2)]
    send_sections(env, descs)
    env.send_desc(descs)
    await env.run_until_done()
    await env.reset()
    await env.idle(2)
    again = env.release_ready

    assert (first, again) == (full, full), (
        f"source TREADY {first:0{width}b} after the first edge of the first release and "
        f"{again:0{width}b} after a later one, expected {full:0{width}b}"
    )


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_reset_mid_section(dut):
    """A reset in a section clears the queue, the ports and the persistence."""
    env = await start_env(dut)
    env.window = 100
    full = all_sources(env)
    descs = [desc(env, 0x7000 + k, 6, full) for k in range(6)]
    send_sections(env, descs, sources=set(range(env.sources - 1)))
    env.send_desc(descs)
    await env.run_until(lambda: env.totals()["late"] >= 2, 2000)
    await env.idle(5)
    await env.reset()
    assert env.read("busy") == 0 and env.read("port_busy") == 0
    again = [desc(env, 0x7100 + k, 2, full) for k in range(4)]
    send_sections(env, again)
    env.send_desc(again)
    first = len(env.sections)
    late = env.totals()["late"]
    await env.run_until_done()
    for record, item in zip(env.sections[first:], again):
        expect_section(record, item, full)
    assert env.totals()["late"] == late, "persistence survived the reset"
