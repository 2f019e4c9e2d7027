"""Mu-law encoder unit tests, exhaustive over every legal component and shift."""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import mulaw_ref

LANES = 12
COMP_W = 16
MU8_MANT = 4
MU10_MANT = 6
LATENCY = 3
CLOCK_NS = 4


def pack(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * lane)
    return word


def unpack(word, width):
    return [(word >> (width * lane)) & ((1 << width) - 1) for lane in range(LANES)]


async def start(dut):
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_comps.value = 0
    dut.in_shift.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    for _ in range(5):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_beats(dut, beats, rng, gap_rate, max_cycles):
    """Drive (comps, shift) beats, one per cycle with random gaps, and collect outputs.

    Returns the cycles each beat went in, and the cycles and codes that came out.
    """
    in_cycles = []
    out_cycles = []
    out_code8 = []
    out_code10 = []
    pending = list(reversed(beats))
    cycle = 0
    idle_after = 0
    while idle_after <= LATENCY + 2:
        await FallingEdge(dut.clk)
        cycle += 1
        assert cycle < max_cycles, f"watchdog: {cycle} cycles"

        if int(dut.out_valid.value):
            out_cycles.append(cycle)
            out_code8.append(unpack(dut.out_code8.value.to_unsigned(), 8))
            out_code10.append(unpack(dut.out_code10.value.to_unsigned(), 10))

        if pending and rng.random() >= gap_rate:
            comps, shift = pending.pop()
            dut.in_valid.value = 1
            dut.in_comps.value = pack(comps, COMP_W)
            dut.in_shift.value = int(shift)
            in_cycles.append(cycle)
        else:
            # Junk on the data lines while in_valid is low
            dut.in_valid.value = 0
            dut.in_comps.value = int(rng.integers(0, 1 << 62)) << 100
            dut.in_shift.value = int(rng.integers(0, 16))
        if not pending:
            idle_after += 1
    dut.in_valid.value = 0
    return in_cycles, out_cycles, np.array(out_code8), np.array(out_code10)


def beats_of(xs, shifts):
    """Group components of equal shift into beats of 12, padding with zeros."""
    beats = []
    lane_x = []
    lane_s = []
    for shift in range(16):
        values = xs[shifts == shift]
        padded = np.concatenate([values, np.zeros((-len(values)) % LANES, dtype=np.int64)])
        for start_index in range(0, len(padded), LANES):
            chunk = padded[start_index:start_index + LANES]
            beats.append((chunk, shift))
            lane_x.append(chunk)
            lane_s.append(np.full(LANES, shift))
    return beats, np.array(lane_x), np.array(lane_s)


@cocotb.test()
async def test_reference_self_check(dut):
    """The reference codes round-trip within half a step and are the nearest codes."""
    xs, shifts = mulaw_ref.legal_pairs()
    for mant_w in (MU8_MANT, MU10_MANT):
        codes = mulaw_ref.encode(xs, shifts, mant_w)
        y = xs * (1 << shifts)
        magnitude = np.abs(y)
        value = mulaw_ref.decode_magnitude(codes, mant_w)
        largest = mulaw_ref.largest_magnitude(mant_w)
        inside = magnitude <= largest

        # Sign bit is set exactly for negative y
        assert np.array_equal((codes >> (mant_w + 3)) & 1, (y < 0).astype(np.int64))

        # Within half a step of the code's own segment
        half = mulaw_ref.segment_step(codes, mant_w) // 2
        assert np.all(np.abs(magnitude - value)[inside] <= half[inside])

        # No code lies closer than the chosen one
        table = mulaw_ref.decode_magnitude(np.arange(8 << mant_w), mant_w)
        grid = np.arange(0, largest + 1)
        nearest = np.min(np.abs(grid[:, None] - table[None, :]), axis=1)
        chosen = mulaw_ref.decode_magnitude(mulaw_ref.encode(grid, 0, mant_w), mant_w)
        assert np.array_equal(np.abs(grid - chosen), nearest)

        # Above the largest code everything saturates
        assert np.all(value[~inside] == largest)
        assert np.all(mulaw_ref.encode([-32768, 32767], 0, mant_w) & ((8 << mant_w) - 1)
                      == (8 << mant_w) - 1)

        # Expansion returns x within half a step scaled back by the shift
        expanded = mulaw_ref.expand(codes, shifts, mant_w)
        scaled_error = np.abs(xs - expanded) * (1 << shifts)
        bound = half + ((1 << shifts) >> 1)
        assert np.all(scaled_error[inside] <= bound[inside])
        dut._log.info("reference M=%d: %d pairs checked", mant_w, len(xs))


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_exhaustive(dut):
    """Every legal (x, s) pair, code8 and code10, against the reference."""
    await start(dut)
    xs, shifts = mulaw_ref.legal_pairs()
    beats, lane_x, lane_s = beats_of(xs, shifts)
    rng = np.random.default_rng(3301)
    in_cycles, out_cycles, code8, code10 = await run_beats(
        dut, beats, rng, gap_rate=0.05, max_cycles=len(beats) * 2 + 100)

    assert len(out_cycles) == len(beats), f"{len(out_cycles)} beats out, {len(beats)} in"
    assert [c - LATENCY for c in out_cycles] == in_cycles, "latency is not 3 cycles"

    expected8 = mulaw_ref.encode(lane_x, lane_s, MU8_MANT)
    expected10 = mulaw_ref.encode(lane_x, lane_s, MU10_MANT)
    bad8 = np.argwhere(code8 != expected8)
    bad10 = np.argwhere(code10 != expected10)
    for name, bad, got, want in (("code8", bad8, code8, expected8),
                                 ("code10", bad10, code10, expected10)):
        for beat, lane in bad[:5]:
            dut._log.error("%s x=%d s=%d: got 0x%x, expected 0x%x", name, lane_x[beat, lane],
                           lane_s[beat, lane], got[beat, lane], want[beat, lane])
    assert len(bad8) == 0 and len(bad10) == 0, f"{len(bad8)} code8 and {len(bad10)} code10 mismatches"
    dut._log.info("%d beats, %d lanes checked per code", len(beats), lane_x.size)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_drops_beats_in_flight(dut):
    """Beats in the pipeline at reset never come out."""
    await start(dut)
    for _ in range(2):
        await FallingEdge(dut.clk)
        dut.in_valid.value = 1
        dut.in_comps.value = pack([1] * LANES, COMP_W)
        dut.in_shift.value = 0
    await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(2 * LATENCY):
        await FallingEdge(dut.clk)
        assert int(dut.out_valid.value) == 0, "beat survived the reset"
