# =============================================================================
# test_bfw_arith.py : products, rounding ties, saturation and unloaded beams
# =============================================================================

import cocotb
import numpy as np

from model.bfw_model import PRB_RES
from bfw_common import BfwEnv, arithmetic_cover, load_beams, watchdog

CYCLES = 9_000

# Beams of the directed cases
MOST_NEGATIVE = 0
MOST_POSITIVE = 1
HALF_SCALE    = 2
MIXED_SCALE   = 3
NEGATIVE_SAT  = 4
RANDOM_FIRST  = 8
RANDOM_COUNT  = 24
UNLOADED      = 200


def directed_rows(antennas, rng):
    rows = {MOST_NEGATIVE: np.full((antennas, 2), -32768),
            MOST_POSITIVE: np.full((antennas, 2), 32767),
            HALF_SCALE: np.tile([16384, 0], (antennas, 1)),
            NEGATIVE_SAT: np.tile([-32768, 32767], (antennas, 1))}

    # Per antenna: scales 2^14, -2^14, 2^13 and a Q-only weight, so that one
    # sum is a tie at some antennas and not at others
    mixed = np.zeros((antennas, 2), dtype=np.int64)
    for antenna in range(antennas):
        mixed[antenna] = ((16384, 0), (-16384, 0), (8192, 0), (0, 16384))[antenna % 4]
    rows[MIXED_SCALE] = mixed
    for beam in range(RANDOM_FIRST, RANDOM_FIRST + RANDOM_COUNT):
        rows[beam] = rng.integers(-32768, 32768, size=(antennas, 2))
    return rows


def tie_samples(rng, layers, shift):
    """Samples (1, L, 12, 2) whose layer sums are odd multiples of 2^shift,
    or one off, with q of both signs and parities."""
    limit = layers * 32766
    samples = np.zeros((1, layers, PRB_RES, 2), dtype=np.int64)
    for re in range(PRB_RES):
        for part in range(2):
            largest = (limit // (1 << shift) - 1) // 2
            q = int(rng.integers(-largest - 1, largest + 1))
            total = (2 * q + 1) * (1 << shift) + int(rng.choice([0, 0, 0, 1, -1]))
            total = max(min(total, limit), -limit)
            share = [total // layers] * layers
            share[-1] += total - sum(share)
            spread = rng.integers(-4000, 4001, size=layers)
            spread -= int(spread.sum()) // layers
            spread[-1] -= int(spread.sum())
            values = np.array(share) + spread
            if np.abs(values).max() > 32767:
                values = np.array(share)
            samples[0, :, re, part] = values
    return samples


@cocotb.test(**watchdog(CYCLES))
async def test_arithmetic(dut):
    """Largest products, ties of both parities and saturation of both signs
    at every shift, L 1 to 16, zero samples and unloaded beams: every beat
    against the model, then the counters."""
    env = BfwEnv(dut, seed=21, max_cycles=CYCLES)
    rng = np.random.default_rng(21)
    await env.start()
    await load_beams(env, directed_rows(env.cfg.antennas, rng))

    sections = []

    # Largest products and saturation of both signs at every shift
    for shift in range(16):
        sections.append(env.section(16, 1, beams=[MOST_NEGATIVE] * 16, shift=shift,
                                    samples=np.full((1, 16, PRB_RES, 2), -32768)))
        sections.append(env.section(16, 1, beams=[NEGATIVE_SAT] * 16, shift=shift,
                                    samples=np.full((1, 16, PRB_RES, 2), 32767)))
    sections.append(env.section(16, 2, beams=[MOST_POSITIVE] * 16, shift=0,
                                samples=np.full((2, 16, PRB_RES, 2), 32767)))
    sections.append(env.section(16, 1, beams=[MOST_POSITIVE, MOST_NEGATIVE] * 8, shift=3,
                                samples=np.full((1, 16, PRB_RES, 2), -32768)))

    # Ties at every shift
    for shift in range(16):
        for beam in (HALF_SCALE, MIXED_SCALE):
            layers = int(rng.integers(max(2, shift - 2), 17)) if shift >= 14 else \
                int(rng.integers(1, 17))
            sections.append(env.section(layers, 1, beams=[beam] * layers, shift=shift,
                                        samples=tie_samples(rng, layers, shift)))

    # Every layer count on random beams, and zero samples
    for layers in range(1, 17):
        beams = rng.integers(RANDOM_FIRST, RANDOM_FIRST + RANDOM_COUNT, size=layers)
        sections.append(env.section(layers, int(rng.integers(1, 3)), beams=beams,
                                    shift=int(rng.integers(0, 16))))
    sections.append(env.section(4, 2, beams=[RANDOM_FIRST] * 4, samples="zero"))

    # Unloaded beams: all layers, then one layer of three
    sections.append(env.section(3, 1, beams=[UNLOADED] * 3, shift=0))
    sections.append(env.section(3, 1, beams=[RANDOM_FIRST, UNLOADED, RANDOM_FIRST + 1],
                                shift=2))

    for section in sections:
        env.send(section)
    await env.drain()
    models = await env.finish(log=dut._log)

    cover = arithmetic_cover(models)
    missing = []
    for name, shifts in (("tie_even", range(16)), ("tie_odd", range(16)),
                         ("sat_pos", range(6)), ("sat_neg", range(5))):
        absent = sorted(set(shifts) - cover[name])
        if absent:
            missing.append(f"{name} at shifts {absent}")
    dut._log.info(f"arithmetic cover: { {k: sorted(v) for k, v in cover.items()} }")
    assert not missing, "stimulus missed: " + ", ".join(missing)

    unloaded = models[-1].counter_ranges()["unloaded"]
    assert unloaded == (4, 4), f"model expects {unloaded} unloaded layers, the test 4"
