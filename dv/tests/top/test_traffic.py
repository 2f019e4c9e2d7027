# =============================================================================
# test_traffic.py : full-load, backpressure and corner-case traffic
# =============================================================================

import cocotb
import numpy as np

from model import fhc_model, traffic
from tb import FhcEnv, ModelChecker, SectionMaker
from tb import apb

PERIOD_NS = 2.5
LATENCY_LIMIT = 48

MASKS = (0x7E, 0x7F, 0x02, 0x04, 0x08, 0x10, 0x20, 0x40, 0x0A, 0x14, 0x60, 0x00)


def watchdog(cycles):
    return dict(timeout_time=cycles * PERIOD_NS, timeout_unit="ns")


async def start(dut, cycles, backpressure=0.0, seed=1):
    env = FhcEnv(dut, backpressure=backpressure, seed=seed, max_cycles=cycles)
    await env.start()
    return env, ModelChecker(env)


def mixed_prb(rng):
    kind = rng.integers(0, 10)
    if kind < 6:
        return traffic.gaussian_prb(rng, float(rng.choice([30, 300, 2000, 6000, 12000])))
    if kind < 8:
        return traffic.low_level_prb(rng, int(rng.integers(1, 17)))
    if kind < 9:
        return traffic.extreme_prb(rng)
    return traffic.zero_prb()


def mixed_sections(rng, maker, prb_total, max_prbs=12):
    sections = []
    left = prb_total
    while left > 0:
        count = min(left, int(rng.integers(1, max_prbs + 1)))
        stream = int(rng.integers(0, 16))
        mask = int(rng.choice(MASKS))
        prbs = [mixed_prb(rng) for _ in range(count)]
        step = qam = 0
        if mask & 1:
            qam, step = 2, 1000
        start = int(rng.integers(0, 273 - count + 1))
        sections.append(maker.make(stream, prbs, mask=mask, qam_bits=qam, step=step,
                                   start_prb=start))
        left -= count
    return sections


# =============================================================================
# Full load
# =============================================================================

@cocotb.test(**watchdog(20_000))
async def test_full_load(dut):
    """Mixed traffic over all 16 streams with the egress always ready."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(101)
    for stream in range(16):
        await env.set_stream(stream, 1, int(rng.integers(0, 32)))
    sections = mixed_sections(rng, SectionMaker(), 320)
    env.send_all(sections)

    await checker.finish()

    stalls = checker.bad_stalls()
    assert not stalls, (f"ingress TREADY low with data and descriptors ready and egress "
                        f"ready, cycles {stalls[:10]} ({len(stalls)} in all)")
    rate = checker.beat_rate()
    assert rate >= 0.999, f"steady-state ingress rate {rate:.3f} beats per cycle, expected 1"
    latencies = checker.latencies()
    worst = max(latencies, key=lambda item: item[2])
    dut._log.info(f"{len(latencies)} PRBs, rate {rate:.3f} beats per cycle, worst latency "
                  f"{worst[2]} cycles (section {worst[0]} PRB {worst[1]})")
    assert worst[2] <= LATENCY_LIMIT, (f"section {sections[worst[0]].describe()} PRB "
                                       f"{worst[1]}: header after {worst[2]} cycles, "
                                       f"limit {LATENCY_LIMIT}")

    status = await env.apb.read_data(apb.STATUS)
    assert status & 1, f"STATUS {status:#x}: IDLE clear after all traffic drained"


@cocotb.test(**watchdog(40_000))
async def test_backpressure(dut):
    """The same mix with the egress TREADY low in 25% of cycles."""
    env, checker = await start(dut, 40_000, backpressure=0.25, seed=7)
    rng = np.random.default_rng(202)
    maker = SectionMaker()
    sections = mixed_sections(rng, maker, 150)

    # Passthrough sections make more egress beats than a 75% ready can take
    for index in range(20):
        prbs = [traffic.gaussian_prb(rng, 5000) for _ in range(6)]
        sections.insert(3 * index, maker.make(index % 16, prbs, mask=0))
    env.send_all(sections)

    # A long hold as well, so that the egress FIFO fills and the ingress stops
    await env.cycles(300)
    env.egress.hold = True
    await env.cycles(150)
    env.egress.hold = False

    await checker.finish(drain_limit=30_000)
    held = len(env.iq.stalls)
    dut._log.info(f"egress ready low {env.egress.ready_low} cycles, ingress held "
                  f"{held} cycles")
    assert held > 20, "the egress backpressure never reached the ingress"


# =============================================================================
# Corner cases
# =============================================================================

@cocotb.test(**watchdog(20_000))
async def test_extreme_values(dut):
    """All-zero PRBs, full-scale components and rounding carries, under
    backpressure, and a section ending on beat A."""
    env, checker = await start(dut, 20_000, backpressure=0.25, seed=11)
    rng = np.random.default_rng(303)
    maker = SectionMaker()

    env.send(maker.make(0, [traffic.zero_prb()] * 3, mask=0x7E))
    env.send(maker.make(1, [traffic.zero_prb()] * 2, mask=0x7F, qam_bits=3, step=100))
    top = [32767 if i % 2 else -32768 for i in range(24)]
    env.send(maker.make(2, [top, [-32768] * 24, [32767] * 24], mask=0x7E))
    for mask in (0x02, 0x04, 0x08, 0x10, 0x20, 0x40, 0x7E):
        env.send(maker.make(3, [traffic.extreme_prb(rng) for _ in range(4)], mask=mask))

    # TLAST on beat A of the third PRB: the rest is zero filled
    short = maker.make(4, [traffic.gaussian_prb(rng, 3000) for _ in range(3)], mask=0x7E)
    short.beats = short.beats[:5]
    short.beats[-1].tlast = 1
    env.send(short)
    env.send(maker.make(5, [traffic.gaussian_prb(rng, 3000) for _ in range(3)], mask=0x7E))

    final = await checker.finish()
    assert final.errors["short"] == 1


@cocotb.test(**watchdog(20_000))
async def test_packer_alternation(dut):
    """55-byte passthrough records alternating with 4-byte and 25-byte
    records, within sections and as one-PRB sections."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(404)
    maker = SectionMaker()

    for index in range(40):
        if index % 2:
            env.send(maker.make(index % 16, [traffic.gaussian_prb(rng, 8000)], mask=0))
        else:
            env.send(maker.make(index % 16, [traffic.qam_prb(rng, 1, 700)], mask=0x01,
                                qam_bits=1, step=700))

    # mask {mod, BFP8}: QPSK PRBs give 4 bytes, noisy PRBs fall back to 49
    prbs = []
    for index in range(40):
        prbs.append(traffic.qam_prb(rng, 1, 700) if index % 2
                    else traffic.gaussian_prb(rng, 9000))
    env.send(maker.make(6, prbs, mask=0x03, qam_bits=1, step=700))
    prbs = [traffic.low_level_prb(rng, 8) if index % 2 else traffic.gaussian_prb(rng, 9000)
            for index in range(30)]
    env.send(maker.make(7, prbs, mask=0x02))

    await env.set_stream(7, 1, 31)
    final = await checker.finish()
    methods = {prb.method for packet in final.packets for prb in packet.prbs}
    assert {fhc_model.METHOD_PASS, fhc_model.METHOD_MODCOMP} <= methods


@cocotb.test(**watchdog(20_000))
async def test_candidate_masks(dut):
    """One-candidate masks that force each candidate, and budgets 0 and 31."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(505)
    maker = SectionMaker()
    await env.set_stream(1, 1, 0)
    await env.set_stream(2, 1, 31)
    await env.set_stream(3, 1, 8)

    for stream in (1, 2, 3):
        for bit in range(7):
            mask = 1 << bit
            prbs = [traffic.gaussian_prb(rng, float(level)) for level in (50, 700, 4000)]
            prbs += [traffic.low_level_prb(rng, 8), traffic.low_level_prb(rng, 9)]
            qam = step = 0
            if bit == 0:
                qam, step = 3, 900
                prbs += [traffic.qam_prb(rng, 3, 900)] * 2
            env.send(maker.make(stream, prbs, mask=mask, qam_bits=qam, step=step))

    final = await checker.finish()
    chosen = {prb.cand for packet in final.packets for prb in packet.prbs}
    missing = set(range(8)) - chosen
    assert not missing, f"candidates never chosen: {sorted(missing)}"
    categories = {prb.category for packet in final.packets for prb in packet.prbs}
    assert fhc_model.CAT_FALLBACK in categories


@cocotb.test(**watchdog(20_000))
async def test_mulaw_shifts(dut):
    """Low-level PRBs with peaks of every bit length, so every mu-law shift
    from 15 down to 0 is used."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(606)
    maker = SectionMaker()
    await env.set_stream(4, 1, 4)
    await env.set_stream(5, 1, 20)
    for stream, mask in ((4, 0x04), (5, 0x10), (4, 0x14)):
        prbs = [traffic.low_level_prb(rng, bits) for bits in range(0, 17)]
        env.send(maker.make(stream, prbs, mask=mask))
    final = await checker.finish()
    shifts = {prb.param for packet in final.packets for prb in packet.prbs
              if prb.method in (fhc_model.METHOD_MULAW8, fhc_model.METHOD_MULAW10)}
    dut._log.info(f"mu-law shifts sent: {sorted(shifts)}")
