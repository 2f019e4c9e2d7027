# =============================================================================
# test_bfw_lane.py : applicator lane against exact integer arithmetic
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_NS = 4
HALF_RES = 6
IQ_W = 16
IQ_MAX = (1 << (IQ_W - 1)) - 1
IQ_MIN = -(1 << (IQ_W - 1))
ROUND_BASE = 15
MAX_LAYERS = 16
SHIFTS = 16
WATCHDOG_CYCLES = 400_000


# =============================================================================
# Reference arithmetic
# =============================================================================


def product(weight, sample):
    wi, wq = weight
    xi, xq = sample
    return wi * xi - wq * xq, wi * xq + wq * xi


def round_saturate(value, shift):
    """Ties to even at 2^(15 + shift), then clamp; returns (result, saturated)."""
    n = ROUND_BASE + shift
    quotient = value >> n
    remainder = value - (quotient << n)
    half = 1 << (n - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    if quotient > IQ_MAX:
        return IQ_MAX, True
    if quotient < IQ_MIN:
        return IQ_MIN, True
    return quotient, False


def expected_results(steps, shift):
    sums = [[0, 0] for _ in range(HALF_RES)]
    for step in steps:
        for re in range(HALF_RES):
            real, imag = product(step.weight, step.samples[re])
            sums[re][0] += real
            sums[re][1] += imag
    values, sat = [], 0
    for re, (real, imag) in enumerate(sums):
        out_i, sat_i = round_saturate(real, shift)
        out_q, sat_q = round_saturate(imag, shift)
        values.append((out_i, out_q))
        sat |= int(sat_i or sat_q) << re
    return values, sat, sums


# =============================================================================
# Packing
# =============================================================================


def pack_cplx(pair):
    return (pair[0] & 0xFFFF) | ((pair[1] & 0xFFFF) << IQ_W)


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def pack_samples(samples):
    word = 0
    for re, pair in enumerate(samples):
        word |= pack_cplx(pair) << (2 * IQ_W * re)
    return word


def unpack_results(word):
    pairs = []
    for re in range(HALF_RES):
        cplx = (word >> (2 * IQ_W * re)) & 0xFFFFFFFF
        pairs.append((signed16(cplx), signed16(cplx >> IQ_W)))
    return pairs


# =============================================================================
# Stimulus
# =============================================================================


@dataclass
class Step:
    weight: tuple
    samples: list


@dataclass
class Pass:
    steps: list
    shift: int
    gaps: list = field(default_factory=list)
    label: str = ""

    @property
    def layers(self):
        return len(self.steps)


def random_cplx(rng, extreme_rate=0.1):
    pair = []
    for _ in range(2):
        if rng.random() < extreme_rate:
            pair.append(int(rng.choice([IQ_MIN, IQ_MAX, IQ_MIN + 1, -1, 0, 1])))
        else:
            pair.append(int(rng.integers(IQ_MIN, IQ_MAX + 1)))
    return tuple(pair)


def random_pass(rng, layers, shift, extreme_rate=0.1, gap_rate=0.0):
    steps = []
    for _ in range(layers):
        samples = [random_cplx(rng, extreme_rate) for _ in range(HALF_RES)]
        steps.append(Step(random_cplx(rng, extreme_rate), samples))
    gaps = [int(rng.integers(1, 4)) if rng.random() < gap_rate else 0 for _ in range(layers)]
    gaps[0] = 0
    return Pass(steps, shift, gaps, f"random L={layers} S={shift}")


def split_sum(total, parts, rng):
    """Splits total into parts integers in [-IQ_MAX, IQ_MAX]; None if it cannot."""
    if abs(total) > parts * IQ_MAX:
        return None
    values = []
    left = total
    for index in range(parts):
        room = (parts - index - 1) * IQ_MAX
        low = max(-IQ_MAX, left - room)
        high = min(IQ_MAX, left + room)
        value = int(rng.integers(low, high + 1)) if index < parts - 1 else left
        values.append(value)
        left -= value
    return values


def targeted_pass(targets, shift, layers, rng, label):
    """A pass whose six exact sums are the (I, Q) pairs in targets.

    Every layer but one carries weight -1.0 on I or on Q, so it adds a
    multiple of 2^15 chosen per RE; the remaining layer carries weight
    2^-15 and adds the low 15 bits. Both weight forms route the products
    through different real multiplies."""
    high_layers = layers - 1
    splits = []
    lows = []
    for real, imag in targets:
        low_i = real & 0x7FFF
        low_q = imag & 0x7FFF
        part_i = split_sum(-((real - low_i) >> 15), high_layers, rng)
        part_q = split_sum(-((imag - low_q) >> 15), high_layers, rng)
        if part_i is None or part_q is None:
            return None
        splits.append((part_i, part_q))
        lows.append((low_i, low_q))

    steps = []
    for layer in range(high_layers):
        if rng.random() < 0.5:
            weight = (IQ_MIN, 0)
            samples = [(split[0][layer], split[1][layer]) for split in splits]
        else:
            weight = (0, IQ_MIN)
            samples = [(split[1][layer], -split[0][layer]) for split in splits]
        steps.append(Step(weight, samples))
    if rng.random() < 0.5:
        steps.append(Step((1, 0), [(low_i, low_q) for low_i, low_q in lows]))
    else:
        steps.append(Step((0, 1), [(low_q, -low_i) for low_i, low_q in lows]))
    order = rng.permutation(layers)
    built = Pass([steps[int(index)] for index in order], shift, [0] * layers, label)
    _, _, sums = expected_results(built.steps, shift)
    assert [tuple(pair) for pair in sums] == [tuple(t) for t in targets], "stimulus build"
    return built


def tie_limit(layers, n):
    return min(40000, ((layers - 1) * IQ_MAX << 15) // (1 << n) - 2)


def reachable(value, layers):
    return abs(value) <= (layers - 1) * IQ_MAX * (1 << 15)


# =============================================================================
# Testbench environment
# =============================================================================


@dataclass
class Expected:
    values: list
    sat: int
    last_cycle: int
    label: str


class LaneEnv:
    """Drives one cycle at a time and checks every output against the reference."""

    def __init__(self, dut):
        self.dut = dut
        self.rng = np.random.default_rng(cocotb.RANDOM_SEED)
        self.cycle = 0
        self.pending = deque()
        self.open_steps = None
        self.depth = None
        self.latencies = set()
        self.results = 0
        self.saturated = {"pos": set(), "neg": set()}
        self.ties = set()

    def idle_inputs(self, junk=False):
        dut = self.dut
        rng = self.rng
        dut.in_valid.value = 0
        if junk:
            dut.in_first.value = int(rng.integers(0, 2))
            dut.in_last.value = int(rng.integers(0, 2))
            dut.in_shift.value = int(rng.integers(0, SHIFTS))
            dut.in_samples.value = int.from_bytes(rng.bytes(24), "little")
            dut.in_weight.value = int.from_bytes(rng.bytes(4), "little")
        else:
            dut.in_first.value = 0
            dut.in_last.value = 0
            dut.in_shift.value = 0
            dut.in_samples.value = 0
            dut.in_weight.value = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.clk.value = 0
        self.idle_inputs()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        self.depth = int(dut.lane_depth.value)
        dut._log.info("lane depth from the package: %d cycles", self.depth)

    # -- one cycle -------------------------------------------------------------

    async def tick(self, step=None, first=False, last=False, shift=0, label=""):
        dut = self.dut
        self.cycle += 1
        if self.cycle > WATCHDOG_CYCLES:
            raise AssertionError("watchdog: simulation ran too long")

        if step is None:
            self.idle_inputs(junk=True)
        else:
            dut.in_valid.value = 1
            dut.in_first.value = int(first)
            dut.in_last.value = int(last)
            dut.in_shift.value = shift if last else int(self.rng.integers(0, SHIFTS))
            dut.in_samples.value = pack_samples(step.samples)
            dut.in_weight.value = pack_cplx(step.weight)

        await ReadOnly()
        self.check()

        if step is not None:
            if first:
                self.open_steps = []
            assert self.open_steps is not None, "testbench: step without a first step"
            self.open_steps.append(step)
            if last:
                values, sat, sums = expected_results(self.open_steps, shift)
                self.note_coverage(sums, shift)
                self.pending.append(Expected(values, sat, self.cycle, label))
                self.open_steps = None

        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    def check(self):
        dut = self.dut
        valid = int(dut.out_valid.value)
        if self.pending:
            due = self.pending[0].last_cycle + self.depth
            assert valid or self.cycle < due, (
                f"cycle {self.cycle}: no result for the pass ({self.pending[0].label}) "
                f"whose last step came in cycle {self.pending[0].last_cycle}"
            )
        if not valid:
            return
        assert self.pending, f"cycle {self.cycle}: out_valid with no pass outstanding"
        expected = self.pending.popleft()
        latency = self.cycle - expected.last_cycle
        self.latencies.add(latency)
        assert len(self.latencies) == 1, f"latency not constant: seen {sorted(self.latencies)}"
        assert latency == self.depth, (
            f"cycle {self.cycle}: result {latency} cycles after the last step, "
            f"expected {self.depth}"
        )
        got = unpack_results(int(dut.out_result.value))
        sat = int(dut.out_sat.value)
        assert got == expected.values, (
            f"cycle {self.cycle} ({expected.label}): results {got}, expected {expected.values}"
        )
        assert sat == expected.sat, (
            f"cycle {self.cycle} ({expected.label}): sat {sat:06b}, expected {expected.sat:06b}"
        )
        self.results += 1

    def note_coverage(self, sums, shift):
        n = ROUND_BASE + shift
        for pair in sums:
            for value in pair:
                result = value >> n
                remainder = value - (result << n)
                if remainder == 1 << (n - 1):
                    self.ties.add((shift, result & 1))
                rounded, saturated = round_saturate(value, shift)
                if saturated:
                    self.saturated["pos" if rounded > 0 else "neg"].add(shift)

    # -- passes and resets -----------------------------------------------------

    async def run_pass(self, lane_pass):
        for index, step in enumerate(lane_pass.steps):
            for _ in range(lane_pass.gaps[index] if lane_pass.gaps else 0):
                await self.tick()
            await self.tick(
                step,
                first=index == 0,
                last=index == lane_pass.layers - 1,
                shift=lane_pass.shift,
                label=lane_pass.label,
            )

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def drain(self):
        await self.idle(self.depth + 2)
        assert not self.pending, f"{len(self.pending)} results never came"

    async def reset(self, cycles=2):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs(junk=True)
        for _ in range(cycles):
            self.cycle += 1
            await ReadOnly()
            assert int(dut.out_valid.value) == 0, f"cycle {self.cycle}: out_valid in reset"
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
        self.pending.clear()
        self.open_steps = None
        dut.rst_n.value = 1


async def start_env(dut):
    env = LaneEnv(dut)
    await env.start()
    return env


# =============================================================================
# Tests
# =============================================================================


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_largest_products(dut):
    """Full-scale weights and samples in every layer, at every L and shift."""
    env = await start_env(dut)
    corners = [(IQ_MIN, IQ_MIN), (IQ_MIN, IQ_MAX), (IQ_MAX, IQ_MIN), (IQ_MAX, IQ_MAX)]
    weights = [(IQ_MIN, IQ_MIN), (IQ_MIN, IQ_MAX), (IQ_MAX, IQ_MIN)]
    samples_sets = [
        [(IQ_MIN, IQ_MIN)] * HALF_RES,
        corners + [(IQ_MIN, 0), (0, IQ_MIN)],
        [(IQ_MAX, IQ_MAX)] * 3 + [(IQ_MIN, IQ_MAX)] * 3,
    ]
    for layers in (1, 2, 4, 8, 15, 16):
        for shift in range(SHIFTS):
            for weight in weights:
                for samples in samples_sets:
                    steps = [Step(weight, list(samples)) for _ in range(layers)]
                    await env.run_pass(
                        Pass(steps, shift, [0] * layers, f"full scale L={layers} S={shift}")
                    )
    await env.drain()
    dut._log.info(
        "%d results, latency %s, saturated positive at shifts %s, negative at %s",
        env.results, sorted(env.latencies), sorted(env.saturated["pos"]),
        sorted(env.saturated["neg"]),
    )
    assert env.saturated["pos"] == set(range(6)), "positive saturation not reached at 0..5"
    assert env.saturated["neg"] == set(range(5)), "negative saturation not reached at 0..4"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rounding_ties(dut):
    """Sums exactly half way, and one either side, at every shift and both parities."""
    env = await start_env(dut)
    rng = env.rng
    layers_choice = (2, 3, 5, 9, 16)
    for shift in range(SHIFTS):
        n = ROUND_BASE + shift
        for parity in (0, 1):
            for _ in range(6):
                layers = int(rng.choice([v for v in layers_choice if tie_limit(v, n) >= 3]))
                limit = tie_limit(layers, n)
                targets = []
                for _ in range(HALF_RES):
                    pair = []
                    for _ in range(2):
                        quotient = int(rng.integers(-limit, limit + 1))
                        quotient += (quotient & 1) ^ parity
                        if quotient > limit:
                            quotient -= 2
                        offset = int(rng.choice([0, 0, 0, -1, 1]))
                        pair.append((quotient << n) + (1 << (n - 1)) + offset)
                    targets.append(tuple(pair))
                built = targeted_pass(targets, shift, layers, rng, f"ties S={shift} q%2={parity}")
                assert built is not None, "testbench: unreachable tie"
                await env.run_pass(built)
    await env.drain()
    dut._log.info("%d results, ties seen (shift, parity of q): %d", env.results, len(env.ties))
    missing = {(s, p) for s in range(SHIFTS) for p in (0, 1)} - env.ties
    assert not missing, f"ties not reached: {sorted(missing)}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_saturation_edges(dut):
    """Results at the edges of the range, rounded across them or not, at every shift."""
    env = await start_env(dut)
    rng = env.rng
    layers = MAX_LAYERS
    unreached = []
    for shift in range(SHIFTS):
        n = ROUND_BASE + shift
        half = 1 << (n - 1)
        edges = [
            (IQ_MAX << n),
            (IQ_MAX << n) + half - 1,
            (IQ_MAX << n) + half,
            ((IQ_MAX + 1) << n),
            ((IQ_MAX + 5) << n) + 3,
            (IQ_MIN << n),
            (IQ_MIN << n) - half,
            (IQ_MIN << n) - half - 1,
            ((IQ_MIN - 1) << n) - half,
            ((IQ_MIN - 1) << n) + half,
            ((IQ_MIN - 7) << n),
        ]
        usable = [value for value in edges if reachable(value, layers)]
        unreached.extend((shift, value) for value in edges if not reachable(value, layers))
        if not usable:
            continue
        for _ in range(8):
            targets = [
                (int(rng.choice(usable)), int(rng.choice(usable))) for _ in range(HALF_RES)
            ]
            built = targeted_pass(targets, shift, layers, rng, f"edges S={shift}")
            assert built is not None, "testbench: unreachable edge"
            await env.run_pass(built)
    await env.drain()
    dut._log.info(
        "%d results, saturated positive at shifts %s, negative at %s, %d edge sums "
        "beyond the reach of 16 layers", env.results, sorted(env.saturated["pos"]),
        sorted(env.saturated["neg"]), len(unreached),
    )
    assert env.saturated["pos"] >= set(range(4)), "positive saturation missed at 0..3"
    assert env.saturated["neg"] >= set(range(4)), "negative saturation missed at 0..3"


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_random_passes(dut):
    """Random passes of every L and shift, with gaps and back to back."""
    env = await start_env(dut)
    rng = env.rng
    seen_layers = set()
    for index in range(1500):
        layers = int(rng.integers(1, MAX_LAYERS + 1))
        shift = int(rng.integers(0, SHIFTS))
        extreme = float(rng.choice([0.0, 0.1, 0.6]))
        gap_rate = float(rng.choice([0.0, 0.0, 0.2, 0.5]))
        await env.run_pass(random_pass(rng, layers, shift, extreme, gap_rate))
        seen_layers.add(layers)
        if rng.random() < 0.15:
            await env.idle(int(rng.integers(1, 9)))
    await env.drain()
    dut._log.info("%d results, latency %s", env.results, sorted(env.latencies))
    assert seen_layers == set(range(1, MAX_LAYERS + 1)), "not every L was run"
    assert env.results == 1500


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_gaps_and_back_to_back(dut):
    """Accumulators hold across idle cycles, and passes follow with no gap."""
    env = await start_env(dut)
    rng = env.rng

    # gap before every step after the first
    for layers in range(1, MAX_LAYERS + 1):
        built = random_pass(rng, layers, int(rng.integers(0, SHIFTS)), 0.2)
        built.gaps = [0] + [int(rng.integers(1, 6)) for _ in range(layers - 1)]
        await env.run_pass(built)

    # one-layer passes, first and last together, every cycle
    for _ in range(64):
        await env.run_pass(random_pass(rng, 1, int(rng.integers(0, SHIFTS)), 0.2))

    # back to back at every L, with a long idle stretch inside one pass
    for layers in list(range(1, MAX_LAYERS + 1)) * 2:
        await env.run_pass(random_pass(rng, layers, int(rng.integers(0, SHIFTS)), 0.2))
    built = random_pass(rng, 6, 3, 0.2)
    built.gaps = [0, 0, 40, 0, 1, 0]
    await env.run_pass(built)
    await env.drain()
    dut._log.info("%d results, latency %s", env.results, sorted(env.latencies))
    assert env.results == 16 + 64 + 32 + 1


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset_mid_pass(dut):
    """A reset drops the open pass and results in flight; later passes are exact."""
    env = await start_env(dut)
    rng = env.rng
    cut_points = list(range(0, 8)) + [env.depth - 1, env.depth]
    for cut in cut_points:
        # a finished pass whose result is still in the pipeline, then an open one
        await env.run_pass(random_pass(rng, 3, 2, 0.2))
        built = random_pass(rng, 12, int(rng.integers(0, SHIFTS)), 0.2)
        for index, step in enumerate(built.steps[:cut]):
            await env.tick(step, first=index == 0, last=False, shift=built.shift)
        await env.reset(cycles=int(rng.integers(1, 4)))

        # nothing from before the reset may appear
        for _ in range(env.depth + 3):
            await env.tick()
        before = env.results
        for _ in range(3):
            await env.run_pass(random_pass(rng, int(rng.integers(1, 17)), 5, 0.2))
        await env.drain()
        assert env.results - before == 3, f"cut {cut}: {env.results - before} results of 3"
    dut._log.info("%d results, latency %s", env.results, sorted(env.latencies))
