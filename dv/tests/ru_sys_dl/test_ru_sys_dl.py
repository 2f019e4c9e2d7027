# =============================================================================
# test_ru_sys_dl.py : engine and RU block, every sample against the engine
# =============================================================================

import cocotb
import numpy as np

from model import traffic
from model.ru_dl_model import DlPrb, compare_beats
from tb import apb
from tb.apb import ApbMaster
from tb.axis import DescSource, IqSource
from tb.checker import ModelChecker
from tb.ru_dl_env import PacketMonitor, RuDlEnv, figure, watchdog
from tb.sections import SectionMaker

MASKS = (0x7F, 0x7E, 0x02, 0x04, 0x08, 0x10, 0x20, 0x40, 0x0A, 0x14, 0x60, 0x00)


# =============================================================================
# Environment
# =============================================================================

class SysEnv(RuDlEnv):
    """The RU environment with the engine's sample, descriptor and APB
    masters in front, and a monitor on the packets between the blocks."""

    def __init__(self, dut, seed, max_cycles, backpressure):
        super().__init__(dut, seed=seed, max_cycles=max_cycles, backpressure=backpressure,
                         drive_packets=False, apb_prefix="ru_apb")
        self.iq = IqSource(self, dut)
        self.desc = DescSource(self, dut)
        self.fhc_apb = ApbMaster(self, dut)
        self.monitor = PacketMonitor(self, dut, "pkt")
        self.config_log = []
        self.agents = [self.iq, self.desc] + self.agents + [self.fhc_apb, self.monitor]
        self.handles.update({"pkt_valid": dut.pkt_tvalid, "pkt_ready": dut.pkt_tready})
        self.reset_low = ["s_axis_iq_tready", "s_axis_desc_tready", "pkt_tvalid",
                          "pkt_tready", "m_axis_dl_tvalid"]
        self.ready_after_reset = ["s_axis_iq_tready", "s_axis_desc_tready", "pkt_tready"]

    def send_section(self, section):
        self.desc.push(section.desc_item())
        self.iq.extend(section.beats)

    async def set_stream(self, stream, enable, budget):
        result = await self.fhc_apb.write(apb.stream_cfg(stream),
                                          (int(enable) & 1) | ((budget & 0x1F) << 8))
        self.config_log.append((result.cycle, self.epoch, "stream",
                                (stream, bool(enable), budget)))

    async def drain(self, quiet=64, limit=30_000):
        await self.wait_for(lambda: self.iq.empty and self.desc.empty, limit,
                            "end of sample traffic")
        start = self.cycle
        await self.wait_for(
            lambda: (not self.out.waiting and self.cycle - max(
                self.out.last_activity, start,
                self.monitor.accepted[-1].cycle if self.monitor.accepted else 0) >= quiet),
            limit, "quiet output")


def class_prb(rng, kind, k, step):
    if kind == "qam":
        return traffic.qam_prb(rng, k, step)
    if kind == "qam_off":
        return traffic.qam_prb_off_by_one(rng, k, step)
    if kind == "gauss":
        return traffic.gaussian_prb(rng, float(rng.choice([30, 300, 2000, 6000, 12000])))
    if kind == "low":
        return traffic.low_level_prb(rng, int(rng.integers(1, 17)))
    if kind == "zero":
        return traffic.zero_prb()
    return traffic.extreme_prb(rng)


def engine_expected(packets):
    """The RU output PRBs that the engine's inline results give, packet by
    packet."""
    prbs = []
    for number, packet in enumerate(packets):
        for index, result in enumerate(packet.prbs):
            prbs.append(DlPrb(comps=list(result.recon), stream=packet.stream,
                              prb=packet.start_prb + index, seq=packet.seq, fill=False,
                              first=index == 0, last=index == packet.prb_count - 1,
                              ready_cycle=0, section=number, packet=number,
                              method=result.method, param=result.param))
    return prbs


async def run(dut, seed, sections, gaps, cycles):
    env = SysEnv(dut, seed, cycles, backpressure=0.5)
    await env.start()
    rng = np.random.default_rng(seed)
    for stream in range(16):
        await env.set_stream(stream, 1, int(rng.integers(0, 32)))
    maker = SectionMaker()
    kinds = ("qam", "qam_off", "gauss", "low", "zero", "extreme")
    for number in range(sections):
        k = number % 5 + 1
        step = int(rng.choice([1, 3, 32767 // ((1 << k) - 1), int(rng.integers(1, 32767
                                                                               >> k))]))
        kind = kinds[number % len(kinds)]
        count = int(rng.choice([1, 2, 4, 8, 16]))
        prbs = [class_prb(rng, kind if rng.random() < 0.7 else str(rng.choice(kinds)), k,
                          step) for _ in range(count)]
        mask = int(rng.choice(MASKS)) | (1 if kind.startswith("qam") else 0)
        section = maker.make(int(rng.integers(0, 16)), prbs, mask=mask, qam_bits=k,
                             step=step, start_prb=int(rng.integers(0, 273 - count + 1)))
        for beat in section.beats[1:]:
            beat.gap = int(rng.integers(1, 12)) if rng.random() < gaps else 0
        env.send_section(section)
    await env.drain()

    checker = ModelChecker(env)
    final = checker.replay()[-1]
    expected = engine_expected(final.packets)
    errors = [f"against the engine: {text}"
              for text in compare_beats(expected, env.outputs())]
    streams = {}
    for prb in expected:
        streams.setdefault(prb.stream, []).append(prb)
    beats = env.outputs()
    for stream, wanted in streams.items():
        got = [(b.tuser >> 14) & 0x3FF for b in beats[0::2] if (b.tuser >> 1) & 0xF == stream]
        if got != [prb.seq for prb in wanted]:
            errors.append(f"stream {stream}: PRBs out of order, sequence numbers {got[:8]}")
    try:
        model = await env.finish(log=dut._log)
    except AssertionError as error:
        errors.append(str(error))
        model = None
    if model is not None:
        counts = model.counts()
        if counts["dl_seq_gap"] or model.counts()["dl_fill"]:
            errors.append(f"the RU model sees gaps or fills in engine traffic: {counts}")
    partial = sum(1 for a in env.monitor.accepted
                  if not a.item.tlast and a.item.tkeep != 0xFFFF_FFFF)
    figure(dut._log, "engine_packets", len(final.packets))
    figure(dut._log, "engine_prbs_checked", len(expected))
    figure(dut._log, "flush_partial_beats_inside_packets", partial)
    methods = sorted({prb.method for prb in expected})
    dut._log.info(f"methods sent by the engine: {methods}")
    assert not errors, "\n".join(errors[:20])
    return expected, partial


@cocotb.test(**watchdog(16_000))
async def test_engine_traffic_classes(dut):
    """Every traffic class of the mission through the engine into the RU
    block, 50% random backpressure on the RU output, and every RU sample
    equal to the engine's inline result."""
    expected, _ = await run(dut, 51, 60, 0.02, 16_000)
    assert {prb.method for prb in expected} >= {0, 1, 7}


@cocotb.test(**watchdog(16_000))
async def test_engine_flush_partial_beats(dut):
    """Sample gaps long enough for the engine's flush timeout, so that the
    packets reach the RU block with partial beats inside them."""
    _, partial = await run(dut, 52, 40, 0.25, 16_000)
    assert partial > 10, f"only {partial} partial beats inside packets"
