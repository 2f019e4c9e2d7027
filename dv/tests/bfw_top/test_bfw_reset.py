# =============================================================================
# test_bfw_reset.py : reset in mid-traffic
# =============================================================================

import cocotb
import numpy as np

from model import bfw_model
from bfw_common import BfwEnv, load_beams, watchdog

CYCLES = 5_000


@cocotb.test(**watchdog(CYCLES))
async def test_reset_in_traffic(dut):
    """Reset with sections queued, a weight transfer half received and an
    output beat waiting: outputs low in reset, nothing from before it after
    it, TREADYs high from the first edge, an APB read in the first cycle
    after release returning the reset value, then a section tail that is
    discarded, and good sections and weights that arrive whole."""
    env = BfwEnv(dut, seed=51, max_cycles=CYCLES, backpressure=0.6)
    rng = np.random.default_rng(51)
    await env.start()
    pool = list(range(12))
    await load_beams(env, {beam: env.random_row() for beam in pool})

    for _ in range(10):
        layers = int(rng.integers(1, 17))
        env.send(env.section(layers, int(rng.integers(1, 5)), beams=rng.choice(pool, layers),
                             shift=int(rng.integers(0, 16))))
    await env.wait_for(lambda: len(env.out.beats) >= 30, 3_000, "output beats")

    # Half a transfer, then an output beat held waiting
    items, _ = env.weight_items(3)
    env.send_weight_beats(items[:len(items) // 2])
    await env.wait_for(lambda: env.bfw.empty, 200, "half transfer")
    env.out.hold = True
    await env.wait_for(lambda: env.out.waiting, 200, "output beat waiting")

    errors = []
    in_flight = len(env.iq.queue) + (env.iq.current is not None)
    if not in_flight:
        errors.append("no sample beats in flight at the reset")
    await env.reset(cycles=5)
    release = env.cycle
    env.out.hold = False
    if not env.out.cut:
        errors.append("no output beat was waiting at the reset")
    partial = sum(1 for a in env.bfw.accepted if a.epoch == 0) % env.cfg.weight_beats
    if not partial:
        errors.append("no weight transfer was partly received at the reset")

    # Reset values, with the first access starting in the first cycle after release
    first = await env.read(bfw_model.CTRL)
    if first.cycle != release + 2 + first.waits:
        errors.append(f"first read completed in cycle {first.cycle}, release {release}")
    if first.data != bfw_model.reset_values(env.cfg)[bfw_model.CTRL] or first.slverr:
        errors.append(f"CTRL reads {first.data:#x} (PSLVERR {first.slverr}) in the first "
                      "cycle after reset")
    for offset in (bfw_model.STATUS, bfw_model.IRQ_ENABLE, bfw_model.COUNTERS["sections"],
                   bfw_model.COUNTERS["beats"], bfw_model.COUNTERS["weights_written"]):
        value = await env.read_data(offset)
        expected = bfw_model.reset_values(env.cfg)[offset]
        if value != expected:
            errors.append(f"register {offset:#05x} reads {value:#x} after reset, "
                          f"expected {expected:#x}")

    # The master resumes in mid-section, then sends good sections
    tail = env.section(4, 2, beams=[0, 1, 2, 3], tag=15)
    env.send_beats(tail.beats[5:])
    rewritten = pool[:6]
    for beam in rewritten:
        env.write_beam(beam)
    await env.wait_for(lambda: env.bfw.empty, 500, "weight transfers")
    await env.cycles(16)
    for _ in range(6):
        layers = int(rng.integers(1, 9))
        env.send(env.section(layers, int(rng.integers(1, 4)),
                             beams=rng.choice(rewritten, layers),
                             shift=int(rng.integers(0, 16))))
    stale = env.section(2, 1, beams=[pool[8], pool[9]], shift=0)
    env.send(stale)
    await env.drain()
    models = await env.finish(log=dut._log)

    final = models[-1]
    counts = final.ingress.counts
    if counts["unmarked"] != len(tail.beats) - 5:
        errors.append(f"model counts {counts['unmarked']} unmarked beats")
    stale_match = final.result.matches[-1]
    if stale_match.unloaded != (2, 2):
        errors.append("beams written before the reset were not unloaded after it")
    if len(final.port.writes) != len(rewritten) or final.port.discards:
        errors.append("weight transfers after the reset did not arrive whole")
    assert not errors, "\n".join(errors)
