# =============================================================================
# test_ru_ul_errors.py : framing errors, invalid descriptors, window and enable
# =============================================================================

import cocotb

from model.ru_ul_model import MAX_SOURCES, UlDescriptor
from tb import ru_regs
from tb.ru_ul_env import (FATES, RuEnv, arithmetic_cover, arithmetic_rows, figure,
                          send_plan, watchdog)


# =============================================================================
# Framing
# =============================================================================

@cocotb.test(**watchdog(4_000))
async def test_framing_errors(dut):
    """Every source meets lost sections, stale sections of lost descriptors,
    unmarked beats, short sections (early TLAST and a marked beat inside the
    section) and long sections (with TLAST and up to the next marked beat),
    each against the model, with 30% output backpressure."""
    env = RuEnv(dut, seed=31, max_cycles=4_000, backpressure=0.3)
    await env.start()
    rng = env.rng
    sources = env.cfg.sources
    plan = []
    for round_number in range(3):
        for fate in FATES[1:]:
            for source in range(sources):
                mask = int(rng.integers(1, env.full_mask + 1)) | (1 << source)
                fates = {source: fate}
                other = int(rng.integers(0, sources))
                if other != source and rng.random() < 0.5:
                    fates[other] = str(rng.choice(FATES))
                plan.append((env.section(int(rng.integers(1, 4)), mask,
                                         shift=int(rng.integers(0, 3))), True, fates))
        # Sections whose descriptors are lost
        for _ in range(3):
            plan.append((env.section(int(rng.integers(1, 3)),
                                     int(rng.integers(1, env.full_mask + 1))), False, {}))
    plan.append((env.section(2, env.full_mask), True, {}))
    send_plan(env, plan, gaps=0.05)
    await env.drain(limit=4_000)
    result = await env.finish(log=dut._log)

    missing = [f"{name}[{s}]" for name in ("lost", "stale", "unmarked", "short", "long")
               for s in range(sources) if result.counters[f"{name}[{s}]"][0] == 0]
    assert not missing, f"the stimulus met no case of {missing}"


# =============================================================================
# Descriptors
# =============================================================================

INVALID = (
    dict(mask=0),
    dict(prb_count=0),
    dict(start_prb=272, prb_count=2),
    dict(start_prb=511, prb_count=1),
    dict(start_prb=0, prb_count=300),
    dict(shift=3),
)


def invalid_cases(cfg):
    """INVALID, and a mask bit at the configured source count where the
    build has fewer sources than the mask has bits."""
    extra = () if cfg.sources >= MAX_SOURCES else (dict(mask=1 << cfg.sources),)
    return INVALID + extra

VALID_EDGES = (
    dict(start_prb=272, prb_count=1),
    dict(start_prb=0, prb_count=273),
    dict(reserved=0xFFFFF, shift=2),
)


@cocotb.test(**watchdog(3_000))
async def test_invalid_descriptors(dut):
    """Descriptors that are not valid, of every kind the build can meet,
    between good sections: each is dropped and counted, and the good
    sections around them pair as usual. The valid edge cases (the last
    PRB, 273 PRBs, reserved bits set) produce their sections."""
    env = RuEnv(dut, seed=32, max_cycles=3_000)
    await env.start()
    rng = env.rng
    invalid = invalid_cases(env.cfg)
    for fields in invalid + VALID_EDGES:
        env.send(env.section(int(rng.integers(1, 3)), int(rng.integers(1, env.full_mask + 1))))
        base = dict(section_id=env.take_id(), tag=env.next_tag, start_prb=0, prb_count=1,
                    mask=env.full_mask, shift=0, reserved=0)
        base.update(fields)
        desc = UlDescriptor(**base)
        if desc.problem(env.cfg):
            env.send_desc(desc)
            continue
        section = env.section(desc.prb_count, desc.mask, shift=desc.shift,
                              section_id=desc.section_id, start_prb=desc.start_prb,
                              reserved=desc.reserved)
        env.send(section)
    env.send(env.section(1, env.full_mask))
    await env.drain()
    result = await env.finish(log=dut._log)
    assert result.counters["ul_invalid"] == (len(invalid), len(invalid))
    assert len(result.runs[0].invalid) == len(invalid)


# =============================================================================
# Arithmetic
# =============================================================================

@cocotb.test(**watchdog(2_000))
async def test_arithmetic(dut):
    """Sums of one to every built source at every shift with full-scale
    values, small values that give rounding ties, and random values: every
    beat against the model, with ties to even and odd at shifts 1 and 2 and
    saturation both ways at shifts 0 and 1 met."""
    env = RuEnv(dut, seed=33, max_cycles=2_000, backpressure=0.2)
    await env.start()
    rng = env.rng
    full = env.full_mask
    masks = (full, full, 0x7 & full, 0xB & full, 0x3, 1 << (env.cfg.sources - 1))
    for _ in range(4):
        for shift in range(3):
            for mask in masks:
                prbs = int(rng.integers(1, 5))
                data = {s: arithmetic_rows(env, 2 * prbs, shift)
                        for s in range(env.cfg.sources) if mask >> s & 1}
                env.send(env.section(prbs, mask, shift=shift, data=data))
    await env.drain()
    result = await env.finish(log=dut._log)
    cover = arithmetic_cover(env, result)
    dut._log.info(f"arithmetic cover: { {k: sorted(v) for k, v in cover.items()} }")
    missing = []
    for name, shifts in (("tie_even", {1, 2}), ("tie_odd", {1, 2}), ("sat_pos", {0, 1}),
                         ("sat_neg", {0, 1})):
        if not shifts <= cover[name]:
            missing.append(f"{name} at shifts {sorted(shifts - cover[name])}")
    assert not missing, f"arithmetic cases not met: {missing}"
    assert result.counters["ul_saturated"][0] > 0


# =============================================================================
# Window
# =============================================================================

@cocotb.test(**watchdog(4_000))
async def test_late_source(dut):
    """With WINDOW 128, source 1 sends its section long after the window and
    after the section is complete: it is absent with zeros and counted
    late, and its section is stale for the next one. Then a stale section
    trickles in at source 1 while the next section waits for it: the
    discard goes on, the source is made absent and counted late."""
    env = RuEnv(dut, seed=34, max_cycles=4_000)
    await env.start()
    await env.set_window(128)

    first = env.section(4, 0x3)
    env.send(first, sources=(0,))
    env.send_beats(1, first.beats[1], first_gap=500)
    await env.wait_for(lambda: env.src.empty, 800, "late section")
    await env.cycles(60)

    # A stale section at one beat every 40 cycles
    stale = env.section(10, 0x2)
    env.send_beats(1, stale.beats[1][:1])
    for beat in stale.beats[1][1:]:
        beat.gap = 39
    env.send_beats(1, stale.beats[1][1:])
    second = env.section(3, 0x3)
    env.send(second, sources=(0,))
    await env.wait_for(lambda: env.src.empty, 1_500, "stale section")
    await env.cycles(60)

    # Source 1 returns before its next descriptor
    third = env.section(2, 0x3)
    env.send(third, desc=False)
    await env.wait_for(lambda: env.src.empty, 200, "returning beats")
    await env.cycles(40)
    env.send_desc(third.desc)
    await env.drain()
    result = await env.finish(log=dut._log)
    absent = [s.absent for s in result.sections]
    assert absent == [{1: "late"}, {1: "late"}, {}], f"model absence {absent}"
    assert result.counters["stale[1]"] == (2, 2)


@cocotb.test(**watchdog(4_000))
async def test_window_write_during_count(dut):
    """CTRL.WINDOW written during a count: lowered to 100 with the count
    near 200, the source expires at the next counting cycle; raised to 1000
    with the count near 300, a source 700 cycles late is paired."""
    env = RuEnv(dut, seed=35, max_cycles=4_000)
    await env.start()

    first = env.section(2, 0x3)
    env.send(first, sources=(0,))
    await env.wait_for(lambda: env.src.empty, 100, "source 0 beats")
    await env.cycles(200)
    written = await env.set_window(100)
    await env.output_count(4, limit=100)
    expiry = env.epoch_beats()[0].valid_cycle - written.cycle
    figure(dut._log, "window_lowered_first_beat_after_write_cycles", expiry)
    env.send_beats(1, first.beats[1])
    await env.wait_for(lambda: env.src.empty, 100, "late beats")
    await env.cycles(40)
    await env.set_window(512)

    second = env.section(2, 0x3)
    env.send(second, sources=(0,))
    env.send_beats(1, second.beats[1], first_gap=700)
    await env.cycles(300)
    await env.set_window(1000)
    await env.drain(limit=2_000)
    result = await env.finish(log=dut._log)
    absent = [s.absent for s in result.sections]
    assert absent == [{1: "late"}, {}], f"model absence {absent}"
    assert expiry <= 16, f"first beat {expiry} cycles after the window write"


# =============================================================================
# Enable
# =============================================================================

@cocotb.test(**watchdog(3_000))
async def test_ul_enable_cleared_with_queue(dut):
    """CTRL.UL_ENABLE cleared with six descriptors queued: the descriptor
    port stops, the queued sections complete, the source ports go on taking
    beats, and the held descriptors follow once the bit is set again."""
    env = RuEnv(dut, seed=36, max_cycles=3_000)
    await env.start()
    plan = [env.section(2, int(env.rng.integers(1, env.full_mask + 1))) for _ in range(9)]
    for source in range(env.cfg.sources):
        env.src[source].paused = True
    for section in plan[:6]:
        env.send(section)
    await env.wait_for(lambda: env.desc.empty, 100, "six descriptors")
    written = await env.set_ul_enable(False)
    for section in plan[6:]:
        env.send_desc(section.desc)
    for source in range(env.cfg.sources):
        env.src[source].paused = False
    for section in plan[6:]:
        env.send(section, desc=False)
    await env.output_count(6 * 4, limit=1_000)
    await env.cycles(100)

    errors = []
    held = [a for a in env.desc.accepted if a.cycle > written.cycle]
    ready = env.traces["desc_ready"][written.cycle + 2:env.cycle]
    if held:
        errors.append(f"{len(held)} descriptors accepted with UL_ENABLE clear")
    if ready.any():
        errors.append(f"s_axis_uldesc_tready high in {int(ready.sum())} cycles with "
                      "UL_ENABLE clear")
    if not env.src.empty:
        errors.append("source ports stopped taking beats with UL_ENABLE clear")
    status = await env.read_data(ru_regs.STATUS)
    if (status >> ru_regs.UL_IDLE_BIT) & 1:
        errors.append("UL_IDLE set with source beats waiting")
    await env.set_ul_enable(True)
    await env.drain()
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)
