# =============================================================================
# test_framing.py : ingress errors, tags, full-rate framing and reset
# =============================================================================

import cocotb
import numpy as np

from model import fhc_model, traffic
from tb import FhcEnv, ModelChecker, SectionMaker
from tb.axis import IqBeat

PERIOD_NS = 2.5
LATENCY_LIMIT = 48
GOOD_STREAMS = (12, 13, 14, 15)


def watchdog(cycles):
    return dict(timeout_time=cycles * PERIOD_NS, timeout_unit="ns")


async def start(dut, cycles, backpressure=0.0, seed=1):
    env = FhcEnv(dut, backpressure=backpressure, seed=seed, max_cycles=cycles)
    await env.start()
    return env, ModelChecker(env)


# =============================================================================
# Good traffic around each fault
# =============================================================================

class Good:
    """Passthrough sections of streams 12 to 15, each with its own start PRB,
    so that each can be found and checked from the egress bytes alone."""

    def __init__(self, maker, rng, first=0):
        self.maker = maker
        self.rng = rng
        self.first = first
        self.sent = []

    def make(self, count=3):
        index = self.first + len(self.sent)
        stream = GOOD_STREAMS[index % len(GOOD_STREAMS)]
        prbs = [traffic.gaussian_prb(self.rng, 3000) for _ in range(count)]
        section = self.maker.make(stream, prbs, mask=0, start_prb=index)
        self.sent.append(section)
        return section

    def check(self, env, epoch=None):
        packets = [p for p in env.egress.packets if epoch is None or p.epoch == epoch]
        found = {}
        for packet in packets:
            header, records = fhc_model.decode_packet(packet.data)
            if header["stream"] in GOOD_STREAMS:
                key = (header["stream"], header["start_prb"])
                found.setdefault(key, []).append([recon for _, _, recon in records])
        order = {}
        for section in self.sent:
            key = (section.stream, section.start_prb)
            got = found.get(key, [])
            assert len(got) == 1, (f"good section {section.describe()} arrived "
                                   f"{len(got)} times")
            assert got[0] == section.prbs, f"good section {section.describe()} corrupted"
        for packet in packets:
            header = fhc_model.parse_section_header(packet.data)
            if header["stream"] in GOOD_STREAMS:
                order.setdefault(header["stream"], []).append(header["start_prb"])
        for stream, starts in order.items():
            assert starts == sorted(starts), f"stream {stream} packets out of order: {starts}"


async def error_case(dut, inject, expected_errors, seed, backpressure=0.0):
    """Good sections, the fault, then more good sections; the counters must
    match both the model and the count the fault should produce."""
    env, checker = await start(dut, 20_000, backpressure=backpressure, seed=seed)
    rng = np.random.default_rng(seed)
    maker = SectionMaker()
    good = Good(maker, rng)
    for _ in range(3):
        env.send(good.make())
    await inject(env, maker, rng, good)
    for _ in range(4):
        env.send(good.make())

    final = await checker.finish()
    errors = {name: count for name, count in final.errors.items() if count}
    assert errors == expected_errors, (f"the fault was not the intended one: model counts "
                                       f"{errors}, intended {expected_errors}")
    good.check(env)
    return env, checker


def faulty(maker, rng, stream, count=4, **kwargs):
    prbs = [traffic.gaussian_prb(rng, 2000) for _ in range(count)]
    return maker.make(stream, prbs, mask=0x7E, start_prb=100, **kwargs)


# =============================================================================
# Section 6.1 cases
# =============================================================================

@cocotb.test(**watchdog(20_000))
async def test_count_zero(dut):
    async def inject(env, maker, rng, good):
        empty = maker.make(2, [], prb_count=0, tag=(maker.tag + 5) % 16)
        env.desc.push(empty.desc_item())
    await error_case(dut, inject, {"invalid": 1}, 2001)


@cocotb.test(**watchdog(20_000))
async def test_invalid_descriptor(dut):
    async def inject(env, maker, rng, good):
        prbs = [traffic.gaussian_prb(rng, 2000) for _ in range(4)]
        env.send(maker.make(2, prbs, mask=0x7E, start_prb=270))
        env.send(good.make())
        env.send(maker.make(2, prbs, mask=0x01, qam_bits=0, step=100))
        env.send(maker.make(2, prbs, mask=0x7F, qam_bits=6, step=100))
        env.send(maker.make(2, prbs, mask=0x01, qam_bits=2, step=0))
    await error_case(dut, inject, {"invalid": 4}, 2002)


@cocotb.test(**watchdog(20_000))
async def test_stream_disabled(dut):
    async def inject(env, maker, rng, good):
        await env.set_stream(3, 0, 12)
        env.send(faulty(maker, rng, 3))
    await error_case(dut, inject, {"disabled": 1}, 2003)


@cocotb.test(**watchdog(20_000))
async def test_tlast_early(dut):
    async def inject(env, maker, rng, good):
        for length in (5, 2, 1):
            section = faulty(maker, rng, 4)
            section.beats = section.beats[:length]
            section.beats[-1].tlast = 1
            env.send(section)
    await error_case(dut, inject, {"short": 3}, 2004)


@cocotb.test(**watchdog(20_000))
async def test_marked_beat_inside(dut):
    async def inject(env, maker, rng, good):
        section = faulty(maker, rng, 5)
        section.beats = section.beats[:3]
        env.send(section)
    await error_case(dut, inject, {"short": 1}, 2005)


@cocotb.test(**watchdog(20_000))
async def test_tlast_missing(dut):
    async def inject(env, maker, rng, good):
        longer = faulty(maker, rng, 6, count=5)
        section = faulty(maker, rng, 6, count=3)
        section.beats = section.beats + [IqBeat(b.tdata, 0, 0) for b in longer.beats[:4]]
        section.beats[5].tlast = 0
        section.beats[-1].tlast = 1
        env.send(section)
        env.send(good.make())
        section = faulty(maker, rng, 6, count=2)
        section.beats[-1].tlast = 0
        env.send(section)
    await error_case(dut, inject, {"long": 2}, 2006)


@cocotb.test(**watchdog(20_000))
async def test_unmarked_beats(dut):
    async def inject(env, maker, rng, good):
        stray = faulty(maker, rng, 7, count=2, tag=0)
        for index, beat in enumerate(stray.beats[:3]):
            env.iq.push(IqBeat(beat.tdata, beat.tuser & ~1, int(index == 2)))
    await error_case(dut, inject, {"unmarked": 3}, 2007)


@cocotb.test(**watchdog(20_000))
async def test_samples_before_descriptor(dut):
    async def inject(env, maker, rng, good):
        section = faulty(maker, rng, 8)
        env.desc.push(section.desc_item(gap=60))
        env.iq.extend(section.beats)
        await env.wait_for(lambda: any(a.item.meta == section.uid for a in env.desc.accepted),
                           2_000, "acceptance of the late descriptor")
        desc_cycle = env.desc.accepted[-1].cycle
        beats = {id(beat) for beat in section.beats}
        held = [c for c, item in env.iq.stalls if id(item) in beats and c < desc_cycle]
        taken = [a.cycle for a in env.iq.accepted if id(a.item) in beats]

        # The skid buffer may take the marked beat early; the section must
        # then be held back by TREADY rather than run ahead of its descriptor.
        assert len(held) > 30, (f"section beats held {len(held)} cycles before the "
                                f"descriptor at cycle {desc_cycle}; taken at {taken[:4]}")
    await error_case(dut, inject, {}, 2008)


# =============================================================================
# Section 6.2 tags
# =============================================================================

@cocotb.test(**watchdog(20_000))
async def test_orphan_descriptor(dut):
    async def inject(env, maker, rng, good):
        lost = faulty(maker, rng, 9)
        env.desc.push(lost.desc_item())
    await error_case(dut, inject, {"orphan_desc": 1}, 2009)


@cocotb.test(**watchdog(20_000))
async def test_orphan_section(dut):
    async def inject(env, maker, rng, good):
        lost = faulty(maker, rng, 10)
        env.iq.extend(lost.beats)
    await error_case(dut, inject, {"orphan_sec": 1}, 2010)


@cocotb.test(**watchdog(20_000))
async def test_missing_first_mark(dut):
    """D1, D2 and D3 queued, the mark of S1 lost: only S1 is lost."""
    async def inject(env, maker, rng, good):
        await env.drain()
        sections = [faulty(maker, rng, 11, count=2) for _ in range(3)]
        for section in sections:
            env.desc.push(section.desc_item())
        sections[0].beats[0].tuser &= ~1
        sections[0].beats[0].gap = 10
        for section in sections:
            env.iq.extend(section.beats)
    env, checker = await error_case(dut, inject, {"unmarked": 4, "orphan_desc": 1}, 2011)
    streams = [fhc_model.parse_section_header(p.data)["stream"] for p in env.egress.packets]
    assert streams.count(11) == 2, f"expected S2 and S3 of stream 11, got {streams}"


# =============================================================================
# Directed cases
# =============================================================================

@cocotb.test(**watchdog(20_000))
async def test_negative_peak_bfp(dut):
    """12 components at -257 and 12 at +2 with mask {BFP8, BFP9} and budget
    15 are sent as BFP 8 with exponent 1."""
    env, checker = await start(dut, 20_000)
    maker = SectionMaker()
    await env.set_stream(1, 1, 15)
    prb = [-257, 2] * 12
    env.send(maker.make(1, [prb, list(reversed(prb))], mask=0x0A))
    await checker.finish()
    header, records = fhc_model.decode_packet(env.egress.packets[0].data)
    for index, (method, param, _) in enumerate(records):
        assert (method, param) == (fhc_model.METHOD_BFP8, 1), (
            f"PRB {index}: method {method} param {param}, expected BFP 8 exponent 1")


@cocotb.test(**watchdog(20_000))
async def test_one_prb_passthrough_rate(dut):
    """One-PRB passthrough sections at full rate: the ingress never stalls
    with the egress ready."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(2012)
    maker = SectionMaker()
    for index in range(160):
        prb = traffic.gaussian_prb(rng, 6000)
        env.send(maker.make(index % 16, [prb], mask=0, start_prb=index))
    await checker.finish()
    stalls = checker.bad_stalls()
    rate = checker.beat_rate()
    latency = max(item[2] for item in checker.latencies())
    dut._log.info(f"rate {rate:.3f} beats per cycle, worst latency {latency} cycles")
    assert not stalls, f"ingress stalled at cycles {stalls[:10]} ({len(stalls)} in all)"
    assert rate >= 0.999, f"rate {rate:.3f} beats per cycle, expected 1"
    assert latency <= LATENCY_LIMIT


@cocotb.test(**watchdog(30_000))
async def test_reset_mid_section(dut):
    """Reset in mid-section under 25% backpressure; the masters resume in
    mid-section and later sections follow."""
    env, checker = await start(dut, 30_000, backpressure=0.25, seed=5)
    rng = np.random.default_rng(2013)
    maker = SectionMaker()
    before = Good(maker, rng)
    for _ in range(12):
        section = before.make(count=8)
        env.send(section, desc_gap=16)
    await env.wait_for(lambda: len(env.egress.packets) >= 3 and env.iq.current is not None
                       and not env.iq.current.tuser & 1, 5_000, "mid-section beat")
    await env.reset(resume=True)

    after = Good(maker, rng, first=len(before.sent))
    for _ in range(6):
        env.send(after.make(count=5), desc_gap=16)
    await checker.finish(drain_limit=30_000)

    epochs = [p.epoch for p in env.egress.packets]
    dut._log.info(f"{epochs.count(0)} packets before the reset, {len(env.egress.cut_packets)} "
                  f"cut, {epochs.count(1)} after")
    assert epochs.count(0), "no packet before the reset"
    after.check(env, epoch=1)
    started = {(s.stream, s.start_prb) for s in before.sent
               if any(a.item is s.beats[0] and a.epoch == 0 for a in env.iq.accepted)}
    for packet in env.egress.packets:
        header = fhc_model.parse_section_header(packet.data)
        assert packet.epoch == 0 or (header["stream"], header["start_prb"]) not in started, (
            f"section started before the reset sent after it: {header}")
