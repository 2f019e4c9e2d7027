# =============================================================================
# test_modcomp.py : modulation compression and header latency
# =============================================================================

import cocotb
import numpy as np

from model import fhc_model, traffic
from tb import FhcEnv, ModelChecker, SectionMaker

PERIOD_NS = 2.5
LATENCY_LIMIT = 48
RECIP_MAX = (1 << 17) - 1


def watchdog(cycles):
    return dict(timeout_time=cycles * PERIOD_NS, timeout_unit="ns")


async def start(dut, cycles, backpressure=0.0, seed=1):
    env = FhcEnv(dut, backpressure=backpressure, seed=seed, max_cycles=cycles)
    await env.start()
    return env, ModelChecker(env)


def largest_step(k):
    return 32767 // ((1 << k) - 1)


def observed_records(env):
    """(header, [(method, param, recon)]) of every packet, from the bytes."""
    return [fhc_model.decode_packet(packet.data) for packet in env.egress.packets]


# =============================================================================
# Exact constellations
# =============================================================================

@cocotb.test(**watchdog(20_000))
async def test_qam_every_k(dut):
    """Exact constellation PRBs for k 1 to 5 at step 1, a middle step and the
    largest step that fits 16 bits."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(1001)
    maker = SectionMaker()
    sent = []
    for k in range(1, 6):
        for step in (1, 37, 1024, largest_step(k)):
            prbs = [traffic.qam_prb(rng, k, step) for _ in range(3)]
            for mask in (0x01, 0x7F):
                env.send(maker.make(k, prbs, mask=mask, qam_bits=k, step=step))
                sent.append((k, step, prbs))

    await checker.finish()
    for (k, step, prbs), (header, records) in zip(sent, observed_records(env)):
        assert header["step"] == step
        for index, (method, param, recon) in enumerate(records):
            assert (method, param) == (fhc_model.METHOD_MODCOMP, k), (
                f"k {k} step {step} PRB {index}: sent as method {method} param {param}, "
                f"expected modulation with k {k}")
            assert recon == prbs[index]


@cocotb.test(**watchdog(20_000))
async def test_qam_off_by_one(dut):
    """A constellation PRB with one component one LSB off must fall to
    another candidate."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(1002)
    maker = SectionMaker()
    for k in range(1, 6):
        for step in (3, 500, largest_step(k)):
            prbs = [traffic.qam_prb_off_by_one(rng, k, step) for _ in range(2)]
            prbs.append(traffic.qam_prb(rng, k, step))
            env.send(maker.make(k + 5, prbs, mask=0x7F, qam_bits=k, step=step))

    await checker.finish()
    for header, records in observed_records(env):
        methods = [method for method, _, _ in records]
        assert fhc_model.METHOD_MODCOMP not in methods[:2], (
            f"stream {header['stream']} seq {header['seq']}: off-by-one PRB sent as "
            f"modulation (methods {methods})")
        assert methods[2] == fhc_model.METHOD_MODCOMP


@cocotb.test(**watchdog(20_000))
async def test_recip_limits(dut):
    """Reciprocals at the ends of their 17-bit format and one LSB off the
    rounded value: a wrong reciprocal may only disqualify the candidate."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(1003)
    maker = SectionMaker()
    cases = [(1, 1, 65536), (1, 1, RECIP_MAX), (1, 1, 65535), (2, 1, 0),
             (5, largest_step(5), 0), (5, largest_step(5), RECIP_MAX),
             (4, 2, 32768), (3, 3, 21845), (3, 3, 21846), (2, 1500, 44),
             (2, 1500, 43), (2, 1500, 45), (1, 32767, 2), (1, 32767, 1)]
    sent = []
    for k, step, recip in cases:
        prbs = [traffic.qam_prb(rng, k, step) for _ in range(2)]
        env.send(maker.make(11, prbs, mask=0x7F, qam_bits=k, step=step, recip=recip))
        sent.append(prbs)
    await checker.finish()
    for (k, step, recip), prbs, (header, records) in zip(cases, sent, observed_records(env)):
        for index, (method, _, recon) in enumerate(records):
            if method == fhc_model.METHOD_MODCOMP:
                assert recon == prbs[index], (f"k {k} step {step} recip {recip} PRB "
                                              f"{index}: modulation record does not "
                                              "expand to the input")


@cocotb.test(**watchdog(20_000))
async def test_two_steps_decode(dut):
    """Two 16-QAM sections of one stream with different steps, decoded from
    the egress bytes alone."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(1004)
    maker = SectionMaker()
    first = [traffic.qam_prb(rng, 2, 2048) for _ in range(4)]
    second = [traffic.qam_prb(rng, 2, 1500) for _ in range(4)]
    env.send(maker.make(9, first, mask=0x01, qam_bits=2, step=2048, start_prb=10))
    env.send(maker.make(9, second, mask=0x01, qam_bits=2, step=1500, start_prb=10))
    await checker.finish()

    decoded = observed_records(env)
    assert len(decoded) == 2, f"expected 2 packets, got {len(decoded)}"
    for seq, (prbs, step), (header, records) in zip(range(2), ((first, 2048), (second, 1500)),
                                                     decoded):
        assert (header["stream"], header["seq"], header["step"]) == (9, seq, step), header
        for index, (method, param, recon) in enumerate(records):
            assert (method, param) == (fhc_model.METHOD_MODCOMP, 2)
            assert recon == prbs[index], (f"step {step} PRB {index}: decoded {recon[:4]}..., "
                                          f"sent {prbs[index][:4]}...")


# =============================================================================
# Latency of short records
# =============================================================================

def qpsk_section(maker, rng, stream, count, gap=0, pause_at=None, pause=0):
    prbs = [traffic.qam_prb(rng, 1, 1000) for _ in range(count)]
    section = maker.make(stream, prbs, mask=0x01, qam_bits=1, step=1000)
    for index, beat in enumerate(section.beats):
        if index and index % 2 == 0:
            beat.gap = gap
        if pause_at is not None and index == 2 * pause_at:
            beat.gap = pause
    return section


async def check_latency(dut, env, checker):
    await checker.finish()
    latencies = checker.latencies()
    worst = max(latency for _, _, latency in latencies)
    late = [item for item in latencies if item[2] > LATENCY_LIMIT]
    dut._log.info(f"{len(latencies)} PRBs, worst header latency {worst} cycles")
    assert not late, (f"{len(late)} PRB headers over {LATENCY_LIMIT} cycles, first "
                      f"(section, PRB, cycles): {late[:5]}")


@cocotb.test(**watchdog(20_000))
async def test_latency_qpsk_back_to_back(dut):
    """4-byte QPSK records back to back, one PRB every two cycles."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(1005)
    maker = SectionMaker()
    for stream in range(3):
        env.send(qpsk_section(maker, rng, stream, 60))
    await check_latency(dut, env, checker)


@cocotb.test(**watchdog(20_000))
async def test_latency_qpsk_sparse(dut):
    """QPSK records at one PRB every four cycles."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(1006)
    maker = SectionMaker()
    for stream in range(2):
        env.send(qpsk_section(maker, rng, stream, 50, gap=2))
    await check_latency(dut, env, checker)


@cocotb.test(**watchdog(20_000))
async def test_latency_source_pause(dut):
    """A 30-cycle source pause in the middle of a QPSK section."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(1007)
    maker = SectionMaker()
    env.send(qpsk_section(maker, rng, 0, 40, pause_at=17, pause=30))
    env.send(qpsk_section(maker, rng, 1, 40, gap=2, pause_at=5, pause=30))
    await check_latency(dut, env, checker)
