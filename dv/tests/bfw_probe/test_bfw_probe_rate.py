# =============================================================================
# test_bfw_probe_rate.py : latency at the layer counts between the edges
# =============================================================================

import cocotb
import numpy as np

from tb.bfw_checks import load_rows, raise_errors
from tb.bfw_env import BfwEnv, watchdog

CYCLES = 9_000
LATENCY_LIMIT = 48
SKIP_FIRST = 4
SKIP_LAST = 2


@cocotb.test(**watchdog(CYCLES))
async def test_latency_mid_layers(dut):
    """Back-to-back PRBs at L = 2 to 5, where the output and not the
    sequencer sets the rate, with the output always ready: one PRB every
    12 cycles and each first output beat valid at most 48 cycles after
    the PRB's last sample beat is taken."""
    env = BfwEnv(dut, seed=73, max_cycles=CYCLES)
    await env.start()
    rng = np.random.default_rng(73)
    beams = list(range(8))
    await load_rows(env, {beam: env.random_row() for beam in beams})
    errors = []
    done = 0
    for layers in (2, 3, 4, 5):
        for _ in range(3):
            env.send(env.section(layers, 8, beams=rng.choice(beams, size=layers),
                                 start_prb=int(rng.integers(0, 265)),
                                 shift=int(rng.integers(0, 16))))
        await env.drain()
        model = env.model()
        matches = model.compare(complete=True).matches[done:]
        done += len(matches)
        window = matches[SKIP_FIRST:len(matches) - SKIP_LAST]
        starts = [match.first_valid for match in window]
        period = (starts[-1] - starts[0]) / (len(starts) - 1)
        latency = max(match.latency for match in window)
        dut._log.info(f"L {layers}: period {period:.2f} cycles, latency {latency} cycles")
        if period > 12:
            errors.append(f"L {layers}: PRB period {period:.2f} cycles, target 12")
        if latency > LATENCY_LIMIT:
            errors.append(f"L {layers}: latency {latency} cycles, limit {LATENCY_LIMIT}")
    await env.finish(log=dut._log)
    raise_errors(errors)
