# =============================================================================
# test_bfw_rate.py : PRB rate, sample acceptance, write cost and latency
# =============================================================================

import cocotb
import numpy as np

from model.bfw_model import PRB_RES
from bfw_common import BfwEnv, figure, load_beams, watchdog

LATENCY_LIMIT = 48
SKIP_FIRST    = 4
SKIP_LAST     = 2


def prb_period(layers):
    return max(2 * layers, PRB_RES)


async def run_load(env, layers, sections, prbs_per_section, rng, beams):
    """Queues back-to-back sections with every descriptor ahead of its
    samples, waits for the output, checks it and returns the matches."""
    for _ in range(sections):
        chosen = rng.choice(beams, size=layers)
        env.send(env.section(layers, prbs_per_section, beams=chosen,
                             start_prb=int(rng.integers(0, 273 - prbs_per_section)),
                             shift=int(rng.integers(0, 16))))
    await env.drain()
    models = await env.finish()
    return models[-1].result.matches


def steady(matches):
    """Matches of the steady state: the first and last PRBs are left out."""
    return matches[SKIP_FIRST:len(matches) - SKIP_LAST]


def period_of(matches):
    window = steady(matches)
    starts = [match.first_valid for match in window]
    gaps = np.diff(starts)
    return (starts[-1] - starts[0]) / (len(starts) - 1), int(gaps.max())


def acceptance(env, matches):
    """Beats accepted per cycle on the sample port from the first beat of the
    first steady PRB to the last beat of the last one, and the cycles in that
    window with TVALID high and TREADY low."""
    window = steady(matches)
    cycles = [a.cycle for a in env.iq.accepted if a.epoch == env.epoch]
    beats_per_prb = 2 * window[0].job.layers
    first_prb = SKIP_FIRST
    start = cycles[first_prb * beats_per_prb]
    end = cycles[(first_prb + len(window)) * beats_per_prb - 1]
    valid = env.traces["iq_valid"][start:end + 1]
    ready = env.traces["iq_ready"][start:end + 1]
    taken = int((valid & ready).sum())
    stalls = int((valid & (1 - ready)).sum())
    return taken / (end - start + 1), stalls


async def beams_env(dut, seed, cycles, count=24):
    env = BfwEnv(dut, seed=seed, max_cycles=cycles)
    await env.start()
    beams = list(range(count))
    await load_beams(env, {beam: env.random_row() for beam in beams})
    return env, beams


# =============================================================================
# Full layer count
# =============================================================================

@cocotb.test(**watchdog(3_000))
async def test_full_rate(dut):
    """BFW-1: back-to-back PRBs at L = 16 with the output always ready leave
    at one every 32 cycles, the sample port takes a beat every cycle in the
    steady state, and each PRB's first output beat is valid at most 48
    cycles after its last sample beat."""
    env, beams = await beams_env(dut, 31, 3_000)
    rng = np.random.default_rng(31)
    matches = await run_load(env, 16, 4, 8, rng, beams)

    average, longest = period_of(matches)
    rate, stalls = acceptance(env, matches)
    latency = max(match.latency for match in matches)
    figure(dut._log, "prb_period_l16_cycles", average)
    figure(dut._log, "prb_period_l16_longest_cycles", longest)
    figure(dut._log, "sample_beats_per_cycle_l16", rate)
    figure(dut._log, "sample_stall_cycles_l16", stalls)
    figure(dut._log, "latency_l16_max_cycles", latency)
    assert len(steady(matches)) >= 20
    errors = []
    if average > prb_period(16):
        errors.append(f"PRB period {average:.2f} cycles at L = 16, target 32")
    if stalls or rate < 1.0:
        errors.append(f"sample port took {rate:.3f} beats a cycle with {stalls} stall cycles "
                      "in the steady state at L = 16")
    if latency > LATENCY_LIMIT:
        errors.append(f"latency {latency} cycles at L = 16, limit {LATENCY_LIMIT}")
    assert not errors, "\n".join(errors)


# =============================================================================
# Reduced layer counts
# =============================================================================

@cocotb.test(**watchdog(6_000))
async def test_reduced_layers(dut):
    """BFW-1: back-to-back PRBs at L = 1, 6 and 8 with the output always
    ready leave at one every max(2L, 12) cycles, with the same latency
    limit of 48 cycles."""
    env, beams = await beams_env(dut, 32, 6_000)
    rng = np.random.default_rng(32)
    errors = []
    for layers in (1, 6, 8):
        start = len(env.out.beats) // PRB_RES
        matches = (await run_load(env, layers, 3, 10, rng, beams))[start:]
        average, longest = period_of(matches)
        latency = max(match.latency for match in steady(matches))
        figure(dut._log, f"prb_period_l{layers}_cycles", average)
        figure(dut._log, f"prb_period_l{layers}_longest_cycles", longest)
        figure(dut._log, f"latency_l{layers}_max_cycles", latency)
        if average > prb_period(layers):
            errors.append(f"PRB period {average:.2f} cycles at L = {layers}, target "
                          f"{prb_period(layers)}")
        if latency > LATENCY_LIMIT:
            errors.append(f"latency {latency} cycles at L = {layers}, limit {LATENCY_LIMIT}")
    assert not errors, "\n".join(errors)


# =============================================================================
# Weight writes
# =============================================================================

@cocotb.test(**watchdog(3_500))
async def test_write_per_prb(dut):
    """One beam written in every PRB period at L = 16, to beams in use,
    adds at most one cycle to each PRB: one PRB every 33 cycles or better,
    and every PRB equal to the model with the old or the new weights."""
    env, beams = await beams_env(dut, 33, 3_500)
    rng = np.random.default_rng(33)
    loads = len(env.bfw.accepted)
    prbs = 32
    period = prb_period(16)
    for index in range(prbs + 4):
        items, _ = env.weight_items(int(rng.choice(beams)))
        items[0].gap = 0 if index == 0 else period - len(items)
        env.send_weight_beats(items)
    matches = await run_load(env, 16, 4, prbs // 4, rng, beams)

    average, longest = period_of(matches)
    written = sum(1 for a in env.bfw.accepted[loads:] if a.item.tlast)
    figure(dut._log, "prb_period_l16_write_per_prb_cycles", average)
    figure(dut._log, "prb_period_l16_write_per_prb_longest_cycles", longest)
    dut._log.info(f"{written} transfers during {len(matches)} PRBs")
    assert written >= len(matches)
    assert average <= period + 1, \
        f"PRB period {average:.2f} cycles with a write a PRB, target {period + 1}"
