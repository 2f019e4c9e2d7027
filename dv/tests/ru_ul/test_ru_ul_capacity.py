# =============================================================================
# test_ru_ul_capacity.py : source port capacity and skew at the FIFO depth
# =============================================================================

import cocotb

from model.ru_ul_model import RuConfig
from tb import ru_regs
from tb.ru_config import suite_config
from tb.ru_ul_env import RuEnv, figure, watchdog

START_GAP     = 12
HOLD_CYCLES   = 120

# A port holds exactly C beats and a beat reaches the head of an empty port
# within 4 cycles, so the largest lead without backpressure is C - 5 beats
HEAD_LIMIT    = 4
DEPTH         = suite_config(RuConfig).src_fifo_depth
FREE_LEAD     = DEPTH - 1 - HEAD_LIMIT


async def fifo_depth(env, errors):
    """C from CONFIG.FIFO_DEPTH, checked against the configuration."""
    config = await env.read_data(ru_regs.CONFIG)
    depth = (config >> 4) & 0xFFF
    if depth != env.cfg.src_fifo_depth:
        errors.append(f"CONFIG.FIFO_DEPTH reads {depth}, configured "
                      f"{env.cfg.src_fifo_depth}")
    return env.cfg.src_fifo_depth


def check_fill(env, source, depth, start, errors, name):
    """The source offered a beat every cycle from start: exactly depth
    beats taken on consecutive cycles, then TREADY low with TVALID high in
    every cycle up to now."""
    taken = [item.cycle for item in env.accepted(source)]
    figure(env.dut._log, f"{name}_beats_taken", len(taken))
    if len(taken) != depth:
        errors.append(f"{name}: source {source} took {len(taken)} beats with nothing "
                      f"popped, expected exactly {depth}")
    if taken and taken != list(range(taken[0], taken[0] + len(taken))):
        gaps = [b - a for a, b in zip(taken, taken[1:]) if b - a != 1]
        errors.append(f"{name}: source {source} stalled before it was full, gaps {gaps}")
    if len(taken) >= depth:
        after = taken[depth - 1] + 1
        held = env.stall_cycles(source, after, env.cycle + 1)
        if held != env.cycle + 1 - after:
            errors.append(f"{name}: beat {depth + 1} of source {source} saw TREADY high in "
                          f"{env.cycle + 1 - after - held} of the {env.cycle + 1 - after} "
                          "cycles after the port was full")


# =============================================================================
# Capacity
# =============================================================================

@cocotb.test(**watchdog(3_000))
async def test_capacity_no_section(dut):
    """No descriptor queued and source 0 offering a beat every cycle: the
    port takes exactly C beats on consecutive cycles and holds TREADY low
    for the next. A descriptor and source 1's beats then release it, and
    the section matches the model."""
    env = RuEnv(dut, seed=41, max_cycles=3_000)
    await env.start()
    errors = []
    depth = await fifo_depth(env, errors)

    section = env.section(depth // 2 + 8, 0x3, shift=1)
    env.send_beats(0, section.beats[0], first_gap=START_GAP)
    start = env.cycle
    await env.cycles(depth + HOLD_CYCLES)
    check_fill(env, 0, depth, start, errors, "capacity_no_section")

    env.send_desc(section.desc)
    env.send_beats(1, section.beats[1])
    await env.drain()
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(3_000))
async def test_capacity_masked_source_waiting(dut):
    """WINDOW 65535 and a section of sources 0 and 1, source 1 not yet
    sending its marked beat: source 0 is paired and waits, its port takes
    exactly C beats and holds TREADY low for the next. Source 1 then sends
    its section, which is paired and matches the model."""
    env = RuEnv(dut, seed=42, max_cycles=3_000)
    await env.start()
    errors = []
    depth = await fifo_depth(env, errors)
    await env.set_window(65535)

    section = env.section(depth // 2 + 8, 0x3)
    env.send_desc(section.desc)
    env.send_beats(0, section.beats[0], first_gap=START_GAP)
    start = env.cycle
    await env.cycles(depth + HOLD_CYCLES)
    check_fill(env, 0, depth, start, errors, "capacity_masked_waiting")

    env.send_beats(1, section.beats[1])
    await env.drain(quiet=64)
    result = await env.finish(log=dut._log)
    assert result.sections[0].absent == {}, f"model absence {result.sections[0].absent}"
    assert not errors, "\n".join(errors)


# =============================================================================
# Skew at the depth
# =============================================================================

async def skew_pair(dut, seed, lead):
    """Sources 0 and 1 each offer a beat every cycle for three 100-PRB
    sections, source 1 starting lead cycles after source 0. Returns the
    stall cycles of each source and the errors of the run."""
    env = RuEnv(dut, seed=seed, max_cycles=4_000)
    await env.start()
    errors = []
    depth = await fifo_depth(env, errors)
    plan = [env.section(100, 0x3, shift=1) for _ in range(3)]
    for section in plan:
        env.send_desc(section.desc)
    for source in (0, 1):
        beats = [beat for section in plan for beat in section.beats[source]]
        env.send_beats(source, beats, first_gap=START_GAP + (lead if source else 0))
    await env.drain()
    result = await env.finish(log=dut._log)

    firsts = [env.accepted(source)[0].cycle for source in (0, 1)]
    if firsts[1] - firsts[0] != lead:
        errors.append(f"source 1 started {firsts[1] - firsts[0]} cycles after source 0, "
                      f"the test meant {lead}")
    absent = [section.absent for section in result.sections if section.absent]
    if absent:
        errors.append(f"sources absent: {absent}")
    stalls = [env.stall_cycles(source, 0, env.cycle) for source in (0, 1)]
    return depth, stalls, errors


def check_held(lead, stalls, errors):
    """A lead beyond C - 5 beats holds the leading source 0 back by TREADY
    and never the lagging source 1."""
    if not stalls[0]:
        errors.append(f"lead of {lead} beats: source 0 never saw TREADY low, "
                      f"the largest lead without backpressure is {FREE_LEAD}")
    if stalls[1]:
        errors.append(f"lead of {lead} beats: source 1 saw TREADY low for "
                      f"{stalls[1]} cycles")


@cocotb.test(**watchdog(4_000))
async def test_skew_depth_less_head_latency(dut):
    """Source 0 leads source 1 by C - 5 beats at one beat a cycle, the
    largest lead without backpressure, so no source sees TREADY low."""
    lead = FREE_LEAD
    _, stalls, errors = await skew_pair(dut, 43, lead)
    figure(dut._log, f"skew{lead}_stall_cycles", stalls)
    if any(stalls):
        errors.append(f"lead of {lead} beats: TREADY low with TVALID high for {stalls} "
                      "cycles on sources 0 and 1")
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(4_000))
async def test_skew_depth_less_four(dut):
    """Source 0 leads source 1 by C - 4 beats at one beat a cycle, one beat
    past the largest lead without backpressure, so source 0 sees TREADY low
    and source 1 never does."""
    lead = FREE_LEAD + 1
    _, stalls, errors = await skew_pair(dut, 46, lead)
    figure(dut._log, f"skew{lead}_stall_cycles", stalls)
    check_held(lead, stalls, errors)
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(4_000))
async def test_skew_depth_less_one(dut):
    """Source 0 leads source 1 by C - 1 beats at one beat a cycle, beyond
    C - 5, so source 0 sees TREADY low and source 1 never does."""
    lead = DEPTH - 1
    _, stalls, errors = await skew_pair(dut, 45, lead)
    figure(dut._log, f"skew{lead}_stall_cycles", stalls)
    check_held(lead, stalls, errors)
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(4_000))
async def test_skew_depth_plus_one(dut):
    """Source 0 leads source 1 by C + 1 beats at one beat a cycle. Source 0's
    port would need more than C beats, so it sees TREADY low and source 1
    never does."""
    lead = DEPTH + 1
    _, stalls, errors = await skew_pair(dut, 44, lead)
    figure(dut._log, f"skew{lead}_stall_cycles", stalls)
    check_held(lead, stalls, errors)
    assert not errors, "\n".join(errors)


# =============================================================================
# Descriptor queue
# =============================================================================

@cocotb.test(**watchdog(2_000))
async def test_descriptor_queue_depth(dut):
    """Three descriptors more than the queue depth offered with every source
    held: the queue takes exactly CONFIG.DESC_DEPTH, the active one
    included, and holds TREADY low for the next. Once the sources run,
    every section completes in order against the model."""
    env = RuEnv(dut, seed=46, max_cycles=2_000)
    await env.start()
    errors = []
    config = await env.read_data(ru_regs.CONFIG)
    depth = (config >> 16) & 0xFF
    if depth != env.cfg.desc_depth:
        errors.append(f"CONFIG.DESC_DEPTH reads {depth}, configured {env.cfg.desc_depth}")
    depth = env.cfg.desc_depth

    plan = [env.section(2, int(env.rng.integers(1, env.full_mask + 1)))
            for _ in range(depth + 3)]
    for source in range(env.cfg.sources):
        env.src[source].paused = True
    for section in plan:
        env.send(section)
    start = env.cycle
    await env.cycles(HOLD_CYCLES)
    taken = len(env.desc.accepted)
    valid = env.traces["desc_valid"][start:env.cycle]
    held = int((valid & (1 - env.traces["desc_ready"][start:env.cycle])).sum())
    figure(dut._log, "queue_descriptors_taken", taken)
    if taken != depth:
        errors.append(f"{taken} descriptors taken with the sources held, expected exactly "
                      f"{depth}")
    if held < HOLD_CYCLES - depth - 4:
        errors.append(f"descriptor TREADY low in only {held} of the {HOLD_CYCLES} cycles "
                      "with the queue full")

    for source in range(env.cfg.sources):
        env.src[source].paused = False
    await env.drain()
    result = await env.finish(log=dut._log)
    if len(result.sections) != len(plan):
        errors.append(f"the model completes {len(result.sections)} sections, expected "
                      f"{len(plan)}")
    assert not errors, "\n".join(errors)
