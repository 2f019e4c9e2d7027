# =============================================================================
# test_ru_ul_rate.py : uplink rate, latency and source skew
# =============================================================================

import cocotb

from model.ru_ul_model import RuConfig
from tb.ru_config import suite_config
from tb.ru_ul_env import RuEnv, figure, watchdog

LATENCY_LIMIT = 16
START_GAP     = 12

# Skews of the two skew tests as fractions of the FIFO depth C, 100 and 200
# cycles at the shipped 128, on either side of the C - 5 that Section 4.2
# allows without backpressure
SKEW_BELOW    = (100, 128)
SKEW_BEYOND   = (200, 128)


def skew_cycles(cfg, fraction):
    return cfg.src_fifo_depth * fraction[0] // fraction[1]


def full_load(env, sections):
    """Descriptors first, then every source offering a beat every cycle."""
    for section in sections:
        env.send_desc(section.desc)
    for source in range(env.cfg.sources):
        beats = [beat for section in sections for beat in section.beats.get(source, [])]
        env.send_beats(source, beats, first_gap=START_GAP)


def output_rate(beats):
    """Beats a cycle from the first to the last beat taken, and the longest
    gap between two beats."""
    cycles = [beat.cycle for beat in beats]
    gaps = [b - a for a, b in zip(cycles, cycles[1:])]
    return (len(cycles) - 1) / (cycles[-1] - cycles[0]), max(gaps)


def check_rate_and_latency(env, log, name):
    errors = []
    rate, gap = output_rate(env.epoch_beats())
    latencies = env.latencies()
    worst = max(latencies)
    figure(log, f"{name}_beats_per_cycle", rate)
    figure(log, f"{name}_longest_gap_cycles", gap)
    figure(log, f"{name}_latency_max_cycles", worst[0])
    figure(log, f"{name}_latency_min_cycles", min(latencies)[0])
    if gap != 1:
        errors.append(f"{name}: output gap of {gap} cycles, one beat every cycle expected")
    if len(latencies) != len(env.epoch_beats()):
        errors.append(f"{name}: {len(latencies)} latencies for {len(env.epoch_beats())} beats")
    late = [item for item in latencies if item[0] > LATENCY_LIMIT]
    if late:
        errors.append(f"{name}: {len(late)} beats over {LATENCY_LIMIT} cycles, worst "
                      f"{worst[0]} at section {worst[1]} beat {worst[2]}")
    return errors


# =============================================================================
# Rate and latency
# =============================================================================

@cocotb.test(**watchdog(2_000))
async def test_rate_one_prb_sections(dut):
    """Every built source masked, each offering a beat every cycle, and the
    output ready: 1-PRB sections leave at one beat every cycle across the
    section boundaries, each beat at most 16 cycles after its last source
    beat."""
    env = RuEnv(dut, seed=11, max_cycles=2_000)
    await env.start()
    sections = [env.section(1, env.full_mask, shift=int(env.rng.integers(0, 3)))
                for _ in range(200)]
    full_load(env, sections)
    await env.drain()
    await env.finish(log=dut._log)
    errors = check_rate_and_latency(env, dut._log, "one_prb")
    assert len(env.epoch_beats()) == 400
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(3_000))
async def test_rate_273_prb_sections(dut):
    """The same with four back-to-back 273-PRB sections."""
    env = RuEnv(dut, seed=12, max_cycles=3_000)
    await env.start()
    sections = [env.section(273, env.full_mask, shift=shift, start_prb=0)
                for shift in (0, 1, 2, 1)]
    full_load(env, sections)
    await env.drain()
    await env.finish(log=dut._log)
    errors = check_rate_and_latency(env, dut._log, "prb273")
    assert len(env.epoch_beats()) == 4 * 546
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(3_000))
async def test_rate_mixed_lengths(dut):
    """Full load across boundaries between 1-PRB, 273-PRB and mid-length
    sections of every built source."""
    env = RuEnv(dut, seed=13, max_cycles=3_000)
    await env.start()
    counts = [1, 273, 1, 1, 40, 2, 1, 100, 1, 3, 1]
    sections = [env.section(count, env.full_mask, shift=int(env.rng.integers(0, 3)))
                for count in counts]
    full_load(env, sections)
    await env.drain()
    await env.finish(log=dut._log)
    errors = check_rate_and_latency(env, dut._log, "mixed")
    assert not errors, "\n".join(errors)


# =============================================================================
# Skew
# =============================================================================

async def skew_run(dut, seed, fraction, prbs=100, sections=3):
    """The last source starts a fraction of C cycles after the others."""
    skew = skew_cycles(suite_config(RuConfig), fraction)
    env = RuEnv(dut, seed=seed, max_cycles=4_000 + skew)
    await env.start()
    late = env.cfg.sources - 1
    plan = [env.section(prbs, env.full_mask, shift=1) for _ in range(sections)]
    for section in plan:
        env.send_desc(section.desc)
    for source in range(env.cfg.sources):
        beats = [beat for section in plan for beat in section.beats[source]]
        env.send_beats(source, beats, first_gap=START_GAP + (skew if source == late else 0))
    await env.drain()
    result = await env.finish(log=dut._log)
    end = env.cycle
    stalls = [env.stall_cycles(source, 0, end) for source in range(env.cfg.sources)]
    absent = [section.absent for section in result.sections if section.absent]
    return env, stalls, absent


@cocotb.test(**watchdog(3_000))
async def test_skew_below_fifo_depth(dut):
    """The last source starts 100 cycles after the others (C * 100 / 128),
    less than C - 5: no TREADY drop on any source and no source absent."""
    env, stalls, absent = await skew_run(dut, 14, SKEW_BELOW)
    figure(dut._log, f"skew{skew_cycles(env.cfg, SKEW_BELOW)}_stall_cycles", stalls)
    errors = []
    if any(stalls):
        errors.append(f"TREADY low with TVALID high on the sources: {stalls} cycles")
    if absent:
        errors.append(f"sources absent: {absent}")
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(3_500))
async def test_skew_beyond_fifo_depth(dut):
    """The last source starts 200 cycles after the others (C * 200 / 128):
    TREADY drops on the leading sources only, and nothing is lost."""
    env, stalls, absent = await skew_run(dut, 15, SKEW_BEYOND)
    figure(dut._log, f"skew{skew_cycles(env.cfg, SKEW_BEYOND)}_stall_cycles", stalls)
    errors = []
    if not all(stalls[:-1]):
        errors.append(f"no TREADY drop on a leading source: {stalls}")
    if stalls[-1]:
        errors.append(f"TREADY dropped {stalls[-1]} cycles on the late source")
    if absent:
        errors.append(f"sources absent: {absent}")
    assert not errors, "\n".join(errors)
