"""Inline decompressor and error check against the specification's model."""

import math

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import inline_ref as ref

CHECK_LATENCY = 9
BEAT_COMPS = 12
ERR_W = 36
CLOCK_NS = 10
RESET_CYCLES = 4


# ---------------------------------------------------------------------------
# Stimulus
# ---------------------------------------------------------------------------

def pack(values, width):
    mask = (1 << width) - 1
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & mask) << (width * lane)
    return word


def recip_of(step):
    return min((1 << 17) - 1, round(65536 / step)) if step else 0


def make_prb(comps, budget, mask, qam_bits, step, recip=None, rng=None, corrupt=None,
             encode_mask=None):
    """A PRB with its encoded fields, optionally damaged, and its expected result.

    encode_mask, if given, is the mask the encoders see instead of mask.
    """
    comps = [int(x) for x in comps]
    assert len(comps) == 24 and all(ref.COMP_MIN <= x <= ref.COMP_MAX for x in comps)
    if recip is None:
        recip = recip_of(step)
    enc = ref.encode_prb(comps, qam_bits, step, recip,
                         mask if encode_mask is None else encode_mask)
    if corrupt is not None:
        corrupt(enc, rng)
    rng = rng or np.random.default_rng(0)
    ctx = []
    for _ in range(2):
        ctx.append({
            "stream": int(rng.integers(0, 16)),
            "start_prb": int(rng.integers(0, 273)),
            "prb_count": int(rng.integers(1, 274)),
            "seq": int(rng.integers(0, 1024)),
            "recip": recip if _ else int(rng.integers(0, 1 << 17)),
            "sec_first": int(rng.integers(0, 2)),
            "sec_last": int(rng.integers(0, 2)),
        })
    passes, sig, energies = ref.check_prb(comps, enc, budget, mask, qam_bits, step)
    return {
        "comps": comps, "budget": budget, "mask": mask, "qam_bits": qam_bits,
        "step": step, "enc": enc, "ctx": ctx,
        "expect": {"pass": passes, "sig": sig, "err": energies},
    }


def beat_inputs(prb, beat):
    lanes = slice(12 * beat, 12 * beat + 12)
    enc = prb["enc"]
    ctx = prb["ctx"][beat]
    return {
        "comps": pack(prb["comps"][lanes], 16),
        "beat_b": beat,
        "sec_first": ctx["sec_first"],
        "sec_last": ctx["sec_last"],
        "stream": ctx["stream"],
        "start_prb": ctx["start_prb"],
        "prb_count": ctx["prb_count"],
        "mask": prb["mask"],
        "qam_bits": prb["qam_bits"],
        "step": prb["step"],
        "recip": ctx["recip"],
        "budget": prb["budget"],
        "seq": ctx["seq"],
        "bfp_exp": pack(enc["bfp_exp"], 4),
        "mu_shift": enc["mu_shift"],
        "mant8": pack(enc["bfp"][8][lanes], 8),
        "mant9": pack(enc["bfp"][9][lanes], 9),
        "mant12": pack(enc["bfp"][12][lanes], 12),
        "mant14": pack(enc["bfp"][14][lanes], 14),
        "code8": pack(enc["mu"][8][lanes], 8),
        "code10": pack(enc["mu"][10][lanes], 10),
        "mod_index": pack(enc["mod_index"][lanes], 5),
        "mod_ok": int(enc["mod_ok"][beat]),
    }


INPUT_WIDTHS = {
    "comps": 192, "beat_b": 1, "sec_first": 1, "sec_last": 1, "stream": 4,
    "start_prb": 9, "prb_count": 9, "mask": 7, "qam_bits": 3, "step": 16,
    "recip": 17, "budget": 5, "seq": 10, "bfp_exp": 16, "mu_shift": 4,
    "mant8": 96, "mant9": 108, "mant12": 144, "mant14": 168, "code8": 96,
    "code10": 120, "mod_index": 60, "mod_ok": 1,
}


def random_inputs(rng):
    return {name: int.from_bytes(rng.bytes((width + 7) // 8), "little") & ((1 << width) - 1)
            for name, width in INPUT_WIDTHS.items()}


def expected_ctx(prb):
    ctx = prb["ctx"][1]
    enc = prb["enc"]
    return {
        "comps": pack(prb["comps"][12:], 16), "beat_b": 1,
        "sec_first": ctx["sec_first"], "sec_last": ctx["sec_last"],
        "stream": ctx["stream"], "start_prb": ctx["start_prb"],
        "prb_count": ctx["prb_count"], "mask": prb["mask"],
        "qam_bits": prb["qam_bits"], "step": prb["step"], "recip": ctx["recip"],
        "budget": prb["budget"], "seq": ctx["seq"],
        "bfp_exp": pack(enc["bfp_exp"], 4), "mu_shift": enc["mu_shift"],
    }


# ---------------------------------------------------------------------------
# Random PRB kinds
# ---------------------------------------------------------------------------

def qam_comps(rng, qam_bits, step):
    limit = (1 << qam_bits) - 1
    levels = 2 * rng.integers(0, limit + 1, 24) - limit
    return [int(v) * step for v in levels]


def random_prb(rng):
    kind = rng.choice(["uniform", "scaled", "scaled", "qam", "qam", "qam_perturb",
                       "tiny", "peaks", "sparse"])
    mask = int(rng.integers(0, 128))
    qam_bits = int(rng.integers(0, 8))
    step = int(rng.integers(0, 1 << 16))
    if kind == "uniform":
        comps = rng.integers(-32768, 32768, 24)
    elif kind == "scaled":
        scale = 2.0 ** rng.uniform(0, 15.5)
        comps = np.clip(np.round(rng.normal(0, scale, 24)), -32768, 32767)
    elif kind in ("qam", "qam_perturb"):
        qam_bits = int(rng.integers(1, 6))
        step = int(rng.integers(1, 32767 // ((1 << qam_bits) - 1) + 1))
        mask |= 1 if rng.random() < 0.85 else 0
        comps = qam_comps(rng, qam_bits, step)
        if kind == "qam_perturb":
            lane = int(rng.integers(0, 24))
            comps[lane] = int(np.clip(comps[lane] + rng.choice([-1, 1]), -32768, 32767))
    elif kind == "tiny":
        comps = rng.integers(-3, 4, 24)
    elif kind == "peaks":
        power = int(rng.integers(1, 16))
        comps = rng.integers(-(1 << power) // 4, (1 << power) // 4 + 1, 24)
        lane = int(rng.integers(0, 24))
        comps[lane] = max(-32768, -(1 << power) - int(rng.integers(0, 3)))
    else:
        comps = np.zeros(24, dtype=np.int64)
        for lane in rng.integers(0, 24, int(rng.integers(1, 4))):
            comps[lane] = rng.integers(-32768, 32768)
    comps = [int(x) for x in comps]

    # Half the budgets sit at the pass boundary of one candidate
    budget = int(rng.integers(0, 32))
    if rng.random() < 0.5:
        enc = ref.encode_prb(comps, qam_bits, step, recip_of(step), mask)
        _, sig, energies = ref.check_prb(comps, enc, 0, mask, qam_bits, step)
        energy = energies[int(rng.integers(0, 6))]
        if 0 < energy < sig:
            budget = min(31, int(math.floor(math.log2(sig / energy))) + int(rng.integers(0, 2)))
    return make_prb(comps, budget, mask, qam_bits, step, rng=rng)


# ---------------------------------------------------------------------------
# Driver and monitor
# ---------------------------------------------------------------------------

def read_int(handle, name):
    bits = str(handle.value)
    if not set(bits) <= {"0", "1"}:
        raise AssertionError(f"{name} is not resolvable: {bits}")
    return int(bits, 2)


async def run_schedule(dut, schedule, seed, reset_at=None):
    """Drive PRBs and gaps, check every result and busy cycle by cycle.

    schedule holds PRB dicts and integers (idle cycles). reset_at, if given, is
    a cycle at which rst_n is pulsed low for two cycles.
    """
    rng = np.random.default_rng(seed)
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    cycles = []
    for item in schedule:
        if isinstance(item, int):
            cycles.extend([None] * item)
        else:
            cycles.extend([(item, 0), (item, 1)])
    total = RESET_CYCLES + len(cycles) + CHECK_LATENCY + 4
    watchdog = total + 50

    valid_history = []
    expected = {}
    results = 0
    in_reset = True
    driven_a = None
    reset_cycles = set()
    if reset_at is not None:
        reset_cycles = {RESET_CYCLES + reset_at, RESET_CYCLES + reset_at + 1}

    dut.rst_n.value = 0
    for name, value in random_inputs(rng).items():
        getattr(dut, name).value = value
    dut.in_valid.value = 0

    for cycle in range(total):
        assert cycle < watchdog, "watchdog expired"
        await RisingEdge(dut.clk)
        in_reset = cycle < RESET_CYCLES or cycle in reset_cycles
        dut.rst_n.value = 0 if in_reset else 1
        index = cycle - RESET_CYCLES
        beat = cycles[index] if 0 <= index < len(cycles) else None
        # The source is reset too, so a beat B whose beat A was lost never comes
        if beat is not None and beat[1] == 1 and driven_a is not beat[0]:
            beat = None
        driven_a = beat[0] if beat is not None and not in_reset and beat[1] == 0 else None
        if in_reset or beat is None:
            for name, value in random_inputs(rng).items():
                getattr(dut, name).value = value
            dut.in_valid.value = 0
            valid_history.append(0)
        else:
            prb, half = beat
            for name, value in beat_inputs(prb, half).items():
                getattr(dut, name).value = value
            dut.in_valid.value = 1
            valid_history.append(1)
            if half == 1:
                expected[cycle + CHECK_LATENCY] = prb

        if in_reset:
            # Anything accepted before the reset must never come out
            expected = {}
            valid_history = [0] * len(valid_history)

        await ReadOnly()
        if in_reset:
            continue
        res_valid = read_int(dut.res_valid, "res_valid")
        busy = read_int(dut.busy, "busy")
        want_busy = int(any(valid_history[-CHECK_LATENCY - 1:-1]))
        assert busy == want_busy, f"cycle {cycle}: busy {busy}, expected {want_busy}"
        prb = expected.pop(cycle, None)
        assert res_valid == int(prb is not None), f"cycle {cycle}: res_valid {res_valid}"
        if prb is None:
            continue
        results += 1
        check_result(dut, prb, cycle)

    assert not expected, f"{len(expected)} results never appeared"
    return results


def check_result(dut, prb, cycle):
    want = prb["expect"]
    pass_bits = read_int(dut.res_pass, "res_pass")
    got_pass = [(pass_bits >> bit) & 1 for bit in range(7)]
    got_sig = read_int(dut.res_sig, "res_sig")
    err_word = read_int(dut.res_err, "res_err")
    got_err = [(err_word >> (ERR_W * slot)) & ((1 << ERR_W) - 1) for slot in range(6)]
    where = f"cycle {cycle}, comps {prb['comps']}, budget {prb['budget']}"
    assert got_sig == want["sig"], f"{where}: sig_energy {got_sig}, expected {want['sig']}"
    assert got_err == want["err"], f"{where}: err_energy {got_err}, expected {want['err']}"
    assert got_pass == want["pass"], f"{where}: pass {got_pass}, expected {want['pass']}"
    for name, value in expected_ctx(prb).items():
        got = read_int(getattr(dut, "res_" + name), "res_" + name)
        assert got == value, f"{where}: ctx {name} {got:#x}, expected {value:#x}"


def coverage_counts(prbs):
    counts = np.zeros((2, 7), dtype=int)
    for prb in prbs:
        for bit, value in enumerate(prb["expect"]["pass"]):
            counts[value, bit] += 1
    return counts


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_prbs(dut):
    """Random PRBs of every kind, back to back and with gaps."""
    rng = np.random.default_rng(20240611)
    schedule, prbs = [], []
    for _ in range(600):
        prb = random_prb(rng)
        prbs.append(prb)
        schedule.append(prb)
        gap = int(rng.choice([0, 0, 0, 1, 2, 5]))
        if gap:
            schedule.append(gap)
    counts = coverage_counts(prbs)
    # Every candidate must both pass and fail somewhere in the set
    assert counts.min() > 5, f"weak stimulus, pass/fail counts per bit:\n{counts}"
    results = await run_schedule(dut, schedule, seed=11)
    assert results == len(prbs)
    dut._log.info("checked %d PRBs, pass/fail per candidate:\n%s", results, counts)


def equality_prb(rng, budget):
    """BFP 14 meets E * 2^B == S exactly: one error of a, the rest exact."""
    error = int(rng.integers(1, 9))
    remainder = ((1 << budget) - 1) * error * error
    comps = [error]
    while remainder and len(comps) < 24:
        root = min(8191, math.isqrt(remainder))
        if len(comps) == 23:
            root = math.isqrt(remainder)
            if root * root != remainder or root > 8191:
                return None
        comps.append(root if rng.random() < 0.5 else -root)
        remainder -= root * root
    if remainder:
        return None
    comps += [0] * (24 - len(comps))

    def zero_first(enc, _):
        enc["bfp"][14][0] = 0

    return comps, zero_first


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_directed(dut):
    """Zero PRB, full-scale values, BFP saturation and budget edges."""
    rng = np.random.default_rng(7)
    prbs = []
    zero = [0] * 24
    full_neg = [-32768] * 24
    full_pos = [32767] * 24
    mixed = [-32768, 32767] * 12
    dr2 = [-257] * 12 + [2] * 12
    for budget in (0, 31):
        for comps in (zero, full_neg, full_pos, mixed, dr2, [-1] * 24, [-1, 0] * 12):
            prbs.append(make_prb(comps, budget, 0x7F, 2, 3, rng=rng))

    # All-zero PRB passes every candidate with zero error except modulation
    zero_prb = prbs[0]["expect"]
    assert zero_prb["pass"] == [0, 1, 1, 1, 1, 1, 1] and zero_prb["sig"] == 0

    # BFP 8 at e = 9 with m = 64 expands to 32767
    sat = make_prb([32767] + [0] * 23, 0, 0x7F, 1, 1, rng=rng)
    assert sat["enc"]["bfp_exp"][0] == 9 and sat["enc"]["bfp"][8][0] == 64
    prbs.append(sat)

    # E = 8 against 16 or 15 full-scale components at B = 31
    for count in (16, 15):
        comps = [-32768] * count + [2, 2] + [0] * (22 - count)
        prb = make_prb(comps, 31, 0x7F, 1, 1, rng=rng)
        assert prb["expect"]["err"][0] == 8
        assert prb["expect"]["pass"][1] == int(count == 16)
        prbs.append(prb)

    # Exact equality E * 2^B == S passes at B and fails at B + 1
    for budget in list(range(0, 21)) + [5, 12, 17]:
        built = None
        while built is None:
            built = equality_prb(rng, budget)
        comps, damage = built
        for trial in (budget, budget + 1):
            prb = make_prb(comps, trial, 0x7F, 3, 5, rng=rng, corrupt=damage)
            want = prb["expect"]
            assert want["err"][5] << budget == want["sig"]
            assert want["pass"][6] == int(trial == budget)
            prbs.append(prb)

    # Exact QAM for every k, including the extreme steps
    for qam_bits in range(1, 6):
        limit = (1 << qam_bits) - 1
        for step in (1, 32767 // limit, int(rng.integers(1, 32767 // limit))):
            comps = qam_comps(rng, qam_bits, step)
            prb = make_prb(comps, 12, 0x01, qam_bits, step, rng=rng)
            assert prb["expect"]["pass"][0] == 1
            prbs.append(prb)

    schedule = []
    for prb in prbs:
        schedule += [prb, int(rng.integers(0, 2))]
    results = await run_schedule(dut, schedule, seed=3)
    assert results == len(prbs)
    dut._log.info("checked %d directed PRBs", results)


def damage(kind):
    """Field damage the encoders never produce, to drive the failure paths."""

    def apply(enc, rng):
        lane = int(rng.integers(0, 24))
        if kind == "bfp_mant":
            width = int(rng.choice(ref.BFP_WIDTHS))
            enc["bfp"][width][lane] = int(rng.integers(0, 1 << width))
        elif kind == "bfp_mant_small":
            width = int(rng.choice(ref.BFP_WIDTHS))
            enc["bfp"][width][lane] = (enc["bfp"][width][lane] + 1) & ((1 << width) - 1)
        elif kind == "bfp_exp":
            enc["bfp_exp"][int(rng.integers(0, 4))] = int(rng.integers(0, 16))
        elif kind == "mu_code":
            bits = int(rng.choice([8, 10]))
            enc["mu"][bits][lane] = int(rng.integers(0, 1 << bits))
        elif kind == "mu_shift":
            enc["mu_shift"] = int(rng.integers(0, 16))
        elif kind == "mod_index":
            enc["mod_index"][lane] = int(rng.integers(0, 32))
        elif kind == "mod_index_high":
            enc["mod_index"] = [i | (int(rng.integers(0, 32)) & 0x18) for i in enc["mod_index"]]
        elif kind == "mod_ok_off":
            enc["mod_ok"][int(rng.integers(0, 2))] = False
        elif kind == "mod_ok_on":
            enc["mod_ok"] = [True, True]

    return apply


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_damaged_fields(dut):
    """Out-of-bound errors, wrong indices, forced ok and masked modulation."""
    rng = np.random.default_rng(99)
    kinds = ["bfp_mant", "bfp_mant_small", "bfp_exp", "mu_code", "mu_shift",
             "mod_index", "mod_index_high", "mod_ok_off", "mod_ok_on", "mod_mask_off"]
    prbs = []
    for _ in range(300):
        kind = str(rng.choice(kinds))
        qam_bits = int(rng.integers(1, 6))
        step = int(rng.integers(1, 32767 // ((1 << qam_bits) - 1) + 1))
        mask = int(rng.integers(0, 128))
        if kind.startswith("mod"):
            mask |= 1 if rng.random() < 0.8 else 0
            comps = qam_comps(rng, qam_bits, step)
            if rng.random() < 0.2:
                qam_bits = int(rng.choice([0, 6, 7]))
        else:
            comps = [int(x) for x in rng.integers(-32768, 32768, 24) >> int(rng.integers(0, 15))]
        encode_mask = None
        if kind == "mod_mask_off":
            # A valid modulation encoding with mask bit 0 clear must not pass
            encode_mask, mask = mask | 1, mask & ~1
        prbs.append(make_prb(comps, int(rng.integers(0, 32)), mask, qam_bits, step,
                             rng=rng, corrupt=damage(kind), encode_mask=encode_mask))
    masked = [p for p in prbs if not p["mask"] & 1 and all(p["enc"]["mod_ok"])]
    assert len(masked) > 10, "too few valid encodings with mask bit 0 clear"
    ones = sum(e == ref.ERR_ENERGY_ONES for p in prbs for e in p["expect"]["err"])
    assert ones > 20, f"only {ones} out-of-bound energies in the set"
    mod_pass = sum(p["expect"]["pass"][0] for p in prbs)
    assert 20 < mod_pass < len(prbs) - 20, f"modulation passes {mod_pass}"
    schedule = []
    for prb in prbs:
        schedule += [prb, int(rng.choice([0, 0, 1]))]
    results = await run_schedule(dut, schedule, seed=5)
    assert results == len(prbs)
    dut._log.info("checked %d damaged PRBs, %d out-of-bound energies", results, ones)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset_in_flight(dut):
    """A reset drops every PRB in the pipeline, later PRBs come out whole."""
    rng = np.random.default_rng(1234)
    schedule = [random_prb(rng) for _ in range(30)]
    results = await run_schedule(dut, schedule, seed=8, reset_at=17)
    # PRBs whose beat B came at least CHECK_LATENCY cycles before the reset, and
    # those after it, are the ones that appear
    assert 0 < results < len(schedule)
    dut._log.info("%d of %d PRBs survived the reset as expected", results, len(schedule))
