# =============================================================================
# test_bfw_framing.py : descriptor, framing and tag errors in mid-traffic
# =============================================================================

import cocotb

from tb.bfw_checks import (check_absent, check_counts, check_section, check_sticky,
                           cut_beats, load_rows, raise_errors, random_rows, read_status,
                           received_samples, unterminated)
from tb.bfw_env import BfwEnv, watchdog

CYCLES = 12_000
BEAMS = tuple(range(8))


async def start(dut, seed, backpressure=0.3, cycles=CYCLES):
    env = BfwEnv(dut, seed=seed, max_cycles=cycles, backpressure=backpressure)
    await env.start()
    rows = await load_rows(env, random_rows(env, BEAMS))
    return env, rows


def good(env, layers=None, prb_count=None, **fields):
    """A valid section on loaded beams, at a shift that cannot saturate."""
    rng = env.rng
    layers = int(rng.integers(1, 17)) if layers is None else layers
    prb_count = int(rng.integers(1, 4)) if prb_count is None else prb_count
    fields.setdefault("beams", [int(b) for b in rng.choice(BEAMS, size=layers)])
    fields.setdefault("shift", int(rng.integers(6, 16)))
    return env.section(layers, prb_count, **fields)


async def finish(env, dut, rows, checks, counts, sticky):
    """Own checks of every section and of the counters, then the model's."""
    errors = []
    for kind, section, samples in checks:
        if kind == "whole":
            errors += check_section(env, section, rows, samples)
        else:
            errors += check_absent(env, section)
    read = await env.read_counters()
    counts = dict(counts)
    counts.setdefault("weights_written", len(rows))
    errors += check_counts(read, counts)
    errors += check_sticky(await read_status(env), sticky)
    dut._log.info(f"counters: {read}")
    raise_errors(errors)
    await env.finish(log=dut._log)


# =============================================================================
# Descriptor errors
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_descriptor_errors(dut):
    """Dropped and invalid descriptors between good sections, including the
    BFW-4 combinations: L 0 with start + count 300, L 20 with count 0, L 0
    with count 0 and L 17 with a valid count."""
    env, rows = await start(dut, seed=31)
    checks = []

    def send_good(**fields):
        section = good(env, **fields)
        env.send(section, beat_gaps=0.05)
        checks.append(("whole", section, None))

    def send_dropped(layers, prb_count, start_prb=0):
        section = env.section(layers, prb_count, start_prb=start_prb, beams=[0] * 16)
        assert section.desc.check(env.cfg) == "dropped" and not section.beats
        env.send(section)

    def send_invalid(section, beats=None):
        assert section.desc.check(env.cfg) == "invalid"
        env.send_descriptor(section.desc)
        env.send_beats(section.beats if beats is None else beats)
        checks.append(("absent", section, None))

    send_good(layers=4, prb_count=2)
    send_dropped(0, 3)
    send_good()
    send_dropped(4, 0)
    send_good()
    send_dropped(0, 50, start_prb=250)
    send_good()
    send_dropped(20, 0)
    send_good()
    send_dropped(0, 0)
    send_good(layers=16, prb_count=1)
    send_invalid(env.section(17, 2, shift=7))
    send_good(layers=1)
    send_invalid(env.section(2, 5, beams=[1, 2], start_prb=270))
    send_good(start_prb=271, prb_count=2)

    # an invalid section cut short by the next mark
    cut = env.section(3, 2, beams=[1, 2, 3], start_prb=272)
    send_invalid(cut, cut_beats(cut, 5, tlast=False))
    send_good(layers=3, prb_count=3)

    await env.drain()
    counts = {"dropped": 5, "invalid": 3}
    await finish(env, dut, rows, checks, counts, {"dropped", "invalid"})


# =============================================================================
# Sample framing
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_sample_framing(dut):
    """Early TLAST, a mark inside a section, missing TLAST and unmarked
    beats, each between good sections. The BFW-2 case: count 4 and L 2 with
    beats 0 to 7 and no TLAST, then a new mark; the same mark mid-PRB and
    mid-layer."""
    env, rows = await start(dut, seed=32)
    rng = env.rng
    checks = []

    def send_good(**fields):
        section = good(env, **fields)
        env.send(section, beat_gaps=0.05)
        checks.append(("whole", section, None))

    def send_short(section, count, tlast):
        env.send_descriptor(section.desc)
        env.send_beats(cut_beats(section, count, tlast=tlast))
        checks.append(("whole", section, received_samples(section, count)))

    send_good(layers=2, prb_count=2)

    # TLAST early: mid-layer, at a PRB boundary, one beat short, on the mark
    send_short(good(env, 3, 3), 7, tlast=True)
    send_good()
    send_short(good(env, 2, 3), 4, tlast=True)
    send_good()
    send_short(good(env, 2, 2), 7, tlast=True)
    send_good()
    send_short(good(env, 2, 2), 1, tlast=True)
    send_good()

    # marked beat inside a section: at a PRB boundary (BFW-2), mid-PRB, mid-layer
    for count in (8, 6, 5):
        send_short(good(env, 2, 4), count, tlast=False)
        send_good(layers=2, prb_count=1)

    # TLAST missing: extra beats up to TLAST, then straight into a mark
    section = good(env, 2, 2)
    env.send_descriptor(section.desc)
    env.send_beats(unterminated(section, extra=3, rng=rng))
    checks.append(("whole", section, None))
    send_good()
    section = good(env, 3, 1)
    env.send_descriptor(section.desc)
    env.send_beats(unterminated(section))
    checks.append(("whole", section, None))
    send_good(layers=5, prb_count=2)

    # unmarked beats where a section should start
    stray = good(env, 1, 3)
    env.next_tag = (env.next_tag - 1) % 16
    env.send_beats(cut_beats(stray, 6, tlast=False)[1:])
    send_good()

    await env.drain()

    # samples before their descriptor: the mark waits with TREADY low. The
    # input register may take the marked beat and one more, so only the
    # beats after those are held at the port.
    late = good(env, 4, 2)
    env.send_beats(late.beats)
    start_cycle = env.cycle
    await env.cycles(60)
    taken = [a for a in env.iq.accepted if any(a.item is beat for beat in late.beats)]
    assert len(taken) <= 2, f"{len(taken)} beats taken with no descriptor queued"
    ready = env.traces["iq_ready"][start_cycle + 10:env.cycle]
    assert not ready.any(), "s_axis_iq_tready high while the mark waits for its descriptor"
    env.send_descriptor(late.desc)
    checks.append(("whole", late, None))
    send_good()
    await env.drain()
    desc_cycle = [a.cycle for a in env.desc.accepted if a.item.tdata == late.desc.pack()][0]
    last_cycle = [a.cycle for a in env.iq.accepted if a.item is late.beats[-1]][0]
    assert last_cycle > desc_cycle, (
        f"section taken whole by cycle {last_cycle}, its descriptor in {desc_cycle}"
    )

    counts = {"short": 7, "long": 2, "unmarked": 5}
    await finish(env, dut, rows, checks, counts, {"short", "long", "unmarked"})


# =============================================================================
# Section tags
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_section_tags(dut):
    """Lost sections (tag distance 1 to 7) and lost descriptors (8 to 15)
    between good sections."""
    env, rows = await start(dut, seed=33)
    checks = []

    def send_good(**fields):
        section = good(env, **fields)
        env.send(section, beat_gaps=0.05)
        checks.append(("whole", section, None))

    def lose_sections(count):
        for _ in range(count):
            env.send_descriptor(good(env).desc)

    def lose_descriptors(count):
        for _ in range(count):
            section = good(env, prb_count=1)
            env.send(section, descriptor=False)
            checks.append(("absent", section, None))

    send_good()
    for count in (1, 3, 7):
        lose_sections(count)
        send_good()
    for count in (1, 8):
        lose_descriptors(count)
        send_good()

    # a lost section then a lost descriptor
    lose_sections(1)
    lose_descriptors(1)
    send_good(layers=16, prb_count=2)

    await env.drain()
    counts = {"orphan_desc": 12, "orphan_sec": 10}
    await finish(env, dut, rows, checks, counts, {"orphan_desc", "orphan_sec"})


# =============================================================================
# Discard after reset
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_discard_after_reset(dut):
    """A reset in mid-section, the master resuming with the section tail:
    the tail is discarded and counted per beat until the next mark."""
    env, rows = await start(dut, seed=34)
    for _ in range(3):
        env.send(good(env, 8, 3))
    await env.wait_for(lambda: len(env.iq.accepted) > 40, 2_000, "traffic")
    await env.reset()

    # the beam table is empty after a reset
    rows = await load_rows(env, rows)
    tail = good(env, 2, 3)
    env.send_beats(tail.beats[3:])
    checks = []
    for _ in range(4):
        section = good(env)
        env.send(section, beat_gaps=0.05)
        checks.append(("whole", section, None))
    await env.drain()
    counts = {"unmarked": len(tail.beats) - 3}
    await finish(env, dut, rows, checks, counts, {"unmarked"})
