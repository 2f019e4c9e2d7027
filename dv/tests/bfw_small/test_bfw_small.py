# =============================================================================
# test_bfw_small.py : long random run at eight antennas with counter wrap
# =============================================================================

import dataclasses

import cocotb
import numpy as np

from model.bfw_model import PRB_RES, BfwConfig, check_counters
from tb.axis import IqBeat
from tb.bfw_agents import WeightItem
from tb.bfw_env import BfwEnv, watchdog

CFG          = dataclasses.replace(BfwConfig.SMALL, counter_w=4)
WRAP         = 1 << CFG.counter_w
CYCLES       = 60_000
PHASES       = 3
BACKPRESSURE = 0.3

# Beams: a loaded pool, a pool never written, and one of full-scale weights
LOADED     = list(range(0, 24))
NEVER      = list(range(100, 108))
FULL_SCALE = 250

# Actions of one epoch, shuffled. Every counter sees more than 16 events.
ACTIONS = {"good": 60, "short": 18, "marked": 18, "long": 18, "invalid": 18, "dropped": 18,
           "orphan_desc": 18, "orphan_sec": 18, "unmarked": 10, "saturating": 4}
WEIGHT_TRANSFERS = 60


class Traffic:
    """Random sections and weight transfers with framing errors."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng

    def beams(self, layers):
        pool = LOADED + NEVER if self.rng.random() < 0.3 else LOADED
        return [int(b) for b in self.rng.choice(pool, size=layers)]

    def good(self, count=None):
        rng = self.rng
        layers = int(rng.integers(1, 17))
        count = int(rng.integers(1, 4)) if count is None else count
        return self.env.section(layers, count, beams=self.beams(layers),
                                start_prb=int(rng.integers(0, 273 - count + 1)),
                                shift=int(rng.integers(0, 16)))

    def send(self, kind):
        env, rng = self.env, self.rng
        if kind == "good":
            env.send(self.good(), desc_gap=int(rng.integers(0, 3)), beat_gaps=0.05)
        elif kind == "short":
            section = self.good(int(rng.integers(1, 4)))
            cut = int(rng.integers(1, len(section.beats)))
            section.beats = section.beats[:cut]
            section.beats[-1].tlast = 1
            env.send(section)
        elif kind == "marked":
            section = self.good(int(rng.integers(1, 4)))
            cut = int(rng.integers(1, len(section.beats)))
            section.beats = section.beats[:cut]
            env.send(section)
            env.send(self.good())
        elif kind == "long":
            section = self.good(int(rng.integers(1, 3)))
            section.beats[-1].tlast = 0
            extra = int(rng.integers(0, 4))
            for _ in range(extra):
                section.beats.append(IqBeat(int(rng.integers(0, 1 << 62)), 0, 0))
            if extra:
                section.beats[-1].tlast = 1
            env.send(section)
            if not extra:
                env.send(self.good())
        elif kind == "invalid":
            if rng.random() < 0.5:
                layers, start, count = int(rng.integers(17, 32)), 0, 1
            else:
                layers, count = int(rng.integers(1, 4)), int(rng.integers(2, 5))
                start = 273 - count + int(rng.integers(1, 5))
            section = env.section(layers, count, beams=[0] * min(layers, 16), start_prb=start)
            if rng.random() < 0.3:
                section.beats = section.beats[:int(rng.integers(1, len(section.beats)))]
            env.send(section)
        elif kind == "dropped":
            layers, count = ((0, int(rng.integers(0, 300))) if rng.random() < 0.5
                             else (int(rng.integers(0, 32)), 0))
            env.send_descriptor(env.section(layers, count, beams=[0]).desc)
        elif kind == "orphan_desc":
            env.send_descriptor(self.good(1).desc)
            env.send(self.good())
        elif kind == "orphan_sec":
            env.send(self.good(1), descriptor=False)
            env.send(self.good())
        elif kind == "unmarked":
            for index in range(int(rng.integers(1, 4))):
                env.send_beats([IqBeat(int(rng.integers(0, 1 << 62)), 0,
                                       int(rng.random() < 0.3))])
        elif kind == "saturating":
            layers = 16
            samples = np.full((1, layers, PRB_RES, 2), -32768, dtype=np.int64)
            env.send(env.section(layers, 1, beams=[FULL_SCALE] * layers, samples=samples))

    def weights(self, count):
        """Good transfers to loaded beams and discarded ones (no TLAST on the
        only beat, the transfer then ending at a later TLAST)."""
        env, rng = self.env, self.rng
        for _ in range(count):
            gap = int(rng.integers(5, 80))
            if rng.random() < 0.65:
                env.write_beam(int(rng.choice(LOADED)), gap=gap)
            else:
                beam = int(rng.choice(LOADED))
                items, _ = env.weight_items(beam, gap=gap)
                items[0].tlast = 0
                tail = WeightItem(int(rng.integers(0, 1 << 62)),
                                  beam if rng.random() < 0.5 else beam ^ 1, 1)
                env.send_weight_beats(items + [tail])


async def load(env):
    for beam in LOADED:
        env.write_beam(beam)
    env.write_beam(FULL_SCALE, np.full((CFG.antennas, 2), -32768))
    await env.wait_for(lambda: env.bfw.empty, 2_000, "beam loads")
    await env.cycles(16)


async def phase(env, traffic, rng, log):
    """Loads the beams, runs random traffic with a CLEAR_BEAMS in a pause of
    the samples,
    drains, and checks the outputs so far and this epoch's counters modulo
    2^4. Returns the model's counter values of the epoch."""
    await load(env)
    kinds = [kind for kind, count in ACTIONS.items() for _ in range(count)]
    rng.shuffle(kinds)
    traffic.weights(WEIGHT_TRANSFERS)
    for kind in kinds:
        traffic.send(kind)
    half = len(env.iq.queue) // 2
    await env.wait_for(lambda: len(env.iq.queue) < half, 20_000, "first half of the traffic")

    # The clear meets weight transfers but no PRB in flight. A zero-filled
    # PRB computed across it matches either table, which would leave its
    # layers in the unloaded count undecided.
    await env.pause_samples()
    await env.clear_beams()
    await env.cycles(16)
    env.iq.paused = False
    await env.cycles(int(rng.integers(0, 40)))
    for beam in LOADED:
        env.write_beam(beam)
    env.write_beam(FULL_SCALE, np.full((CFG.antennas, 2), -32768))
    await env.drain(limit=25_000)

    read = await env.read_counters()
    errors = list(env.violations)
    errors += env.check_outputs()
    ranges = env.expected_counters()
    errors += check_counters(CFG, ranges, read)
    log.info(f"epoch {env.epoch} ended in cycle {env.cycle}: model {ranges}, read {read}")
    if errors:
        env.dump("bfw_failure.pkl")
    assert not errors, f"{len(errors)} errors:\n  " + "\n  ".join(errors[:40])
    return ranges


@cocotb.test(**watchdog(CYCLES))
async def test_small_random(dut):
    """Three epochs of random sections with every framing error, weight
    writes and discards, a CLEAR_BEAMS in each and 30% backpressure, with a
    reset in mid-traffic between them: every beat against the model and the
    4-bit counters modulo 16, each counter passing 16 in some epoch."""
    env = BfwEnv(dut, cfg=CFG, seed=61, max_cycles=CYCLES, backpressure=BACKPRESSURE)
    rng = np.random.default_rng(61)
    traffic = Traffic(env, rng)
    await env.start()
    highest = {}
    for number in range(PHASES):
        ranges = await phase(env, traffic, rng, dut._log)
        for name, (low, _) in ranges.items():
            highest[name] = max(highest.get(name, 0), low)
        if number == PHASES - 1:
            break

        # Traffic in flight at the reset
        for _ in range(8):
            traffic.send("good")
        traffic.weights(3)
        await env.wait_for(lambda: len(env.out.beats) > 0 and env.out.waiting
                           or env.sources_empty, 3_000, "traffic in flight")
        await env.cycles(int(rng.integers(5, 60)))
        await env.reset(cycles=int(rng.integers(2, 8)))
        if rng.random() < 0.5:
            env.send_beats(traffic.good().beats[3:])

    short = sorted(name for name, value in highest.items() if value < WRAP)
    dut._log.info(f"largest count per epoch: {highest}")
    assert not short, f"counters that never passed {WRAP}: {short}"
