# =============================================================================
# test_bfw_probe_edges.py : full queues, enable, idle and clear edges
# =============================================================================

import cocotb
import numpy as np

from model import bfw_model
from model.bfw_model import SAMPLE_MAX, SAMPLE_MIN
from tb.bfw_checks import check_section, cut_beats, load_rows, raise_errors
from tb.bfw_env import BfwEnv, watchdog

CYCLES = 6_000
BEAMS = tuple(range(8))
FULL_SCALE = 7


async def start(dut, seed):
    env = BfwEnv(dut, seed=seed, max_cycles=CYCLES)
    await env.start()
    rows = {beam: env.random_row() for beam in BEAMS}
    rows[FULL_SCALE] = np.full((env.cfg.antennas, 2), SAMPLE_MIN, dtype=np.int64)
    return env, await load_rows(env, rows)


def accepted(source, item):
    return any(a.item is item for a in source.accepted)


# =============================================================================
# Every queue full with the output held
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_full_queues_held_output(dut):
    """With the output held, a 3-PRB section of 16 layers fills the three
    result slots and both PRB slots, and the next descriptors fill the
    queue. The queue then holds its configured depth, no further sample beat
    or descriptor is taken, and after the release every section matches the
    model: PRB limit edges (start + count 273 valid, 274 invalid), L = 1,
    full-scale saturation at S = 0 and full-scale samples at S = 15."""
    env, rows = await start(dut, seed=71)
    rng = env.rng
    env.out.hold = True
    sections = []

    def add(layers, prb_count, **fields):
        fields.setdefault("beams", [int(b) for b in rng.choice(BEAMS[:7], size=layers)])
        section = env.section(layers, prb_count, **fields)
        env.send(section)
        sections.append(section)
        return section

    add(16, 3, start_prb=270, shift=9)
    add(1, 1, start_prb=272, shift=4)
    invalid = add(2, 2, start_prb=272, shift=4)
    full = np.full((2, 1, 12, 2), SAMPLE_MIN, dtype=np.int64)
    add(1, 2, beams=[FULL_SCALE], shift=0, samples=full)
    top = np.full((1, 16, 12, 2), SAMPLE_MAX, dtype=np.int64)
    add(16, 1, shift=15, samples=top)
    for _ in range(5):
        add(1, 1, start_prb=int(rng.integers(0, 273)), shift=int(rng.integers(0, 16)))
    assert invalid.desc.check(env.cfg) == "invalid"

    await env.cycles(400)
    errors = []
    queued = len(env.desc.accepted) - 1
    if queued != env.cfg.desc_depth:
        errors.append(f"{queued} descriptors queued behind the running section with the "
                      f"output held, expected {env.cfg.desc_depth}")
    window = slice(env.cycle - 100, env.cycle)
    for name in ("desc_ready", "iq_ready"):
        if env.traces[name][window].any():
            errors.append(f"{name} high in the last 100 cycles of the hold")
    if not env.traces["out_valid"][window].all():
        errors.append("output beat not presented through the hold")

    env.out.hold = False
    await env.drain()
    errors += check_section(env, sections[3], rows, what="full-scale section at S 0")
    saturated = [beat for beat in env.out.beats
                 if beat.tuser & 0xFFFF == sections[3].desc.section_id and beat.tuser >> 29 & 1]
    if len(saturated) != 24:
        errors.append(f"{len(saturated)} saturated beats in the full-scale section, "
                      "expected 24")
    await env.finish(log=dut._log)
    raise_errors(errors)


# =============================================================================
# Enable cleared at each point of a section
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_enable_at_each_point(dut):
    """CTRL.ENABLE is cleared in mid-PRB, during a zero fill, during the
    discard of an invalid section and while a marked beat waits for its
    descriptor. Work in progress completes, no section starts until the
    enable is set again, and every PRB matches the model."""
    env, rows = await start(dut, seed=72)
    errors = []

    def good(layers, prb_count):
        beams = [int(b) for b in env.rng.choice(BEAMS[:7], size=layers)]
        return env.section(layers, prb_count, beams=beams, shift=9)

    def first_valid(section):
        cycles = [beat.valid_cycle for beat in env.out.beats
                  if beat.tuser & 0xFFFF == section.desc.section_id]
        return min(cycles) if cycles else None

    async def pause(what, running, waiting):
        """Clears the enable, lets the running work finish, checks that the
        waiting section does not start, then sets the enable."""
        cleared = (await env.set_enable(0)).cycle
        await env.cycles(250)
        for section in running:
            errors.extend(check_section(env, section, rows, what=f"{what}: running"))
        if env.traces["desc_ready"][cleared + 1:env.cycle].any():
            errors.append(f"{what}: s_axis_desc_tready high while disabled")
        enabled = (await env.set_enable(1)).cycle
        await env.drain(quiet=24)
        for section in waiting:
            valid = first_valid(section)
            if valid is None or valid <= enabled:
                errors.append(f"{what}: waiting section first valid in cycle {valid}, "
                              f"enable set in cycle {enabled}")

    # mid-PRB, with the next descriptor queued
    running, waiting = good(8, 3), good(3, 2)
    env.send(running)
    env.send_descriptor(waiting.desc)
    await env.wait_for(lambda: len(env.iq.accepted) >= 11, 300, "beats of a running section")
    env.send_beats(waiting.beats)
    await pause("mid-PRB", [running], [waiting])

    # zero fill of a section cut after four beats
    short, waiting = good(16, 2), good(2, 1)
    env.send_descriptor(short.desc)
    cut = cut_beats(short, 4, tlast=True)
    env.send_beats(cut)
    env.send(waiting)
    await env.wait_for(lambda: accepted(env.iq, cut[-1]), 300, "end of the short section")
    await pause("zero fill", [], [waiting])

    # discard of an invalid section
    invalid, waiting = env.section(17, 2, shift=9), good(4, 1)
    env.send(invalid)
    env.send(waiting)
    await env.wait_for(lambda: accepted(env.iq, invalid.beats[0]), 300, "invalid marked beat")
    await pause("discard", [], [waiting])

    # marked beat waiting for its descriptor
    waiting = good(5, 2)
    env.send_beats(waiting.beats)
    await env.wait_for(lambda: accepted(env.iq, waiting.beats[0]), 300, "early marked beat")
    cleared = (await env.set_enable(0)).cycle
    env.send_descriptor(waiting.desc)
    await env.cycles(100)
    if any(a.item.tdata == waiting.desc.pack() for a in env.desc.accepted):
        errors.append("descriptor taken while disabled")
    enabled = (await env.set_enable(1)).cycle
    await env.drain(quiet=24)
    valid = first_valid(waiting)
    if valid is None or valid <= enabled:
        errors.append(f"early mark: first valid in cycle {valid}, enable set in {enabled} "
                      f"(cleared in {cleared})")
    errors += check_section(env, waiting, rows, what="section of the early mark")
    await env.finish(log=dut._log)
    raise_errors(errors)


# =============================================================================
# IDLE while work is in flight
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_idle_in_flight(dut):
    """STATUS is read back to back while sections (L 1 and 16, a zero
    fill, an invalid one) and a weight transfer with a pause in it pass
    through, one at a time, under output backpressure. No read may return
    IDLE with its whole sampling window inside the span from the first
    transfer of a piece of work to its last transfer on any port."""
    env, rows = await start(dut, seed=74)
    env.out.set_backpressure(0.5)
    reads = []
    polling = True

    async def poll():
        while polling:
            result = await env.read(bfw_model.STATUS)
            reads.append((result.cycle, result.data & bfw_model.STATUS_IDLE))

    cocotb.start_soon(poll())
    spans = []

    async def run(section, beats=None, valid=True):
        beats = section.beats if beats is None else beats
        env.send_descriptor(section.desc)
        env.send_beats(beats)
        await env.drain(quiet=40)
        first = min(a.cycle for a in env.desc.accepted if a.item.tdata == section.desc.pack())
        last = max(a.cycle for a in env.iq.accepted if a.item is beats[-1])
        if valid:
            last = max(beat.cycle for beat in env.out.beats
                       if beat.tuser & 0xFFFF == section.desc.section_id)
        spans.append((first, last))

    await run(env.section(1, 1, beams=[0], shift=9))
    await run(env.section(16, 2, beams=list(range(7)) * 2 + [0, 1], shift=9))
    short = env.section(8, 2, beams=[1] * 8, shift=9)
    await run(short, cut_beats(short, 3, tlast=True))
    await run(env.section(17, 2, shift=9), valid=False)

    items, _ = env.weight_items(3)
    env.send_weight_beats(items[:3])
    await env.wait_for(lambda: env.bfw.empty, 100, "first weight beats")
    await env.cycles(30)
    env.send_weight_beats(items[3:])
    await env.wait_for(lambda: env.bfw.empty, 100, "last weight beats")
    await env.cycles(30)
    beats = [a.cycle for a in env.bfw.accepted if any(a.item is item for item in items)]
    spans.append((min(beats), max(beats)))

    polling = False
    await env.cycles(10)
    errors = []
    for cycle, idle in reads:
        if not idle:
            continue
        for first, last in spans:
            if first < cycle - 3 and cycle < last:
                errors.append(f"STATUS read completing in cycle {cycle} returned IDLE inside "
                              f"the span {first} to {last}")
    busy = sum(1 for cycle, idle in reads if not idle)
    dut._log.info(f"{len(reads)} STATUS reads, {busy} not idle, spans {spans}")
    if busy < 20:
        errors.append(f"only {busy} STATUS reads returned busy")
    await env.finish(log=dut._log)
    raise_errors(errors)


# =============================================================================
# Clear meeting a weight write and a PRB start
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_clear_meets_write_and_start(dut):
    """A CLEAR_BEAMS access swept across the last beat of a transfer to a
    beam and the arrival of a PRB that uses it, behind a PRB of 16 layers
    that keeps the sequencer busy, and in every other step a second clear
    before the first applies. Every PRB must match the model under one
    table state, with the written and discarded counts adding up."""
    env, rows = await start(dut, seed=75)
    beam = 5
    for step, delay in enumerate(range(0, 24, 2)):
        env.send(env.section(16, 2, beams=[0] * 16, shift=9))
        env.write_beam(beam)
        env.send(env.section(2, 1, beams=[beam, 1], shift=9))
        await env.cycles(delay)
        await env.clear_beams()
        if step % 2:
            await env.clear_beams()
        await env.drain(quiet=40)
        await load_rows(env, {0: env.random_row(), 1: env.random_row()})
    models = await env.finish(log=dut._log)
    dut._log.info(f"{models[-1].table.racing} transfers raced a clear")
