# =============================================================================
# test_idle_reset.py : STATUS.IDLE, reset behaviour and resuming masters
# =============================================================================

import cocotb
import numpy as np

from model import traffic
from tb import SectionMaker
from tb import apb

from regs_common import (CTRL_RESET, STATUS_IDLE, compare_snapshot, fail_on,
                         reset_and_queue, reset_values, snapshot, start_env,
                         unmarked_beats)

TIMEOUT_US = 120
IDLE_LAG = 4


# =============================================================================
# Helpers
# =============================================================================

class StatusPoller:
    """Reads STATUS back to back and keeps (cycle, IDLE) of every read."""

    def __init__(self, env):
        self.env = env
        self.log = []
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            result = await self.env.apb.read(apb.STATUS)
            self.log.append((result.cycle, result.data & STATUS_IDLE))

    async def stop(self):
        self.running = False
        await self.task


async def wait_idle(env, limit):
    """Polls STATUS until IDLE reads 1; returns the cycle or None."""
    end = env.cycle + limit
    while env.cycle < end:
        result = await env.apb.read(apb.STATUS)
        if result.data & STATUS_IDLE:
            return result.cycle
    return None


def marked_accepted(env, epoch):
    return [a for a in env.iq.accepted if a.epoch == epoch and a.item.tuser & 1]


def uids_in(accepted, epoch, first_beat_only=False):
    out = []
    for a in accepted:
        meta = a.item.meta
        if a.epoch != epoch or meta is None:
            continue
        if isinstance(meta, tuple):
            if first_beat_only and meta[1:] != (0, 0):
                continue
            meta = meta[0]
        if meta not in out:
            out.append(meta)
    return out


# =============================================================================
# IDLE
# =============================================================================

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_idle_with_descriptor_queued(dut):
    """IDLE stays 0 while a descriptor waits for its samples."""
    env, checker = await start_env(dut)
    rng = np.random.default_rng(301)
    maker = SectionMaker()
    cases = []

    section = maker.make(5, [traffic.gaussian_prb(rng, 2000) for _ in range(4)], mask=0x02)
    env.desc.push(section.desc_item())
    await env.wait_for(lambda: env.desc.empty, 50, "descriptor acceptance")
    poller = StatusPoller(env)
    await env.cycles(80)
    await poller.stop()
    busy = [cycle for cycle, idle in poller.log if idle]
    if busy:
        cases.append(f"IDLE read 1 at cycles {busy[:5]} with a descriptor queued "
                     f"(accepted at cycle {env.desc.accepted[0].cycle})")

    env.iq.extend(section.beats)
    await env.drain()
    idle_at = await wait_idle(env, 40)
    if idle_at is None:
        cases.append("IDLE not 1 after the section left the egress")
    cases += checker.compare()
    fail_on(cases, "IDLE with a queued descriptor")
    env.assert_clean()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_idle_during_source_pause(dut):
    """IDLE stays 0 while a section is open and its source pauses, also after
    the flush timeout has emptied the packer, and reads 1 once the packet's
    last beat has left."""
    env, checker = await start_env(dut)
    rng = np.random.default_rng(302)
    maker = SectionMaker()
    cases = []

    variants = (
        ("QPSK", dict(mask=0x01, qam_bits=1, step=3000),
         lambda: traffic.qam_prb(rng, 1, 3000)),
        ("BFP", dict(mask=0x02), lambda: traffic.low_level_prb(rng, 8)),
    )
    for name, fields, make_prb in variants:
        section = maker.make(3, [make_prb() for _ in range(10)], **fields)
        section.beats[12].gap = 100
        count = len(env.egress.packets)
        env.send(section)
        await env.wait_for(lambda: len(env.iq.accepted) and env.iq.accepted[-1].item.meta
                           == (section.uid, 0, 0), 100, "first beat")
        poller = StatusPoller(env)
        await env.wait_for(lambda: len(env.egress.packets) > count, 600, "packet")
        last = env.egress.packets[-1].beats[-1].taken_cycle
        await env.cycles(2 * IDLE_LAG + 4)
        await poller.stop()

        resume = next(a.cycle for a in env.iq.accepted if a.item.meta == (section.uid, 6, 0))
        flushed = [b for b in env.egress.packets[-1].beats
                   if len(b.data) < 32 and b.taken_cycle < resume]
        if not flushed:
            cases.append(f"{name}: no flushed partial beat during the pause, so the case "
                         "of an empty packer was not reached")
        early = [cycle for cycle, idle in poller.log if idle and cycle < last]
        late = [idle for cycle, idle in poller.log if cycle > last + IDLE_LAG]
        if early:
            cases.append(f"{name}: IDLE read 1 at cycles {early[:5]} before the last beat "
                         f"left at cycle {last} (pause from cycle "
                         f"{resume - 100} to {resume})")
        if not late or not all(late):
            cases.append(f"{name}: IDLE reads {late} more than {IDLE_LAG} cycles after the "
                         f"last beat left")
    cases += checker.compare()
    fail_on(cases, "IDLE during a source pause")
    env.assert_clean()


# =============================================================================
# Reset
# =============================================================================

def mixed_sections(maker, rng, count, first_start=0):
    sections = []
    for number in range(count):
        stream = (2, 7, 11)[number % 3]
        prbs = [traffic.gaussian_prb(rng, 2500) for _ in range(int(rng.integers(6, 11)))]
        sections.append(maker.make(stream, prbs, mask=(0x7E, 0x04, 0x00)[number % 3],
                                   start_prb=first_start + number))
    return sections


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_software_reset_sequence(dut):
    """Clear ENABLE, wait for IDLE, reset: no accepted section is lost."""
    env, checker = await start_env(dut, backpressure=0.25, seed=31)
    rng = np.random.default_rng(303)
    maker = SectionMaker()
    cases = []

    env.send_all(mixed_sections(maker, rng, 14))
    # The descriptor port holds 7, so the last descriptors are taken only
    # once the first sections have started. A marked beat left without its
    # descriptor would keep IDLE at 0.
    await env.wait_for(lambda: len(env.iq.accepted) >= 60 and env.desc.empty, 2000,
                       "traffic with every descriptor taken")
    env.desc.paused = True
    await env.wait_for(lambda: env.desc.current is None
                       and len(marked_accepted(env, 0)) == len(env.desc.accepted),
                       2000, "every accepted descriptor paired")
    await env.set_global_enable(False)
    in_flight = len(marked_accepted(env, 0)) - len(env.egress.packets)
    if in_flight < 1:
        raise AssertionError("no section in flight when ENABLE was cleared; case not reached")
    idle_at = await wait_idle(env, 3000)
    if idle_at is None:
        raise AssertionError(f"IDLE never read 1 after ENABLE was cleared "
                             f"(sections started {len(marked_accepted(env, 0))}, "
                             f"packets out {len(env.egress.packets)})")
    await env.reset()
    env.desc.paused = False

    checker.replay()
    expected = checker.epochs[0].packets
    observed = [p for p in env.egress.packets if p.epoch == 0]
    if len(observed) != len(expected) or env.egress.cut_packets:
        cases.append(f"{len(expected)} sections accepted before the reset, {len(observed)} "
                     f"packets delivered, {len(env.egress.cut_packets)} cut by the reset")

    env.send_all(mixed_sections(maker, rng, 4, 50))
    await env.drain()
    checker.epochs = []
    cases += checker.compare()
    fail_on(cases, "reset after the IDLE sequence")
    env.assert_clean()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic under backpressure: registers and sequence
    numbers return to their reset values, nothing from before appears after
    it and every later section is whole and in order."""
    env, checker = await start_env(dut, backpressure=0.25, seed=32)
    rng = np.random.default_rng(304)
    maker = SectionMaker()

    await env.apb.write(apb.IRQ_ENABLE, 0x7F00)
    await env.apb.write(apb.CTRL, 0x0C01)
    await env.set_stream(7, True, 20)
    await env.set_stream(11, False, 3)
    env.iq.extend(unmarked_beats(rng, 1))
    env.send_all(mixed_sections(maker, rng, 16))
    await env.wait_for(lambda: len(env.iq.accepted) >= 90 and len(env.egress.packets) >= 2,
                       3000, "traffic")
    await env.reset()

    results = await snapshot(env, list(reset_values()))
    cases = compare_snapshot(results, reset_values())
    if env.dut.irq.value != 0:
        cases.append("irq high after reset")
    if not env.egress.cut_packets:
        cases.append("no packet was in flight at the reset, the case is not reached")

    env.send_all(mixed_sections(maker, rng, 9, 100))
    await env.drain()
    final = checker.final
    seqs = {}
    for packet in final.packets:
        seqs.setdefault(packet.stream, []).append(packet.seq)
    if any(values != list(range(len(values))) for values in seqs.values()) or len(seqs) != 3:
        raise AssertionError(f"model sequence numbers after reset {seqs}")
    cases += checker.compare()
    cases += await checker.compare_registers()
    fail_on(cases, "reset in mid-traffic")
    env.assert_clean()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_first_cycle_after_reset(dut):
    """Both TREADY are high at the first edge after reset, and a descriptor,
    a beat and an APB read offered in the first cycle are taken."""
    env, checker = await start_env(dut)
    rng = np.random.default_rng(305)
    maker = SectionMaker()
    reads = []

    async def read_id():
        reads.append(await env.apb.read(apb.ID))

    def queue():
        env.send(maker.make(9, [traffic.qam_prb(rng, 2, 900) for _ in range(3)],
                            mask=0x01, qam_bits=2, step=900))
        cocotb.start_soon(read_id())

    await env.apb.write(apb.CTRL, CTRL_RESET & ~1)
    release = await reset_and_queue(env, queue)
    await env.drain()
    cases = []
    first_desc = env.desc.accepted[0].cycle if env.desc.accepted else None
    first_beat = env.iq.accepted[0].cycle if env.iq.accepted else None
    if first_desc != release + 1 or first_beat != release + 1:
        cases.append(f"first edge after release {release}: descriptor taken at {first_desc}, "
                     f"first beat at {first_beat}, both expected at {release + 1}")
    if not reads or reads[0].cycle != release + 2 or reads[0].data != apb.ID_VALUE:
        cases.append(f"ID read offered in the first cycle: {reads}")
    cases += checker.compare()
    fail_on(cases, "first cycle after reset")
    env.assert_clean()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_resume_after_reset(dut):
    """Masters resume after a reset with the rest of the old section and the
    later sections: the tail is discarded as unmarked beats and only the
    sections whose descriptors were lost are dropped."""
    env, checker = await start_env(dut, seed=33)
    rng = np.random.default_rng(306)
    maker = SectionMaker()
    cases = []

    # Few enough sections are sent ahead that the descriptors lost with the
    # reset stay fewer than eight, inside the tag window.
    for point, ahead in ((13, 6), (37, 8)):
        sections = []
        for number in range(ahead + 6):
            prbs = [traffic.low_level_prb(rng, 9) for _ in range(4)]
            sections.append(maker.make(2 + number % 2, prbs, mask=0x7E,
                                       start_prb=20 * env.epoch + number))
        env.send_all(sections[:ahead])
        start = len(env.iq.accepted)
        await env.wait_for(lambda: len(env.iq.accepted) >= start + point, 2000, "reset point")
        await env.reset(resume=True)
        env.send_all(sections[ahead:])
        await env.drain()

        # expectations from the acceptance record alone
        epoch = env.epoch
        descs = uids_in(env.desc.accepted, epoch)
        marks = uids_in(env.iq.accepted, epoch, first_beat_only=True)
        tails = [a for a in env.iq.accepted if a.epoch == epoch and a.item.meta
                 and a.item.meta[0] not in marks]
        delivered = [uid for uid in marks if uid in descs]
        lost = [uid for uid in marks if uid not in descs]
        if not tails or not lost:
            raise AssertionError(f"reset at beat {point} left {len(tails)} tail beats and "
                                 f"{len(lost)} sections without descriptor; case not reached")
        by_start = {s.start_prb: s.uid for s in sections}
        observed = [by_start.get(int.from_bytes(p.data[:6], "big") >> 35 & 0x1FF)
                    for p in env.egress.packets if p.epoch == epoch]
        if observed != delivered:
            cases.append(f"reset at beat {point}: sections delivered {observed}, expected "
                         f"{delivered}")
        errors = await env.read_errors()
        want = {"unmarked": len(tails), "orphan_sec": len(lost),
                "orphan_desc": len([uid for uid in descs if uid not in marks])}
        for name, value in want.items():
            if errors[name] != value:
                cases.append(f"reset at beat {point}: ERR_{name.upper()} {errors[name]}, "
                             f"expected {value}")
        checker.epochs = []
        cases += await checker.compare_registers()

    cases += checker.compare()
    fail_on(cases, "masters resuming after reset")
    env.assert_clean()
