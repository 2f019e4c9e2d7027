# =============================================================================
# test_ru_dl_methods.py : every method, parameter, size and beat position
# =============================================================================

import cocotb
import numpy as np

from model import traffic
from model.ru_dl_model import (METHOD_BFP8, METHOD_BFP9, METHOD_BFP12, METHOD_BFP14,
                               METHOD_MOD, METHOD_MULAW8, METHOD_MULAW10, PRB_COMPS,
                               method_counter, mulaw_decode, record_bytes)
from ru_dl_common import (ENGINE_MASKS, VALID_HEADERS, engine_prb, figure, qam_step,
                          random_record, record_offsets, start, watchdog)

# a header of every record size
SIZE_HEADERS = {4: (METHOD_MOD, 1), 7: (METHOD_MOD, 2), 10: (METHOD_MOD, 3),
                13: (METHOD_MOD, 4), 16: (METHOD_MOD, 5), 25: (METHOD_BFP8, 3),
                28: (METHOD_BFP9, 5), 31: (METHOD_MULAW10, 7), 37: (METHOD_BFP12, 1),
                43: (METHOD_BFP14, 9), 49: (0, 0)}
RECORD_SIZES = tuple(SIZE_HEADERS)


# =============================================================================
# Methods and parameters
# =============================================================================

@cocotb.test(**watchdog(8_000))
async def test_every_method_and_parameter(dut):
    """Every defined header byte, three records each, with modulation at
    small and large steps, random input gaps and 50% output backpressure."""
    env = await start(dut, 8_000, seed=11)
    rng = np.random.default_rng(11)
    steps = (1, 5, 1000, 1057, 32767, 65535)
    for number, (method, param) in enumerate(VALID_HEADERS):
        records = [random_record(rng, method, param) for _ in range(3)]
        step = steps[number % len(steps)] if method == METHOD_MOD else int(rng.integers(0, 65536))
        env.send(env.hand_packet(number % 16, records, step), gaps=0.3)
    for k in range(1, 6):
        for step in steps:
            records = [random_record(rng, METHOD_MOD, k) for _ in range(2)]
            env.send(env.hand_packet(k, records, step), gaps=0.3)
    await env.drain()
    model = await env.finish(log=dut._log)
    counts = model.counts()
    assert all(counts[method_counter(m)] > 0 for m in range(8))
    assert counts["dl_saturated"] > 0


@cocotb.test(**watchdog(6_000))
async def test_mulaw_ties_every_shift(dut):
    """Codes whose decoded value is a tie at the shift, for both widths and
    every shift from 0 to 15, mixed with random codes."""
    env = await start(dut, 6_000, seed=12)
    rng = np.random.default_rng(12)
    ties = 0
    for method, width in ((METHOD_MULAW8, 8), (METHOD_MULAW10, 10)):
        for shift in range(16):
            tie_codes = [code for code in range(1 << width) if shift and
                         mulaw_decode(code, width, 0) % (1 << shift) == 1 << (shift - 1)]
            records = []
            for _ in range(3):
                fields = [int(v) for v in rng.integers(0, 1 << width, PRB_COMPS)]
                if tie_codes:
                    picks = rng.choice(tie_codes, PRB_COMPS)
                    fields = [int(p) if rng.random() < 0.7 else f
                              for p, f in zip(picks, fields)]
                    ties += sum(1 for f in fields if f in tie_codes)
                records.append(record_bytes(method, shift, fields))
            env.send(env.hand_packet(shift, records), gaps=0.2)
    await env.drain()
    await env.finish(log=dut._log)
    figure(dut._log, "mulaw_tie_components", ties)
    assert ties > 1000


@cocotb.test(**watchdog(4_000))
async def test_bfp_exponent_nine(dut):
    """BFP of every width at exponent 9 with the extreme mantissas, which
    saturate, and at exponents 0 and 8 for contrast."""
    env = await start(dut, 4_000, seed=13)
    rng = np.random.default_rng(13)
    for method, width in ((METHOD_BFP8, 8), (METHOD_BFP9, 9), (METHOD_BFP12, 12),
                          (METHOD_BFP14, 14)):
        top, bottom = (1 << (width - 1)) - 1, -(1 << (width - 1))
        corners = [top, bottom, 64, -64, 63, -65, 1, -1, 0]
        for exponent in (9, 8, 0):
            records = []
            for _ in range(3):
                fields = [int(rng.choice(corners)) if rng.random() < 0.7
                          else int(rng.integers(bottom, top + 1)) for _ in range(PRB_COMPS)]
                records.append(record_bytes(method, exponent, fields))
            env.send(env.hand_packet(method, records))
    await env.drain()
    await env.finish(log=dut._log)


@cocotb.test(**watchdog(4_000))
async def test_modulation_k5_large_steps(dut):
    """k = 5 at the largest exact step, one above it and far above it, so
    that whole records saturate and are counted."""
    env = await start(dut, 4_000, seed=14)
    rng = np.random.default_rng(14)
    for step in (1057, 1058, 4000, 32767, 65535, 1):
        records = [record_bytes(METHOD_MOD, 5, [0, 31] + [int(v) for v in
                                                         rng.integers(0, 32, 22)])
                   for _ in range(4)]
        records.append(record_bytes(METHOD_MOD, 5, [15, 16] * 12))
        env.send(env.hand_packet(7, records, step), gaps=0.2)
    await env.drain()
    model = await env.finish(log=dut._log)
    saturated = model.counts()["dl_saturated"]
    figure(dut._log, "modulation_records_saturated", saturated)
    # four steps above 1057 saturate the first four records; the last record
    # (-h and h only) saturates at 65535 alone
    assert saturated == 4 * 4 + 1


# =============================================================================
# Beat positions
# =============================================================================

@cocotb.test(**watchdog(14_000))
async def test_records_at_every_byte_offset(dut):
    """Every record size starts at every byte offset of a beat, so every
    size straddles beats at every split point."""
    env = await start(dut, 14_000, seed=15)
    rng = np.random.default_rng(15)
    filler = (METHOD_MOD, 2)
    for size in RECORD_SIZES:
        header = SIZE_HEADERS[size]
        records = []
        for _ in range(32):
            records.append(random_record(rng, *header))
            if size % 2 == 0:
                records.append(random_record(rng, *filler))
        env.send(env.hand_packet(size % 16, records, 9), gaps=0.1)
    await env.drain(limit=14_000)
    await env.finish(log=dut._log)
    seen = record_offsets([a.item for a in env.pkt.accepted], None)
    missing = [(size, offset) for size in RECORD_SIZES for offset in range(32)
               if (size, offset) not in seen]
    figure(dut._log, "record_size_offset_pairs", len(seen))
    assert not missing, f"record sizes and offsets never sent: {missing[:20]}"


@cocotb.test(**watchdog(8_000))
async def test_flush_partial_beats(dut):
    """Engine packets cut by flush-partial beats inside the packet, some of
    them with no byte at all, under gaps and backpressure."""
    env = await start(dut, 8_000, seed=16)
    rng = np.random.default_rng(16)
    partial = empty = 0
    for _ in range(40):
        count = int(rng.integers(1, 8))
        k = int(rng.integers(1, 6))
        step = qam_step(rng, k)
        prbs = [engine_prb(rng, k, step) for _ in range(count)]
        data = env.engine_packet(int(rng.integers(0, 16)), prbs,
                                 int(rng.choice(ENGINE_MASKS)) | 1, k, step)
        cuts = env.random_cuts(data, 0.6)
        for index in range(len(cuts) - 1):
            if rng.random() < 0.1:
                cuts.insert(index + 1, 0)
        partial += sum(1 for c in cuts[:-1] if 0 < c < 32)
        empty += sum(1 for c in cuts[:-1] if c == 0)
        env.send(data, cuts, gaps=0.3)
    await env.drain()
    await env.finish(log=dut._log)
    figure(dut._log, "partial_beats_inside_packets", partial)
    figure(dut._log, "empty_beats_inside_packets", empty)
    assert partial > 50 and empty > 5


@cocotb.test(**watchdog(4_000))
async def test_eight_records_in_one_beat(dut):
    """k = 1 records of 4 bytes, eight to a beat, after a header sent in a
    partial beat of its own and after a header in a full beat."""
    env = await start(dut, 4_000, seed=17)
    rng = np.random.default_rng(17)
    for layout in range(6):
        records = [random_record(rng, METHOD_MOD, 1) for _ in range(24)]
        data = env.hand_packet(layout, records, int(rng.integers(1, 65536)))
        env.send(data, [6] if layout % 2 == 0 else None, gaps=0.1 * (layout // 2))
    await env.drain()
    await env.finish(log=dut._log)


# =============================================================================
# Section lengths and engine traffic
# =============================================================================

@cocotb.test(**watchdog(12_000))
async def test_one_and_273_prb_sections(dut):
    """One-PRB sections at the first and last PRB numbers, and sections of
    273 PRBs of engine traffic and of hand-made records."""
    env = await start(dut, 12_000, seed=18)
    rng = np.random.default_rng(18)
    for start_prb in (0, 272, 136, 1):
        env.send(env.engine_packet(start_prb % 16, [engine_prb(rng)], 0x7E,
                                   start_prb=start_prb), gaps=0.2)
    prbs = [engine_prb(rng, 3, 700) for _ in range(273)]
    env.send(env.engine_packet(3, prbs, 0x7F, 3, 700, start_prb=0), gaps=0.1)
    records = [random_record(rng, *VALID_HEADERS[int(rng.integers(0, len(VALID_HEADERS)))])
               for _ in range(273)]
    env.send(env.hand_packet(4, records, 77, start_prb=0))
    for _ in range(6):
        env.send(env.engine_packet(int(rng.integers(0, 16)), [engine_prb(rng)], 0x7E),
                 gaps=0.3)
    await env.drain(limit=12_000)
    await env.finish(log=dut._log)


@cocotb.test(**watchdog(10_000))
async def test_engine_traffic_classes(dut):
    """Exact constellations at every k, one LSB off, precoded Gaussian-like,
    low-level, zero and full-scale PRBs, compressed as the engine does."""
    env = await start(dut, 10_000, seed=19)
    rng = np.random.default_rng(19)
    for k in range(1, 6):
        for step in (1, qam_step(rng, k), 32767 // ((1 << k) - 1)):
            prbs = [traffic.qam_prb(rng, k, step) for _ in range(3)]
            prbs.append(traffic.qam_prb_off_by_one(rng, k, step))
            env.send(env.engine_packet(k, prbs, 0x7F, k, step), gaps=0.2)
    for mask in ENGINE_MASKS:
        prbs = [traffic.gaussian_prb(rng, float(rng.choice([300, 3000, 12000]))),
                traffic.low_level_prb(rng, int(rng.integers(1, 17))), traffic.zero_prb(),
                traffic.extreme_prb(rng)]
        env.send(env.engine_packet(int(rng.integers(0, 16)), prbs, mask,
                                   budget=int(rng.integers(0, 32))), gaps=0.2)
    await env.drain()
    model = await env.finish(log=dut._log)
    methods = {prb.method for prb in model.prbs}
    assert methods == set(range(8)), f"methods sent: {sorted(methods)}"
