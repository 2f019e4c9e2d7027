# =============================================================================
# test_prb_exponent.py : PRB exponent unit and BFP bank unit tests
# =============================================================================

from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer, with_timeout

# =============================================================================
# Sizes from the package
# =============================================================================

COMP_W = 16
BEAT_COMPS = 12
PRB_COMPS = 24
WIDTHS = (8, 9, 12, 14)
EXP_W = 4
SHIFT_W = 4
SEC_W = 4 + 9 + 9 + 7 + 3 + 16 + 17 + 5 + 10

BEAT_W = SEC_W + 3 + BEAT_COMPS * COMP_W
EXP_BEAT_W = BEAT_W + len(WIDTHS) * EXP_W + SHIFT_W
MANT_W = BEAT_COMPS * sum(WIDTHS)
BFP_BEAT_W = EXP_BEAT_W + MANT_W

ENC_LATENCY = 3
MAX_EXP_LATENCY = 6

# Beat B accepted to beat A issued, as built
EXP_LATENCY = 4

CLOCK_PS = 2712
RESET_CYCLES = 3
TAIL_CYCLES = 16

# =============================================================================
# Reference model, written from the encoding rules
# =============================================================================


def rne_shift(x, e):
    """RNE(x / 2^e) for integer arrays, exact."""
    x = np.asarray(x, dtype=np.int64)
    if e == 0:
        return x.copy()
    q = x >> e
    r = x - (q << e)
    half = 1 << (e - 1)
    up = (r > half) | ((r == half) & ((q & 1) == 1))
    return q + up


def ref_exponents(prbs):
    """Smallest e >= 0 per PRB and width at which every component fits."""
    prbs = np.asarray(prbs, dtype=np.int64)
    result = np.full((prbs.shape[0], len(WIDTHS)), -1, dtype=np.int64)
    for slot, width in enumerate(WIDTHS):
        low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
        for e in range(COMP_W + 1):
            m = rne_shift(prbs, e)
            fits = np.all((m >= low) & (m <= high), axis=1)
            result[:, slot] = np.where((result[:, slot] < 0) & fits, e, result[:, slot])
    assert np.all(result >= 0)
    return result


def bit_length(values):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values > 0, np.floor(np.log2(np.maximum(values, 1))).astype(np.int64) + 1, 0)


def ref_shifts(prbs):
    """Mu-law shift 15 - n from the one's-complement magnitudes."""
    prbs = np.asarray(prbs, dtype=np.int64)
    magnitude = np.where(prbs >= 0, prbs, -prbs - 1)
    return 15 - bit_length(magnitude.max(axis=1))


# =============================================================================
# Bit packing of the package structs
# =============================================================================


def bits_of(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def pack_comps(comps):
    word = 0
    for index, comp in enumerate(comps):
        word |= (int(comp) & 0xFFFF) << (COMP_W * index)
    return word


def unpack_fields(word, count, width):
    return [signed(bits_of(word, width * index, width), width) for index in range(count)]


def pack_beat(beat):
    return (
        (beat.sec << (BEAT_W - SEC_W))
        | (beat.sec_first << (BEAT_W - SEC_W - 1))
        | (beat.sec_last << (BEAT_W - SEC_W - 2))
        | (beat.beat_b << (BEAT_W - SEC_W - 3))
        | pack_comps(beat.comps)
    )


def unpack_exp_beat(word):
    """Split an fhc_exp_beat_t into its beat, exponents and shift."""
    shift = bits_of(word, 0, SHIFT_W)
    exps = [bits_of(word, SHIFT_W + EXP_W * slot, EXP_W) for slot in range(len(WIDTHS))]
    beat = word >> (SHIFT_W + EXP_W * len(WIDTHS))
    return beat, exps, shift


def unpack_mantissas(word):
    """Mantissas of an fhc_bfp_beat_t by width, lane 0 first."""
    mants = {}
    low = 0
    for width in sorted(WIDTHS):
        mants[width] = unpack_fields(bits_of(word, low, BEAT_COMPS * width), BEAT_COMPS, width)
        low += BEAT_COMPS * width
    return mants, word >> MANT_W


# =============================================================================
# Stimulus
# =============================================================================


@dataclass
class Beat:
    sec: int
    sec_first: int
    sec_last: int
    beat_b: int
    comps: list


@dataclass
class Prb:
    comps: np.ndarray
    beats: list
    a_cycle: int = -1
    b_cycle: int = -1
    exps: list = field(default_factory=list)
    shift: int = 0


def clip16(values):
    return np.clip(np.rint(values), -32768, 32767).astype(np.int64)


PRB_KINDS = ("gauss", "low", "zero", "peak_pos", "peak_neg", "neg_pow2", "pos_carry",
             "review", "uniform")


def make_prb_comps(rng, kind):
    if kind == "gauss":
        level = rng.choice([1.0, 4.0, 30.0, 300.0, 3000.0, 8000.0, 16000.0])
        return clip16(rng.normal(0.0, level, PRB_COMPS))
    if kind == "low":
        return rng.integers(-3, 4, PRB_COMPS)
    if kind == "zero":
        return np.zeros(PRB_COMPS, dtype=np.int64)
    if kind in ("peak_pos", "peak_neg"):
        comps = clip16(rng.normal(0.0, rng.choice([10.0, 2000.0]), PRB_COMPS))
        comps[rng.integers(PRB_COMPS)] = 32767 if kind == "peak_pos" else -32768
        return comps
    if kind == "neg_pow2":
        power = int(rng.integers(7, 16))
        comps = clip16(rng.normal(0.0, (1 << power) / 16, PRB_COMPS))
        comps[rng.integers(PRB_COMPS)] = max(-(1 << power) + int(rng.integers(-3, 4)), -32768)
        return comps
    if kind == "pos_carry":
        power = int(rng.integers(7, 16))
        comps = clip16(rng.normal(0.0, (1 << power) / 16, PRB_COMPS))
        comps[rng.integers(PRB_COMPS)] = min((1 << power) - int(rng.integers(0, 4)), 32767)
        return comps
    if kind == "review":
        return rng.permutation(np.array([-257] * 12 + [2] * 12, dtype=np.int64))
    return rng.integers(-32768, 32768, PRB_COMPS)


def make_prb(rng, comps):
    sec = int(rng.integers(0, 1 << 62)) << (SEC_W - 62) | int(rng.integers(0, 1 << (SEC_W - 62)))
    first, last = int(rng.integers(2)), int(rng.integers(2))
    comps = np.asarray(comps, dtype=np.int64)
    beats = [Beat(sec, first, last, half, [int(c) for c in comps[12 * half:12 * half + 12]])
             for half in (0, 1)]
    return Prb(comps=comps, beats=beats)


class Schedule:
    """Per-cycle input values and the PRBs they carry."""

    def __init__(self):
        self.cycles = []
        self.prbs = []
        self.resets = []
        self.reset(RESET_CYCLES)

    def reset(self, count):
        for _ in range(count):
            self.resets.append(len(self.cycles))
            self.cycles.append((0, 0, 0))

    def idle(self, count):
        for _ in range(count):
            self.cycles.append((1, 0, 0))

    def send_beat(self, prb, half):
        if half == 0:
            prb.a_cycle = len(self.cycles)
            self.prbs.append(prb)
        else:
            prb.b_cycle = len(self.cycles)
        self.cycles.append((1, 1, pack_beat(prb.beats[half])))

    def send_prb(self, prb, gap_ab=0, gap_after=0):
        self.send_beat(prb, 0)
        self.idle(gap_ab)
        self.send_beat(prb, 1)
        self.idle(gap_after)


def random_gap(rng, limit):
    return 0 if rng.random() < 0.6 else int(rng.integers(1, limit + 1))


# =============================================================================
# Expected outputs and checking
# =============================================================================


def annotate(prbs):
    complete = [prb for prb in prbs if prb.b_cycle >= 0]
    if not complete:
        return
    block = np.stack([prb.comps for prb in complete])
    exps = ref_exponents(block)
    shifts = ref_shifts(block)
    for index, prb in enumerate(complete):
        prb.exps = [int(e) for e in exps[index]]
        prb.shift = int(shifts[index])


def first_reset_after(resets, cycle):
    later = [r for r in resets if r >= cycle]
    return later[0] if later else None


def expected_outputs(schedule):
    """Output beats by cycle and busy windows, from the schedule."""
    out_beats = {}
    exp_busy = set()
    for prb in schedule.prbs:
        reset = first_reset_after(schedule.resets, prb.a_cycle + 1)
        end = prb.b_cycle + EXP_LATENCY + 1 if prb.b_cycle >= 0 else None
        stop = end if reset is None or (end is not None and end < reset) else reset - 1
        exp_busy.update(range(prb.a_cycle + 1, stop + 1))
        if prb.b_cycle >= 0 and (reset is None or reset > end):
            out_beats[prb.b_cycle + EXP_LATENCY] = (prb, 0)
            out_beats[prb.b_cycle + EXP_LATENCY + 1] = (prb, 1)
    bfp_busy = set()
    for cycle in out_beats:
        bfp_busy.update(range(cycle + 1, cycle + ENC_LATENCY + 1))
    return out_beats, exp_busy, bfp_busy


class Checker:
    def __init__(self, dut, schedule):
        self.dut = dut
        self.schedule = schedule
        annotate(schedule.prbs)
        self.out_beats, self.exp_busy, self.bfp_busy = expected_outputs(schedule)
        self.exp_seen = {}
        self.beats_checked = 0
        self.bfp_checked = 0
        self.prbs_checked = 0

    def check_exp(self, cycle, valid, word, busy):
        want = self.out_beats.get(cycle)
        assert valid == (want is not None), \
            f"cycle {cycle}: exponent out_valid {valid}, expected {int(want is not None)}"
        assert busy == (cycle in self.exp_busy), \
            f"cycle {cycle}: exponent busy {busy}, expected {int(cycle in self.exp_busy)}"
        if want is None:
            return
        prb, half = want
        beat, exps, shift = unpack_exp_beat(word)
        assert beat == pack_beat(prb.beats[half]), \
            f"cycle {cycle}: beat {'AB'[half]} data differs from the input beat"
        assert exps == prb.exps, \
            f"cycle {cycle}: exponents {exps}, expected {prb.exps} for {prb.comps.tolist()}"
        assert shift == prb.shift, \
            f"cycle {cycle}: mu-law shift {shift}, expected {prb.shift} for {prb.comps.tolist()}"
        self.exp_seen[cycle] = (word, prb, half)
        self.beats_checked += 1
        self.prbs_checked += half

    def check_bfp(self, cycle, valid, word, busy):
        source = self.exp_seen.get(cycle - ENC_LATENCY)
        assert valid == (source is not None), \
            f"cycle {cycle}: BFP out_valid {valid}, expected {int(source is not None)}"
        assert busy == (cycle in self.bfp_busy), \
            f"cycle {cycle}: BFP busy {busy}, expected {int(cycle in self.bfp_busy)}"
        if source is None:
            return
        exp_word, prb, half = source
        mants, ctx = unpack_mantissas(word)
        assert ctx == exp_word, f"cycle {cycle}: context is not the input beat delayed"
        comps = np.asarray(prb.beats[half].comps, dtype=np.int64)
        for slot, width in enumerate(WIDTHS):
            e = prb.exps[slot]
            want = rne_shift(comps, e)
            got = np.asarray(mants[width], dtype=np.int64)
            assert np.array_equal(got, want), \
                f"cycle {cycle}: BFP{width} e={e} mantissas {got.tolist()}, expected {want.tolist()}"
            error = np.abs(got * (1 << e) - comps)
            bound = (1 << (e - 1)) if e > 0 else 0
            assert np.all(error <= bound), f"cycle {cycle}: BFP{width} error over half an LSB"
        self.bfp_checked += 1

    def summary(self):
        expected = len(self.out_beats)
        assert self.beats_checked == expected, \
            f"{self.beats_checked} of {expected} output beats seen"
        assert self.bfp_checked == expected, f"{self.bfp_checked} of {expected} BFP beats seen"
        return (f"{self.prbs_checked} PRBs, {self.beats_checked} exponent beats, "
                f"{self.bfp_checked} BFP beats checked")


# =============================================================================
# Runner
# =============================================================================


def check_widths(dut):
    for handle, width in ((dut.in_beat, BEAT_W), (dut.exp_beat, EXP_BEAT_W),
                          (dut.bfp_beat, BFP_BEAT_W)):
        assert len(handle) == width, f"{handle._name} is {len(handle)} bits, expected {width}"


async def drive_and_check(dut, schedule):
    checker = Checker(dut, schedule)
    total = len(schedule.cycles) + TAIL_CYCLES
    last = [None, None, None]
    for cycle in range(total):
        await RisingEdge(dut.clk)
        values = schedule.cycles[cycle] if cycle < len(schedule.cycles) else (1, 0, 0)
        for index, (handle, value) in enumerate(zip((dut.rst_n, dut.in_valid, dut.in_beat),
                                                    values)):
            if value != last[index]:
                handle.value = value
                last[index] = value
        await ReadOnly()
        if cycle == 0:
            continue
        checker.check_exp(cycle, int(dut.exp_valid.value), dut.exp_beat.value.to_unsigned()
                          if int(dut.exp_valid.value) else 0, int(dut.exp_busy.value))
        checker.check_bfp(cycle, int(dut.bfp_valid.value), dut.bfp_beat.value.to_unsigned()
                          if int(dut.bfp_valid.value) else 0, int(dut.bfp_busy.value))
    return checker.summary()


async def run(dut, schedule):
    """Drive the schedule with a watchdog of its length in clock cycles."""
    check_widths(dut)
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_beat.value = 0
    dut.clk.value = 0
    await Timer(CLOCK_PS, "ps")
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    limit = (len(schedule.cycles) + TAIL_CYCLES + 10) * CLOCK_PS
    result = await with_timeout(drive_and_check(dut, schedule), limit, "ps")
    dut._log.info(result)


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def test_random_gaps(dut):
    """Mixed PRBs with random idle gaps between and inside PRBs."""
    rng = np.random.default_rng(0x5EED01)
    schedule = Schedule()
    for _ in range(2500):
        kind = PRB_KINDS[rng.integers(len(PRB_KINDS))]
        prb = make_prb(rng, make_prb_comps(rng, kind))
        schedule.send_prb(prb, random_gap(rng, 6), random_gap(rng, 8))
    await run(dut, schedule)


@cocotb.test()
async def test_full_rate(dut):
    """One beat every cycle, a new PRB every two cycles."""
    rng = np.random.default_rng(0x5EED02)
    schedule = Schedule()
    for _ in range(2000):
        kind = PRB_KINDS[rng.integers(len(PRB_KINDS))]
        schedule.send_prb(make_prb(rng, make_prb_comps(rng, kind)))
    await run(dut, schedule)


@cocotb.test()
async def test_directed(dut):
    """Review case, extreme peaks and powers of two, one at a time."""
    rng = np.random.default_rng(0x5EED03)
    review = np.array([-257] * 12 + [2] * 12, dtype=np.int64)
    assert ref_exponents(review[None, :])[0][0] == 1, "reference must fit -257 at e = 1"
    cases = [review, rng.permutation(review), np.zeros(PRB_COMPS, dtype=np.int64),
             np.full(PRB_COMPS, -32768), np.full(PRB_COMPS, 32767),
             np.array([-32768, 32767] * 12), np.full(PRB_COMPS, -1), np.full(PRB_COMPS, 1)]
    for power in range(1, 16):
        for delta in range(-2, 3):
            for sign in (1, -1):
                value = int(np.clip(sign * (1 << power) + delta, -32768, 32767))
                comps = np.zeros(PRB_COMPS, dtype=np.int64)
                comps[rng.integers(PRB_COMPS)] = value
                cases.append(comps)
    schedule = Schedule()
    for comps in cases:
        schedule.send_prb(make_prb(rng, comps), random_gap(rng, 3), int(rng.integers(0, 8)))
    await run(dut, schedule)
    review_prb = schedule.prbs[0]
    assert review_prb.exps[0] == 1


@cocotb.test()
async def test_single_value_sweep(dut):
    """Every 16-bit value once, as the PRB maximum or minimum, at full rate."""
    rng = np.random.default_rng(0x5EED04)
    schedule = Schedule()
    for value in range(-32768, 32768):
        comps = np.zeros(PRB_COMPS, dtype=np.int64)
        comps[rng.integers(PRB_COMPS)] = value
        schedule.send_prb(make_prb(rng, comps))
    await run(dut, schedule)


@cocotb.test()
async def test_reset_in_flight(dut):
    """A reset drops a held beat A and PRBs in the pipeline, and nothing else."""
    rng = np.random.default_rng(0x5EED05)
    schedule = Schedule()
    schedule.idle(2)
    for hold in range(1, 12):
        prb = make_prb(rng, make_prb_comps(rng, "gauss"))
        schedule.send_beat(prb, 0)
        schedule.idle(hold - 1)
        schedule.reset(int(rng.integers(1, 3)))
        schedule.idle(int(rng.integers(0, 3)))
    for stage in range(0, EXP_LATENCY):
        schedule.send_prb(make_prb(rng, make_prb_comps(rng, "uniform")), 0, stage)
        schedule.reset(1)
        schedule.send_prb(make_prb(rng, make_prb_comps(rng, "gauss")), int(rng.integers(0, 3)),
                          EXP_LATENCY + 4)
    await run(dut, schedule)
