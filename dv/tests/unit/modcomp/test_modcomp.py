"""Modulation compressor unit tests against the Section 3.4 reference."""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import modcomp_ref

LANES = 12
COMP_W = 16
INDEX_W = 5
LATENCY = 3
CLOCK_NS = 4
RECIP_MAX = (1 << 17) - 1
MASK_ALL = 0x7F


def pack(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * lane)
    return word


def unpack(word, width):
    return [(word >> (width * lane)) & ((1 << width) - 1) for lane in range(LANES)]


def largest_step(qam_bits):
    return 32767 // ((1 << qam_bits) - 1)


def nominal_recip(step):
    return min(RECIP_MAX, int(np.floor(65536 / step + 0.5)))


def steps_for(qam_bits, rng):
    top = largest_step(qam_bits)
    picks = {1, top, max(1, round(top * 0.7)), 1448, 2048}
    picks.update(int(v) for v in rng.integers(1, top + 1, size=3))
    return sorted(p for p in picks if p <= top)


def constellation(qam_bits, step, rng, count=LANES):
    levels = 2 * rng.integers(0, 1 << qam_bits, size=count) + 1 - (1 << qam_bits)
    return [int(v) * step for v in levels]


def beat(comps, qam_bits, step, recip, mask=MASK_ALL):
    return {"comps": [int(c) for c in comps], "qam_bits": qam_bits, "step": step,
            "recip": recip, "mask": mask}


async def start(dut):
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_comps.value = 0
    dut.in_mask.value = 0
    dut.in_qam_bits.value = 0
    dut.in_step.value = 0
    dut.in_recip.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    for _ in range(5):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def drive(dut, item):
    dut.in_comps.value = pack(item["comps"], COMP_W)
    dut.in_mask.value = item["mask"]
    dut.in_qam_bits.value = item["qam_bits"]
    dut.in_step.value = item["step"]
    dut.in_recip.value = item["recip"]


async def run_and_check(dut, beats, seed):
    """Drive the beats with random gaps, compare every output with the reference.

    Returns how many beats the reference expects to pass.
    """
    await start(dut)
    rng = np.random.default_rng(seed)
    pending = list(reversed(beats))
    in_cycles = []
    out_cycles = []
    outputs = []
    cycle = 0
    idle_after = 0
    max_cycles = 2 * len(beats) + 100
    while idle_after <= LATENCY + 2:
        await FallingEdge(dut.clk)
        cycle += 1
        assert cycle < max_cycles, f"watchdog: {cycle} cycles"
        if int(dut.out_valid.value):
            out_cycles.append(cycle)
            outputs.append((unpack(dut.out_index.value.to_unsigned(), INDEX_W),
                            int(dut.out_ok.value)))
        if pending and rng.random() >= 0.1:
            drive(dut, pending.pop())
            dut.in_valid.value = 1
            in_cycles.append(cycle)
        else:
            # Junk while in_valid is low
            dut.in_valid.value = 0
            drive(dut, beat(rng.integers(-32768, 32768, size=LANES), int(rng.integers(0, 8)),
                            int(rng.integers(0, 1 << 16)), int(rng.integers(0, 1 << 17)),
                            int(rng.integers(0, 128))))
        if not pending:
            idle_after += 1
    dut.in_valid.value = 0

    assert len(outputs) == len(beats), f"{len(outputs)} beats out, {len(beats)} in"
    assert [c - LATENCY for c in out_cycles] == in_cycles, "latency is not 3 cycles"

    mismatches = 0
    expected_ok = 0
    for number, (item, (index, ok)) in enumerate(zip(beats, outputs)):
        want_index, want_ok = modcomp_ref.beat(item["comps"], item["mask"], item["qam_bits"],
                                               item["step"], item["recip"])
        expected_ok += want_ok
        if index != want_index or ok != int(want_ok):
            mismatches += 1
            if mismatches <= 5:
                dut._log.error("beat %d %s: got index %s ok %d, expected %s ok %d", number,
                               {k: item[k] for k in ("qam_bits", "step", "recip", "mask")},
                               index, ok, want_index, want_ok)
                dut._log.error("  comps %s", item["comps"])
    assert mismatches == 0, f"{mismatches} of {len(beats)} beats differ"
    dut._log.info("%d beats checked, %d expected to pass", len(beats), expected_ok)
    return expected_ok


@cocotb.test()
async def test_reference_self_check(dut):
    """Accepted indices expand to the component, and exact constellations are accepted."""
    rng = np.random.default_rng(17)
    for qam_bits in range(1, 6):
        for step in steps_for(qam_bits, rng):
            for level in range(-(1 << qam_bits) + 1, 1 << qam_bits, 2):
                x = level * step
                accepted, index = modcomp_ref.lane(x, qam_bits, step, nominal_recip(step))
                assert accepted, f"k={qam_bits} h={step} x={x} rejected"
                assert 0 <= index < (1 << qam_bits)
                assert modcomp_ref.expand(index, qam_bits, step) == x
            for x in (level * step + 1, 0, (1 << qam_bits) * step):
                if -32768 <= x <= 32767:
                    assert not modcomp_ref.lane(x, qam_bits, step, nominal_recip(step))[0]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_exact_constellations(dut):
    """Exact QAM components for every k and several steps all pass."""
    rng = np.random.default_rng(101)
    beats = []
    for qam_bits in range(1, 6):
        for step in steps_for(qam_bits, rng):
            recip = nominal_recip(step)
            top = (1 << qam_bits) - 1
            corners = [top * step, -top * step, step, -step] * 3
            beats.append(beat(corners, qam_bits, step, recip))
            for _ in range(6):
                beats.append(beat(constellation(qam_bits, step, rng), qam_bits, step, recip))
    # Step 32768 reaches -32768 with k = 1
    beats.append(beat([-32768] * LANES, 1, 32768, 2))
    passed = await run_and_check(dut, beats, seed=102)
    assert passed == len(beats), "stimulus meant to pass does not pass in the reference"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reciprocal_limits(dut):
    """Reciprocals 0, 1, the largest, and off-nominal ones."""
    rng = np.random.default_rng(201)
    beats = []
    for qam_bits in range(1, 6):
        for step in steps_for(qam_bits, rng):
            nominal = nominal_recip(step)
            comps = constellation(qam_bits, step, rng)
            for recip in (0, 1, RECIP_MAX, nominal - 1, nominal + 1, nominal + 7,
                          max(0, nominal - nominal // 8), min(RECIP_MAX, nominal * 2)):
                beats.append(beat(comps, qam_bits, step, recip))
    passed = await run_and_check(dut, beats, seed=202)
    assert 0 < passed < len(beats), "reciprocal sweep should both pass and fail"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_off_by_one(dut):
    """One LSB off in one lane or in every lane fails the beat."""
    rng = np.random.default_rng(301)
    beats = []
    for qam_bits in range(1, 6):
        for step in steps_for(qam_bits, rng):
            recip = nominal_recip(step)
            for delta in (-1, 1):
                comps = constellation(qam_bits, step, rng)
                lane = int(rng.integers(0, LANES))
                comps[lane] = int(np.clip(comps[lane] + delta, -32768, 32767))
                beats.append(beat(comps, qam_bits, step, recip))
                every = [int(np.clip(c + delta, -32768, 32767))
                         for c in constellation(qam_bits, step, rng)]
                beats.append(beat(every, qam_bits, step, recip))
    passed = await run_and_check(dut, beats, seed=302)
    # Step 1 and 2 make a neighbour of an exact value exact too, so some may pass
    assert passed < len(beats) // 2


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_zero_range_and_section_checks(dut):
    """Zero components, levels out of range, even levels, k outside 1 to 5, step 0, mask."""
    rng = np.random.default_rng(401)
    beats = []
    for qam_bits in range(0, 8):
        beats.append(beat([0] * LANES, qam_bits, 100, nominal_recip(100)))
    for qam_bits in range(1, 6):
        step = largest_step(qam_bits) // 3 + 1
        recip = nominal_recip(step)
        comps = constellation(qam_bits, step, rng)
        with_zero = list(comps)
        with_zero[int(rng.integers(0, LANES))] = 0
        beats.append(beat(with_zero, qam_bits, step, recip))
        outside = list(comps)
        outside[0] = ((1 << qam_bits) + 1) * step
        beats.append(beat(outside, qam_bits, step, recip))
        even = list(comps)
        even[LANES - 1] = 2 * step
        beats.append(beat(even, qam_bits, step, recip))
        beats.append(beat(comps, qam_bits, step, recip, mask=MASK_ALL & ~1))
        beats.append(beat(comps, qam_bits, step, recip, mask=0x1))
        beats.append(beat(comps, qam_bits, step, recip, mask=0x0))
    for qam_bits in (0, 6, 7):
        step = 500
        levels = 2 * rng.integers(0, 32, size=LANES) - 31
        beats.append(beat([int(v) * step for v in levels], qam_bits, step, nominal_recip(step)))
        beats.append(beat([step] * LANES, qam_bits, step, nominal_recip(step)))
    beats.append(beat([0] * LANES, 2, 0, 0))
    beats.append(beat([0] * LANES, 2, 0, RECIP_MAX))
    passed = await run_and_check(dut, beats, seed=402)
    assert passed == 5, "only the mask 0x1 beats should pass"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_random(dut):
    """Random components and section fields, and perturbed constellations."""
    rng = np.random.default_rng(501)
    beats = []
    for _ in range(1500):
        beats.append(beat(rng.integers(-32768, 32768, size=LANES), int(rng.integers(0, 8)),
                          int(rng.integers(0, 1 << 16)), int(rng.integers(0, 1 << 17)),
                          int(rng.integers(0, 128))))
    for _ in range(1500):
        qam_bits = int(rng.integers(1, 6))
        step = int(rng.integers(1, largest_step(qam_bits) + 1))
        recip = int(np.clip(nominal_recip(step) + rng.integers(-2, 3), 0, RECIP_MAX))
        comps = constellation(qam_bits, step, rng)
        for lane in range(LANES):
            if rng.random() < 0.02:
                comps[lane] = int(rng.integers(-32768, 32768))
        beats.append(beat(comps, qam_bits, step, recip, mask=int(rng.integers(0, 128)) | 1))
    passed = await run_and_check(dut, beats, seed=502)
    assert passed > 300, "random stimulus passes too rarely to exercise acceptance"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_wrapped_product(dut):
    """Products o * h that equal x only modulo 2^16 fail."""
    rng = np.random.default_rng(601)
    beats = []
    wrapped = 0
    for qam_bits in range(1, 6):
        for _ in range(12):
            level = 2 * int(rng.integers(0, 1 << (qam_bits - 1))) + 1
            low = 65536 // level + 1
            high = min(65535, (65536 + 32767) // level)
            if low > high:
                continue
            step = int(rng.integers(low, high + 1))
            x = level * step - 65536
            if x <= 0:
                continue
            recip = int(np.floor(level * 65536 / x + 0.5))
            if recip > RECIP_MAX:
                continue
            sign = 1 if rng.random() < 0.5 else -1
            comps = [sign * x] * LANES
            assert (sign * x * recip + (1 << 15)) >> 16 == sign * level
            beats.append(beat(comps, qam_bits, step, recip))
            wrapped += 1
    assert wrapped > 20, "too few wrapped products generated"
    passed = await run_and_check(dut, beats, seed=602)
    assert passed == 0
