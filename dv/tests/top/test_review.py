# =============================================================================
# test_review.py : corner cases of framing, limits and credit
# =============================================================================

import cocotb
import numpy as np

from model import fhc_model, traffic
from tb import FhcEnv, ModelChecker, SectionMaker

PERIOD_NS = 2.5
LATENCY_LIMIT = 48
SEQ_MODULO = 1024


def watchdog(cycles):
    return dict(timeout_time=cycles * PERIOD_NS, timeout_unit="ns")


async def start(dut, cycles, backpressure=0.0, seed=1):
    env = FhcEnv(dut, backpressure=backpressure, seed=seed, max_cycles=cycles)
    await env.start()
    return env, ModelChecker(env)


def plain(maker, rng, stream, count, start_prb=0, **kwargs):
    prbs = [traffic.gaussian_prb(rng, 2500) for _ in range(count)]
    return maker.make(stream, prbs, mask=0x7E, start_prb=start_prb, **kwargs)


def sent_errors(final):
    return {name: count for name, count in final.errors.items() if count}


def headers(env, epoch=None):
    return [fhc_model.parse_section_header(p.data) for p in env.egress.packets
            if epoch is None or p.epoch == epoch]


# =============================================================================
# Descriptor fields
# =============================================================================

@cocotb.test(**watchdog(40_000))
async def test_sequence_wrap(dut):
    """1026 one-PRB sections of one stream: the sequence number wraps from
    1023 to 0, and an invalid section in between takes no number."""
    env, checker = await start(dut, 40_000)
    rng = np.random.default_rng(9001)
    maker = SectionMaker()

    for index in range(SEQ_MODULO + 2):
        env.send(maker.make(5, [traffic.gaussian_prb(rng, 500)], mask=0,
                            start_prb=index % 200))
        if index == 700:
            env.send(plain(maker, rng, 5, 1, start_prb=273))

    final = await checker.finish(streams=[5])
    assert sent_errors(final) == {"invalid": 1}, f"errors {sent_errors(final)}"
    seqs = [h["seq"] for h in headers(env)]
    want = [index % SEQ_MODULO for index in range(SEQ_MODULO + 2)]
    assert seqs == want, f"sequence numbers around the wrap: {seqs[1020:]}"


@cocotb.test(**watchdog(20_000))
async def test_prb_range_and_qam_edges(dut):
    """start_prb + prb_count at exactly 273 and 274, 9-bit fields at their
    maximum, and qam_bits 0, 6 and 7 with mask bit 0 clear (valid) and set
    (invalid)."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(9002)
    maker = SectionMaker()

    env.send(plain(maker, rng, 1, 1, start_prb=272))
    env.send(plain(maker, rng, 1, 2, start_prb=272))
    env.send(plain(maker, rng, 1, 3, start_prb=271))
    env.send(plain(maker, rng, 1, 1, start_prb=273))
    env.send(plain(maker, rng, 1, 2, start_prb=511, prb_count=511))
    env.send(plain(maker, rng, 1, 2, start_prb=0))
    for qam in (0, 6, 7):
        prbs = [traffic.qam_prb(rng, 2, 300) for _ in range(2)]
        env.send(maker.make(2, prbs, mask=0x7E, qam_bits=qam, step=300, start_prb=qam))
        env.send(maker.make(2, prbs, mask=0x7F, qam_bits=qam, step=300, start_prb=qam))
    prbs = [traffic.qam_prb(rng, 2, 300) for _ in range(2)]
    env.send(maker.make(2, prbs, mask=0x7E, qam_bits=2, step=0, start_prb=30))

    final = await checker.finish(streams=[1, 2])
    assert sent_errors(final) == {"invalid": 7}, f"errors {sent_errors(final)}"
    assert len(env.egress.packets) == 6, f"{len(env.egress.packets)} packets"


# =============================================================================
# Descriptor queue
# =============================================================================

# Descriptors the port takes ahead of their samples: fewer than half the tag
# space, so a reset that discards them all keeps the tag rule recovering
DESC_AHEAD = fhc_model.TAG_MODULO // 2 - 1


@cocotb.test(**watchdog(20_000))
async def test_descriptors_ahead(dut):
    """Ten descriptors offered before any sample: the queue and the descriptor
    skid buffer take seven and TREADY stays low. Count-0 descriptors sit
    between them, so a count-0 head is dropped while a marked beat waits for
    it."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(9003)
    maker = SectionMaker()

    sections = [plain(maker, rng, index % 16, 1 + index % 3, start_prb=10 * index)
                for index in range(10)]
    for section in sections:
        env.desc.push(section.desc_item())
    await env.wait_for(lambda: len(env.desc.accepted) >= DESC_AHEAD, 500, "descriptors ahead")
    await env.cycles(20)
    assert len(env.desc.accepted) == DESC_AHEAD, (
        f"{len(env.desc.accepted)} descriptors taken, expected {DESC_AHEAD}")
    assert int(dut.s_axis_desc_tready.value) == 0, "descriptor TREADY high with the port full"

    zeros = [maker.make(3, [], prb_count=0, tag=(maker.tag + 9) % 16) for _ in range(3)]
    for section in sections:
        env.iq.extend(section.beats)
    for zero in zeros:
        env.desc.push(zero.desc_item())
    more = [plain(maker, rng, 7, 2, start_prb=200 + index) for index in range(4)]
    env.send_all(more)

    final = await checker.finish()
    assert sent_errors(final) == {"invalid": 3}, f"errors {sent_errors(final)}"
    assert len(env.egress.packets) == 14, f"{len(env.egress.packets)} packets"


# =============================================================================
# Reset while a section has no more input
# =============================================================================

async def reset_then_traffic(env, maker, rng):
    await env.reset()
    after = [plain(maker, rng, 9, 3, start_prb=40 + index) for index in range(4)]
    env.send_all(after)
    return after


@cocotb.test(**watchdog(20_000))
async def test_reset_during_zero_fill(dut):
    """TLAST on the first beat of a 200-PRB section starts a long zero fill;
    a reset in the middle of it stops the fill, and the sections sent after
    the release are delivered whole."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(9004)
    maker = SectionMaker()

    short = plain(maker, rng, 4, 200, start_prb=0)
    short.beats = short.beats[:1]
    short.beats[0].tlast = 1
    env.send(short)
    await env.wait_for(lambda: len(env.iq.accepted) >= 1, 500, "marked beat")
    await env.cycles(150)
    after = await reset_then_traffic(env, maker, rng)

    await checker.finish()
    got = headers(env, epoch=1)
    assert [h["start_prb"] for h in got] == [s.start_prb for s in after], (
        f"packets after the reset {got}")


@cocotb.test(**watchdog(20_000))
async def test_reset_during_discard(dut):
    """A reset while a long section of a disabled stream is being discarded;
    after the release the ingress counts unmarked beats and then pairs the
    new sections."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(9005)
    maker = SectionMaker()

    await env.set_stream(6, 0, 12)
    env.send(plain(maker, rng, 6, 100, start_prb=0))
    await env.wait_for(lambda: len(env.iq.accepted) > 60, 2_000, "discard under way")
    after = await reset_then_traffic(env, maker, rng)

    final = await checker.finish()
    got = headers(env, epoch=1)
    assert [h["start_prb"] for h in got] == [s.start_prb for s in after], (
        f"packets after the reset {got}")
    assert sent_errors(final) == {}, f"errors after the reset {sent_errors(final)}"


# =============================================================================
# Global enable at a section boundary
# =============================================================================

@cocotb.test(**watchdog(30_000))
async def test_enable_cleared_near_boundary(dut):
    """CTRL.ENABLE cleared in each of the cycles around the end of a section
    while the next marked beat is already offered: the next section waits and
    is delivered once the enable is set again."""
    env, checker = await start(dut, 30_000)
    rng = np.random.default_rng(9006)
    maker = SectionMaker()

    for lead in range(6):
        first = plain(maker, rng, 8, 3, start_prb=lead)
        second = plain(maker, rng, 8, 2, start_prb=100 + lead)
        env.send(first)
        env.send(second)
        await env.wait_for(
            lambda: sum(1 for a in env.iq.accepted if a.item.meta
                        and a.item.meta[0] == first.uid) >= len(first.beats) - lead,
            2_000, "section end")
        await env.set_global_enable(0)
        await env.cycles(30)
        await env.set_global_enable(1)
        await env.drain()

    final = await checker.finish()
    assert sent_errors(final) == {}, f"errors {sent_errors(final)}"
    assert len(env.egress.packets) == 12, f"{len(env.egress.packets)} packets"


# =============================================================================
# Flush against a full egress FIFO
# =============================================================================

def qpsk(maker, rng, stream, count, start_prb=0):
    prbs = [traffic.qam_prb(rng, 1, 700) for _ in range(count)]
    return maker.make(stream, prbs, mask=0x01, qam_bits=1, step=700, start_prb=start_prb)


@cocotb.test(**watchdog(20_000))
async def test_flush_with_fifo_full(dut):
    """Flush timeout 1 with 4-byte records, one PRB every four cycles, and the
    egress held until the ingress stops: every flush beat must still find an
    entry in the FIFO, and the bytes are unchanged."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(9007)
    maker = SectionMaker()
    await env.set_flush_timeout(1)

    env.egress.hold = True
    for index in range(12):
        section = qpsk(maker, rng, index % 4, 30, start_prb=index)
        for number, beat in enumerate(section.beats):
            if number % 2 == 0:
                beat.gap = 2
        env.send(section)
    await env.wait_for(lambda: len(env.iq.stalls) > 200, 8_000, "ingress held by credit")
    await env.cycles(50)
    env.egress.hold = False

    await checker.finish()
    assert len(env.egress.packets) == 12, f"{len(env.egress.packets)} packets"


# =============================================================================
# Latency with the flush at its reset value
# =============================================================================

@cocotb.test(**watchdog(20_000))
async def test_latency_each_record_flushed(dut):
    """PRBs 24 cycles apart, so every header that does not fill a beat waits
    for the flush, with record sizes of 4, 25, 31 and 49 bytes."""
    env, checker = await start(dut, 20_000)
    rng = np.random.default_rng(9008)
    maker = SectionMaker()

    kinds = [(0x01, 1), (0x02, 0), (0x10, 0), (0x00, 0)]
    for index, (mask, qam) in enumerate(kinds * 2):
        if mask == 0x01:
            prbs = [traffic.qam_prb(rng, 1, 900) for _ in range(9)]
        else:
            prbs = [traffic.gaussian_prb(rng, 40) for _ in range(9)]
        section = maker.make(index % 16, prbs, mask=mask, qam_bits=qam, step=900,
                             start_prb=index)
        for number, beat in enumerate(section.beats):
            if number % 2 == 0:
                beat.gap = 22
        env.send(section)

    await checker.finish()
    latencies = checker.latencies()
    worst = max(latency for _, _, latency in latencies)
    dut._log.info(f"{len(latencies)} PRBs, worst header latency {worst} cycles")
    late = [item for item in latencies if item[2] > LATENCY_LIMIT]
    assert not late, f"headers over {LATENCY_LIMIT} cycles: {late[:5]}"


# =============================================================================
# Budget written as a section starts
# =============================================================================

@cocotb.test(**watchdog(30_000))
async def test_budget_write_at_section_start(dut):
    """STREAM_CFG.BUDGET toggled between 0 and 31 in each of the cycles around
    the acceptance of a marked beat. A write done before that cycle applies to
    the section, one done two or more cycles after it does not, and in the
    cycle itself and the next either outcome is allowed. Every PRB of a
    section must use one budget."""
    env, checker = await start(dut, 30_000)
    rng = np.random.default_rng(9009)
    maker = SectionMaker()
    cases = []

    budget = 31
    await env.set_stream(10, 1, budget)
    seq = 0
    for gap in range(8):
        prbs = [traffic.gaussian_prb(rng, 3000) for _ in range(3)]
        section = maker.make(10, prbs, mask=0x02, start_prb=gap, gap=gap)
        env.desc.push(section.desc_item())
        await env.cycles(12)
        env.iq.extend(section.beats)
        old_budget = budget
        budget = 31 - budget
        result = await env.set_stream(10, 1, budget)
        await env.drain()
        marked = next(a.cycle for a in env.iq.accepted if a.item is section.beats[0])

        allowed = []
        if result.cycle <= marked + 1:
            allowed.append(budget)
        if result.cycle >= marked:
            allowed.append(old_budget)
        desc = fhc_model.Descriptor.unpack(section.desc)
        expected = {b: fhc_model.build_packet(desc, seq, b, section.prbs).data
                    for b in allowed}
        observed = env.egress.packets[-1].data
        dut._log.info(f"gap {gap}: marked beat taken at {marked}, budget {budget} "
                      f"written at {result.cycle}, allowed budgets {allowed}")
        if observed not in expected.values():
            cases.append(f"gap {gap}: write done at {result.cycle}, marked beat at "
                         f"{marked}: packet matches none of budgets {allowed}")
        seq += 1

    # The model reads the budget at one fixed point, so the packets are
    # compared here against both allowed budgets instead of by replay.
    cases += env.violations
    assert not cases, "; ".join(cases)
