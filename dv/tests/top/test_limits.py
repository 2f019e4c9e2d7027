# =============================================================================
# test_limits.py : longest section, full egress FIFO and packer limits
# =============================================================================

import cocotb
import numpy as np

from model import fhc_model, traffic
from tb import FhcEnv, ModelChecker, SectionMaker

PERIOD_NS = 2.5
PRB_LIMIT = 273
EGRESS_FIFO_BEATS = 64


def watchdog(cycles):
    return dict(timeout_time=cycles * PERIOD_NS, timeout_unit="ns")


async def start(dut, cycles, backpressure=0.0, seed=1):
    env = FhcEnv(dut, backpressure=backpressure, seed=seed, max_cycles=cycles)
    await env.start()
    return env, ModelChecker(env)


def passthrough_section(maker, rng, stream, count, start_prb=0):
    prbs = [traffic.gaussian_prb(rng, 3000) for _ in range(count)]
    return maker.make(stream, prbs, mask=0, start_prb=start_prb)


def sent_errors(final):
    return {name: count for name, count in final.errors.items() if count}


# =============================================================================
# Section length
# =============================================================================

@cocotb.test(**watchdog(20_000))
async def test_full_length_section(dut):
    """A section of 273 PRBs from PRB 0, with every level of signal, between
    two short sections of the same stream."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(7001)
    maker = SectionMaker()
    await env.set_stream(3, 1, 10)

    prbs = []
    for index in range(PRB_LIMIT):
        kind = index % 4
        if kind == 0:
            prbs.append(traffic.gaussian_prb(rng, float(rng.choice([40, 900, 7000]))))
        elif kind == 1:
            prbs.append(traffic.low_level_prb(rng, int(rng.integers(1, 17))))
        elif kind == 2:
            prbs.append(traffic.extreme_prb(rng))
        else:
            prbs.append(traffic.zero_prb())
    env.send(passthrough_section(maker, rng, 3, 2, start_prb=10))
    env.send(maker.make(3, prbs, mask=0x7E, start_prb=0))
    env.send(passthrough_section(maker, rng, 3, 2, start_prb=20))

    final = await checker.finish()
    assert not sent_errors(final), f"unexpected errors {sent_errors(final)}"
    counts = [fhc_model.parse_section_header(p.data)["prb_count"] for p in env.egress.packets]
    assert counts == [2, PRB_LIMIT, 2], f"packet PRB counts {counts}"


# =============================================================================
# Egress FIFO
# =============================================================================

@cocotb.test(**watchdog(20_000))
async def test_egress_fifo_fill(dut):
    """One-PRB passthrough sections use exactly the two beats they reserve,
    so with the egress held they fill the whole FIFO before the ingress
    stops. Nothing is lost when the egress is released."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(7002)
    maker = SectionMaker()
    count = EGRESS_FIFO_BEATS // 2 + 16

    env.egress.hold = True
    for index in range(count):
        env.send(passthrough_section(maker, rng, index % 16, 1, start_prb=index))
    await env.wait_for(lambda: len(env.iq.stalls) > 50, 5_000, "ingress held by credit")
    taken = len(env.iq.accepted)
    await env.cycles(100)
    assert len(env.iq.accepted) == taken, "ingress kept taking beats with the egress held"
    assert len(env.egress.packets) == 0, "packets sent while the egress was held"
    env.egress.hold = False

    await checker.finish()
    assert len(env.egress.packets) == count, (f"{len(env.egress.packets)} packets, "
                                              f"expected {count}")
    dut._log.info(f"{taken // 2} one-PRB sections taken before the ingress was held")


# =============================================================================
# Ingress framing
# =============================================================================

@cocotb.test(**watchdog(20_000))
async def test_orphan_one_beat_section(dut):
    """A lost descriptor whose section is a single marked beat with TLAST:
    only that beat is discarded."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(7003)
    maker = SectionMaker()

    env.send(passthrough_section(maker, rng, 12, 3, start_prb=0))
    lost = passthrough_section(maker, rng, 13, 1, start_prb=1)
    lost.beats = lost.beats[:1]
    lost.beats[0].tlast = 1
    env.iq.extend(lost.beats)
    env.send(passthrough_section(maker, rng, 14, 3, start_prb=2))
    env.send(passthrough_section(maker, rng, 15, 2, start_prb=3))

    final = await checker.finish()
    assert sent_errors(final) == {"orphan_sec": 1}, f"errors {sent_errors(final)}"
    streams = [fhc_model.parse_section_header(p.data)["stream"] for p in env.egress.packets]
    assert streams == [12, 14, 15], f"packets of streams {streams}"


# =============================================================================
# Packer
# =============================================================================

@cocotb.test(**watchdog(20_000))
async def test_flush_disabled_long_pause(dut):
    """With the flush disabled a header waits in the packer through a source
    pause longer than the age counter can count; the bytes are unchanged and
    no partial beat is sent before TLAST."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(7004)
    maker = SectionMaker()
    await env.set_flush_timeout(0)

    prbs = [traffic.qam_prb(rng, 1, 1000) for _ in range(12)]
    section = maker.make(0, prbs, mask=0x01, qam_bits=1, step=1000)
    section.beats[2].gap = 300
    section.beats[10].gap = 40
    env.send(section)
    env.send(maker.make(1, [traffic.qam_prb(rng, 1, 1000) for _ in range(3)],
                        mask=0x01, qam_bits=1, step=1000))

    await checker.finish()
    methods = {prb[0] for _, records in map(fhc_model.decode_packet,
                                             (p.data for p in env.egress.packets))
               for prb in records}
    assert methods == {fhc_model.METHOD_MODCOMP}, f"methods {methods}"
