# =============================================================================
# test_random.py : constrained-random soak of the whole block
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.utils import get_sim_time

from model import fhc_model, traffic
from tb import FhcEnv, ModelChecker, SectionMaker
from tb.axis import IqBeat
from tb.checker import BEAT_EVENT, DESC_EVENT, record_offsets

PERIOD_NS = 2.5
LATENCY_LIMIT = 48
FLUSH_RESET = 8
PRB_LIMIT = 273
NUM_STREAMS = 16
DESC_LEAD = 7
MAX_CYCLES = 150_000

FAULTS = ("count0", "invalid", "disabled", "early", "beat_a", "marked_inside",
          "missing_tlast", "unmarked", "no_section", "no_desc")


def watchdog(cycles):
    return dict(timeout_time=cycles * PERIOD_NS, timeout_unit="ns")


def largest_step(k):
    return 32767 // ((1 << k) - 1)


# =============================================================================
# Model replay with acceptance cycles
# =============================================================================

class _TimedBeat(tuple):
    cycle = None


class TimedEngine(fhc_model.Engine):
    """Engine that also records, for every PRB of every packet, the cycle its
    last beat was accepted, or None for zero fill."""

    filling = False

    def push_timed(self, item, cycle):
        beat = _TimedBeat((int(item.tdata), int(item.tuser), bool(item.tlast)))
        beat.cycle = cycle
        self.beats.append(beat)
        self._run()

    def _close_short(self):
        self.filling = True
        try:
            super()._close_short()
        finally:
            self.filling = False

    def _complete_prb(self, x24):
        section = self.section
        if not hasattr(section, "cycles"):
            section.cycles = []
        section.cycles.append(None if self.filling else self.beats[0].cycle)
        super()._complete_prb(x24)

    def _finish(self, next_state):
        cycles = self.section.cycles
        super()._finish(next_state)
        self.packets[-1].cycles = cycles


def timed_packets(checker):
    """Expected packets per epoch, each with its PRB acceptance cycles."""
    engine = TimedEngine()
    epochs = []
    events = checker.events()
    for epoch in range(checker.env.epoch + 1):
        if epoch:
            engine.reset()
        for event_epoch, cycle, kind, _, item in events:
            if event_epoch != epoch:
                continue
            if kind == DESC_EVENT:
                engine.push_descriptor(item.tdata)
            elif kind == BEAT_EVENT:
                engine.push_timed(item, cycle)
            elif item[0] == "stream":
                engine.set_stream(*item[1])
            else:
                engine.set_global_enable(item[1])
        epochs.append(list(engine.packets))
    return epochs


# =============================================================================
# Stimulus
# =============================================================================

@dataclass
class Slot:
    """One place in the tag sequence: the descriptors sent for it and the
    beats of its section. Either side can be missing."""
    index: int
    descs: list = field(default_factory=list)
    beats: list = field(default_factory=list)
    uid: int = None


def random_prb(rng, k, step):
    kind = rng.random()
    if kind < 0.40:
        return traffic.gaussian_prb(rng, float(10 ** rng.uniform(0.5, 4.1)))
    if kind < 0.55:
        return traffic.low_level_prb(rng, int(rng.integers(1, 17)))
    if kind < 0.62:
        return traffic.zero_prb()
    if kind < 0.72:
        return traffic.extreme_prb(rng)
    if kind < 0.90:
        return traffic.qam_prb(rng, k, step)
    return traffic.qam_prb_off_by_one(rng, k, step)


def random_count(rng):
    kind = rng.random()
    if kind < 0.60:
        return int(rng.integers(1, 4))
    if kind < 0.85:
        return int(rng.integers(4, 17))
    if kind < 0.97:
        return int(rng.integers(17, 81))
    return int(rng.integers(81, PRB_LIMIT + 1))


def random_mask(rng):
    kind = rng.random()
    if kind < 0.15:
        return 0
    if kind < 0.40:
        return 0x7F
    return int(rng.integers(0, 128))


def random_step(rng, k):
    return int(np.exp(rng.uniform(0, np.log(largest_step(k) + 1)))) or 1


def stray_beats(rng, count):
    beats = []
    for index in range(count):
        prb = traffic.gaussian_prb(rng, 1000)
        tuser = int(rng.integers(0, 16)) << 1
        beats.append(IqBeat(traffic.prb_to_beats(prb)[0], tuser,
                            int(index == count - 1 and rng.random() < 0.5)))
    return beats


class Plan:
    """Builds the slots of one burst, injecting faults at random."""

    def __init__(self, rng, maker, fault_rate):
        self.rng = rng
        self.maker = maker
        self.fault_rate = fault_rate
        self.next_index = 0

    def _slot(self):
        slot = Slot(self.next_index)
        self.next_index += 1
        return slot

    def section(self):
        rng = self.rng
        count = random_count(rng)
        k = int(rng.integers(1, 6))
        step = random_step(rng, k)
        mask = random_mask(rng)
        stream = int(rng.integers(0, NUM_STREAMS))
        start = int(rng.integers(0, PRB_LIMIT - count + 1))
        prbs = [random_prb(rng, k, step) for _ in range(count)]
        return dict(stream=stream, prbs=prbs, mask=mask, qam_bits=k, step=step,
                    start_prb=start)

    def build(self, sections, disabled, faults=True):
        rng = self.rng
        slots = []
        lost_run = 0
        for number in range(sections):
            args = self.section()
            fault = None
            if faults and rng.random() < self.fault_rate:
                fault = FAULTS[int(rng.integers(0, len(FAULTS)))]
                if fault in ("no_section", "no_desc") and lost_run >= 3:
                    fault = None

                # A marked beat waits for a descriptor, so the last section
                # of a burst must keep its own.
                if fault in ("no_desc", "marked_inside") and number == sections - 1:
                    fault = None
            lost_run = lost_run + 1 if fault in ("no_section", "no_desc") else 0

            if fault == "invalid":
                self._make_invalid(args)
            elif fault == "disabled" and disabled:
                args["stream"] = int(rng.choice(disabled))
            section = self.maker.make(**args)
            slot = self._slot()
            slot.uid = section.uid
            beats = section.beats
            for beat in beats[1:]:
                if rng.random() < 0.05:
                    beat.gap = int(rng.integers(1, 6))
            beats[0].gap = int(rng.integers(0, 4)) if rng.random() < 0.3 else 0
            desc = section.desc_item(int(rng.integers(0, 8)) if rng.random() < 0.3 else 0)

            if fault == "count0":
                empty = self.maker.make(int(rng.integers(0, NUM_STREAMS)), [], prb_count=0,
                                        tag=int(rng.integers(0, 16)))
                slot.descs.append(empty.desc_item())
            if fault in ("early", "beat_a", "marked_inside") and len(beats) > 1:
                length = int(rng.integers(1, len(beats)))
                if fault == "beat_a":
                    length = 2 * int(rng.integers(0, len(beats) // 2)) + 1
                beats = beats[:length]
                beats[-1].tlast = int(fault != "marked_inside")
            if fault == "missing_tlast":
                beats[-1].tlast = 0
                beats = beats + stray_beats(rng, int(rng.integers(0, 4)))
            if fault != "no_desc":
                slot.descs.append(desc)
            if fault != "no_section":
                slot.beats = beats
            if fault == "unmarked":
                slot.beats = stray_beats(rng, int(rng.integers(1, 4))) + slot.beats
            slots.append(slot)
        return slots

    def _make_invalid(self, args):
        rng = self.rng
        kind = int(rng.integers(0, 4))
        if kind == 0:
            args["start_prb"] = int(rng.integers(PRB_LIMIT - len(args["prbs"]) + 1,
                                                 512))
        elif kind == 1:
            args["mask"] |= 1
            args["qam_bits"] = int(rng.choice([0, 6, 7]))
        elif kind == 2:
            args["mask"] |= 1
            args["step"] = 0
        else:
            args["mask"] |= 1
            args["qam_bits"] = int(rng.integers(1, 6))
            args["step"] = 0


# =============================================================================
# Soak environment
# =============================================================================

class Soak:
    def __init__(self, dut, seed, bursts, resets, sections=(6, 16), fault_rate=0.25):
        self.dut = dut
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.bursts = bursts
        self.sections = sections
        self.reset_bursts = set(int(b) for b in
                                self.rng.choice(np.arange(1, bursts), resets, replace=False))
        self.plan = Plan(self.rng, SectionMaker(), fault_rate)
        self.timeout = FLUSH_RESET
        self.pending = deque()
        self.slot_of_uid = {}
        self.progress = -1
        self.seen_accepted = 0
        self.clean_windows = []
        self.active = False
        self.patterns = []

    async def start(self):
        # The cycle count runs on across the tests of a module
        now = int(get_sim_time("ns") / PERIOD_NS)
        self.env = FhcEnv(self.dut, seed=self.seed, max_cycles=now + MAX_CYCLES)
        await self.env.start()
        self.checker = ModelChecker(self.env)

    # =========================================================================
    # Descriptor feed
    # =========================================================================

    def _update_progress(self):
        accepted = self.env.iq.accepted
        for entry in accepted[self.seen_accepted:]:
            meta = entry.item.meta
            if meta is not None:
                self.progress = max(self.progress, self.slot_of_uid[meta[0]])
        self.seen_accepted = len(accepted)

    async def feed(self):
        # Keeps the descriptor source at most DESC_LEAD sections ahead of the
        # sample source, the window in which lost sections stay contained.
        env = self.env
        while self.active or self.pending:
            self._update_progress()
            while self.pending:
                slot = self.pending[0]
                if not env.iq.empty and slot.index > self.progress + DESC_LEAD:
                    break
                self.pending.popleft()
                for item in slot.descs:
                    env.desc.push(item)
            await env.cycles(1)

    # =========================================================================
    # Source pauses and egress patterns
    # =========================================================================

    async def pauses(self, source):
        env, rng = self.env, self.rng
        while self.active:
            await env.cycles(int(rng.integers(20, 300)))
            if not self.active:
                break
            source.paused = True
            await env.cycles(int(rng.integers(1, 60)))
            source.paused = False

    async def egress_pattern(self, kind):
        env, rng = self.env, self.rng
        sink = env.egress
        while self.active:
            if kind == "random":
                sink.set_backpressure(float(rng.uniform(0.0, 0.5)))
                await env.cycles(int(rng.integers(50, 400)))
            elif kind == "holds":
                sink.set_backpressure(float(rng.uniform(0.0, 0.3)))
                await env.cycles(int(rng.integers(50, 300)))
                sink.hold = True
                await env.cycles(int(rng.integers(100, 400)))
                sink.hold = False
            else:
                sink.set_backpressure(0.0)
                await env.cycles(int(rng.integers(10, 80)))
                sink.hold = True
                await env.cycles(int(rng.integers(3, 60)))
                sink.hold = False
        sink.hold = False
        sink.set_backpressure(0.0)

    # =========================================================================
    # Configuration between bursts
    # =========================================================================

    async def configure(self, clean):
        env, rng = self.env, self.rng
        disabled = [int(s) for s in rng.choice(NUM_STREAMS, int(rng.integers(0, 3)),
                                               replace=False)]
        streams = rng.choice(NUM_STREAMS, int(rng.integers(4, NUM_STREAMS + 1)),
                             replace=False)
        for stream in sorted(set(int(s) for s in streams) | set(disabled)):
            await env.set_stream(stream, stream not in disabled, int(rng.integers(0, 32)))

        choice = rng.random()
        if clean or choice < 0.5:
            timeout = FLUSH_RESET
        elif choice < 0.62:
            timeout = 0
        elif choice < 0.74:
            timeout = 1
        elif choice < 0.80:
            timeout = 255
        else:
            timeout = int(rng.integers(2, 64))
        if timeout != self.timeout:
            await env.set_flush_timeout(timeout)
            self.timeout = timeout
        return disabled

    def describe(self):
        env = self.env
        iq, desc = env.iq.current, env.desc.current
        last = [a.cycle for source in (env.iq, env.desc) for a in source.accepted[-1:]]
        return (f"{len(self.pending)} slots unfed (progress {self.progress}), sample "
                f"source {'idle' if iq is None else f'on {iq.meta} tuser {iq.tuser:#x}'} "
                f"with {len(env.iq.queue)} queued, descriptor source "
                f"{'idle' if desc is None else f'on {desc.meta}'} with "
                f"{len(env.desc.queue)} queued, last acceptances {last}, flush timeout "
                f"{self.timeout}, epoch {env.epoch}, last egress activity "
                f"{env.egress.last_activity}, {len(env.egress.packets)} packets")

    def index_slots(self, slots):
        for slot in slots:
            if slot.uid is not None:
                self.slot_of_uid[slot.uid] = slot.index

    def after_reset(self):
        self.timeout = FLUSH_RESET
        self.env.egress.flush_enabled = True

    # =========================================================================
    # Bursts
    # =========================================================================

    async def burst(self, number):
        env, rng = self.env, self.rng
        # every third burst runs with the egress ready and the reset timeout
        forced = number % 3 == 0
        disabled = await self.configure(forced)
        count = int(rng.integers(self.sections[0], self.sections[1] + 1))
        slots = self.plan.build(count, disabled)
        self.index_slots(slots)
        pattern = rng.choice(["ready", "random", "holds", "bursts"], p=[0.3, 0.3, 0.2, 0.2])
        if forced:
            pattern = "ready"
        clean = pattern == "ready" and self.timeout == FLUSH_RESET
        first = env.cycle

        self.active = True
        tasks = [cocotb.start_soon(self.feed())]
        if rng.random() < 0.6:
            tasks.append(cocotb.start_soon(self.pauses(env.iq)))
        if rng.random() < 0.6:
            tasks.append(cocotb.start_soon(self.pauses(env.desc)))
        if pattern != "ready":
            tasks.append(cocotb.start_soon(self.egress_pattern(pattern)))
        for slot in slots:
            self.pending.append(slot)
            env.iq.extend(slot.beats)

        if number in self.reset_bursts:
            delay = int(rng.integers(30, 600))
            await env.wait_for(lambda: env.cycle >= first + delay and env.iq.current is not None
                               and not env.iq.current.tuser & 1, 5_000, None)
            # Lengths of one to five cycles, so that longer resets than the
            # environment's one cycle are soaked too
            await env.reset(cycles=int(rng.integers(1, 6)), resume=True)
            self.after_reset()

            # The reset may have discarded the descriptors of every section
            # still to come, and those marked beats would wait for good. A few
            # more sections give them descriptors to meet.
            extra = self.plan.build(int(rng.integers(2, 5)), disabled, faults=False)
            self.index_slots(extra)
            for slot in extra:
                self.pending.append(slot)
                env.iq.extend(slot.beats)

        await env.wait_for(lambda: not self.pending and env.sources_empty, 40_000, None)
        if self.pending or not env.sources_empty:
            raise AssertionError(f"seed {self.seed} burst {number}: ingress traffic "
                                 f"still waiting at cycle {env.cycle}, {self.describe()}")
        self.active = False
        await env.drain(limit=40_000)
        for task in tasks:
            await task
        await env.drain(limit=40_000)
        self.patterns.append(str(pattern))
        if clean:
            self.clean_windows.append((first, env.cycle))

    async def run(self):
        for number in range(self.bursts):
            await self.burst(number)
            if number + 1 in self.reset_bursts and min(self.reset_bursts) == number + 1:
                # counters compared once before the first reset as well
                self.checker.replay()
                cases = await self.checker.compare_registers()
                assert not cases, (f"seed {self.seed} burst {number}: counters before "
                                   "the first reset:\n" + "\n".join(cases[:12]))
        final = await self.checker.finish(drain_limit=40_000)
        return final

    # =========================================================================
    # Header latency
    # =========================================================================

    def latency_cases(self):
        """Header latency of every PRB from PRB 1 on whose last beat was
        accepted in a burst with the egress always ready and the flush timeout
        at its reset value. PRB 0 is left out because its beats may wait in
        the input buffer for the descriptor."""
        cases = []
        measured = 0
        worst = 0
        for epoch, expected in enumerate(timed_packets(self.checker)):
            observed = [p for p in self.env.egress.packets if p.epoch == epoch]
            for want, got in zip(expected, observed):
                offsets, _ = record_offsets(want)
                ends = []
                total = 0
                for beat in got.beats:
                    total += len(beat.data)
                    ends.append(total)
                for prb, (offset, cycle) in enumerate(zip(offsets, want.cycles)):
                    if prb == 0 or cycle is None:
                        continue
                    if not any(start <= cycle <= end for start, end in self.clean_windows):
                        continue
                    beat = next(b for b, end in zip(got.beats, ends) if offset < end)
                    latency = beat.valid_cycle - cycle
                    measured += 1
                    worst = max(worst, latency)
                    if latency > LATENCY_LIMIT:
                        cases.append(f"stream {want.stream} seq {want.seq} PRB {prb}: last "
                                     f"beat at cycle {cycle}, header valid at "
                                     f"{beat.valid_cycle} ({latency} cycles)")
        return measured, worst, cases


# =============================================================================
# Coverage of the stimulus
# =============================================================================

def coverage_gaps(checker):
    gaps = []
    errors = {name: 0 for name in fhc_model.ERROR_NAMES}
    categories = set()
    candidates = set()
    for result in checker.epochs:
        for name, count in result.errors.items():
            errors[name] += count
        for packet in result.packets:
            for prb in packet.prbs:
                categories.add(prb.category)
                candidates.add(prb.cand)
    gaps += [f"no {name} error" for name, count in errors.items() if not count]
    gaps += [f"category {c} never used" for c in range(5) if c not in categories]
    gaps += [f"candidate {c} never chosen" for c in range(8) if c not in candidates]
    return errors, gaps


async def soak(dut, seed, bursts, resets, **kwargs):
    test = Soak(dut, seed, bursts, resets, **kwargs)
    await test.start()
    await test.run()
    env, checker = test.env, test.checker

    measured, worst, late = test.latency_cases()
    errors, gaps = coverage_gaps(checker)
    packets = len(env.egress.packets)
    prbs = sum(len(r.prb_results) for r in checker.epochs)
    dut._log.info(f"seed {seed}: {env.cycle} cycles, {packets} packets, {prbs} PRBs, "
                  f"{len(env.resets) - 1} resets, egress patterns {test.patterns}, "
                  f"errors {errors}, {measured} latencies measured, worst {worst}")
    assert not late, (f"seed {seed}: {len(late)} PRB headers over {LATENCY_LIMIT} "
                      "cycles:\n" + "\n".join(late[:12]))
    assert measured > 50, f"seed {seed}: only {measured} header latencies measured"
    assert not gaps, f"seed {seed}: stimulus did not reach " + ", ".join(gaps)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test(**watchdog(MAX_CYCLES))
async def test_soak_a(dut):
    """Soak on seed 31001, one reset in mid-traffic."""
    await soak(dut, 31001, bursts=30, resets=1)


@cocotb.test(**watchdog(MAX_CYCLES))
async def test_soak_b(dut):
    """Soak on seed 31002, two resets in mid-traffic."""
    await soak(dut, 31002, bursts=30, resets=2)


@cocotb.test(**watchdog(MAX_CYCLES))
async def test_soak_c(dut):
    """Soak on seed 31003 with more faults and shorter bursts."""
    await soak(dut, 31003, bursts=40, resets=2, sections=(3, 10), fault_rate=0.4)
