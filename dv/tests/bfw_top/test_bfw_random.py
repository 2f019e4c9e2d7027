# =============================================================================
# test_bfw_random.py : random sections and weight writes under backpressure
# =============================================================================

import cocotb
import numpy as np

from bfw_common import BfwEnv, load_beams, watchdog

BEAM_POOL    = 48
LOADED       = 36
BACKPRESSURE = 0.5


def random_section(env, rng, pool):
    layers = int(rng.integers(1, 17))
    shape = rng.random()
    if shape < 0.25:
        count = 1
    elif shape < 0.9:
        count = int(rng.integers(2, 6))
    else:
        count = int(rng.integers(6, 12))
    start = int(rng.integers(0, 273 - count + 1))
    return env.section(layers, count, beams=rng.choice(pool, size=layers), start_prb=start,
                       shift=int(rng.integers(0, 16)))


def changed_prbs(model):
    """PRBs that used a newer version of one of their beams than the PRB
    before them, that is, that saw a write to a beam in use."""
    count = 0
    previous = 0
    for match in model.result.matches:
        versions = [model.table.version(beam, match.state) for beam in match.job.beams]
        before = [model.table.version(beam, previous) for beam in match.job.beams]
        if versions != before:
            count += 1
        previous = match.state
    return count


@cocotb.test(**watchdog(9_000))
async def test_random_traffic(dut):
    """Random sections (L 1 to 16, random beams, some never loaded, shifts,
    one-PRB sections, idle gaps) with random weight transfers to beams in
    use and 50% output backpressure: every beat against the model with the
    old-or-new weight rule, in order, then the counters."""
    env = BfwEnv(dut, seed=41, max_cycles=9_000, backpressure=BACKPRESSURE)
    rng = np.random.default_rng(41)
    await env.start()
    pool = np.arange(BEAM_POOL)
    await load_beams(env, {int(beam): env.random_row() for beam in pool[:LOADED]})

    for _ in range(56):
        env.send(random_section(env, rng, pool), desc_gap=int(rng.integers(0, 4)),
                 beat_gaps=0.08)
    for _ in range(40):
        beam = int(rng.choice(pool[:LOADED + 6]))
        env.write_beam(beam, gap=int(rng.integers(20, 120)))
    await env.drain(limit=8_000)
    models = await env.finish(log=dut._log)

    changed = changed_prbs(models[-1])
    dut._log.info(f"{changed} PRBs saw a write to a beam in use, "
                  f"{len(models[-1].jobs)} PRBs in all, ended in cycle {env.cycle}")
    assert changed > 0, "no PRB saw a weight write to a beam in use"


@cocotb.test(**watchdog(9_000))
async def test_longest_section(dut):
    """A 273-PRB section at L = 1 between one-PRB sections, with weight
    writes running and 50% output backpressure, arrives whole."""
    env = BfwEnv(dut, seed=42, max_cycles=9_000, backpressure=BACKPRESSURE)
    rng = np.random.default_rng(42)
    await env.start()
    pool = np.arange(8)
    await load_beams(env, {int(beam): env.random_row() for beam in pool})
    env.send(env.section(2, 1, beams=[0, 1], start_prb=272, shift=3))
    env.send(env.section(1, 273, beams=[2], start_prb=0, shift=1))
    env.send(env.section(16, 1, beams=rng.choice(pool, size=16), start_prb=0, shift=5))
    for _ in range(12):
        env.write_beam(int(rng.choice(pool)), gap=int(rng.integers(200, 500)))
    await env.drain(limit=8_500)
    models = await env.finish(log=dut._log)
    prbs = [match.job.prb for match in models[-1].result.matches]
    assert prbs == [272] + list(range(273)) + [0]
