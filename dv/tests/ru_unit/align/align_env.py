# =============================================================================
# align_env.py : drivers, checks and per-section records of the aligner
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from align_model import EVENTS, AlignModel, Desc, Head

CLOCK_NS = 4
ID_W = 16
DATA_W = 192
HEAD_BOUND = 4
WINDOW_RESET = 512
WATCHDOG_CYCLES = 400_000


# =============================================================================
# Stimulus items
# =============================================================================


@dataclass
class Beat:
    data: int
    mark: int
    section_id: int
    last: int

    @property
    def user(self):
        return self.mark | self.section_id << 1


@dataclass
class Gap:
    """Nothing offered for this many cycles once the gap reaches the front."""
    cycles: int


def source_section(rng, section_id, beats, last=True):
    """A source section: marked first beat, TLAST on the last unless told.
    Unmarked beats carry a random ID, which the aligner must not read."""
    out = []
    for index in range(beats):
        mark = int(index == 0)
        sid = section_id if mark else int(rng.integers(0, 1 << ID_W))
        data = int.from_bytes(rng.bytes(DATA_W // 8), "little")
        out.append(Beat(data, mark, sid, int(last and index == beats - 1)))
    return out


def unmarked_beats(rng, count, last_at_end=False):
    out = []
    for index in range(count):
        data = int.from_bytes(rng.bytes(DATA_W // 8), "little")
        sid = int(rng.integers(0, 1 << ID_W))
        out.append(Beat(data, 0, sid, int(last_at_end and index == count - 1)))
    return out


# =============================================================================
# Drivers
# =============================================================================


class StreamDriver:
    """Offers queued items in order and holds each until it is accepted."""

    def __init__(self, rng):
        self.rng = rng
        self.items = deque()
        self.current = None
        self.wait_until = 0
        self.idle_rate = 0.0

    def reset(self):
        self.items.clear()
        self.current = None
        self.wait_until = 0

    def add(self, items):
        self.items.extend(items)

    @property
    def done(self):
        return self.current is None and not self.items

    def offer(self, cycle):
        while self.current is None and self.items and cycle >= self.wait_until:
            item = self.items[0]
            if isinstance(item, Gap):
                self.items.popleft()
                self.wait_until = cycle + item.cycles
                continue
            if self.idle_rate and self.rng.random() < self.idle_rate:
                break
            self.current = self.items.popleft()
        return self.current


class CreditReturner:
    """Returns one credit a cycle, each no earlier than `delay` cycles after
    its issue, as the sum's output FIFO does while the output is ready."""

    def __init__(self, rng, delay=5):
        self.rng = rng
        self.delay = delay
        self.extra = 0
        self.hold = False
        self.due = deque()

    def reset(self):
        self.due.clear()
        self.hold = False

    def issued(self, cycle):
        extra = int(self.rng.integers(0, self.extra + 1)) if self.extra else 0
        self.due.append(cycle + self.delay + extra)

    def drive(self, cycle):
        if not self.hold and self.due and self.due[0] <= cycle:
            self.due.popleft()
            return 1
        return 0


# =============================================================================
# Records
# =============================================================================


@dataclass
class SectionRecord:
    section_id: int
    tag: int
    shift: int
    adds: list = field(default_factory=list)
    fills: list = field(default_factory=list)
    cycles: list = field(default_factory=list)


@dataclass
class PortRecord:
    beat: Beat
    accepted: int
    bound: int = 0
    arrived: int = None


# =============================================================================
# Environment
# =============================================================================


class AlignEnv:
    def __init__(self, dut):
        self.dut = dut
        self.rng = np.random.default_rng(cocotb.RANDOM_SEED)
        self.cycle = 0
        self.sources = None
        self.window = WINDOW_RESET
        self.ul_enable = 1
        self.check_free_ports = True

    # -- set-up ----------------------------------------------------------------

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.clk.value = 0
        self.sources = int(dut.cfg_sources.value)
        self.fifo_depth = int(dut.cfg_fifo_depth.value)
        self.desc_depth = int(dut.cfg_desc_depth.value)
        self.out_slots = int(dut.cfg_out_slots.value)
        self.prb_limit = int(dut.cfg_prb_limit.value)
        self.src = [StreamDriver(self.rng) for _ in range(self.sources)]
        self.desc = StreamDriver(self.rng)
        self.returner = CreditReturner(self.rng)
        self.model = AlignModel(self.sources, self.desc_depth, self.out_slots, self.prb_limit)
        self.clear_records()
        self.drive_idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_state()

    def reset_state(self):
        self.released = self.cycle
        self.release_ready = None
        self.model.reset()
        self.pending_evt = None
        self.ports = [deque() for _ in range(self.sources)]
        self.last_pop = [-10] * self.sources
        self.open_section = None
        self.busy_expect = 0
        self.active_cycle = self.cycle

    def clear_records(self):
        self.sections = []
        self.issues = []
        self.events = {name: [0] * self.sources for name in EVENTS}
        self.invalid = 0
        self.zero_sections = 0
        self.late_cycles = []
        self.head_latency = []
        self.issue_latency = []
        self.ready_low = [0] * self.sources
        self.desc_taken = 0

    def drive_idle(self):
        dut = self.dut
        dut.s_axis_src_tvalid.value = 0
        dut.s_axis_src_tdata.value = 0
        dut.s_axis_src_tuser.value = 0
        dut.s_axis_src_tlast.value = 0
        dut.s_axis_uldesc_tvalid.value = 0
        dut.s_axis_uldesc_tdata.value = 0
        dut.ul_enable.value = self.ul_enable
        dut.window.value = self.window
        dut.credit_return.value = 0

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        for driver in self.src + [self.desc]:
            driver.reset()
        self.returner.reset()
        self.drive_idle()
        for _ in range(cycles):
            self.cycle += 1
            await ReadOnly()
            for name in ("s_axis_src_tready", "s_axis_uldesc_tready", "issue_valid", "pop"):
                assert int(getattr(dut, name).value) == 0, f"cycle {self.cycle}: {name} in reset"
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_state()

    # -- stimulus --------------------------------------------------------------

    def send(self, source, items):
        self.src[source].add(items)

    def send_desc(self, items):
        self.desc.add(items if isinstance(items, list) else [items])

    def random_data(self):
        return int.from_bytes(self.rng.bytes(DATA_W // 8), "little")

    # -- one cycle -------------------------------------------------------------

    async def tick(self):
        dut = self.dut
        self.cycle += 1
        cycle = self.cycle
        if cycle > WATCHDOG_CYCLES:
            raise AssertionError("watchdog: simulation ran too long")

        valid = data = user = last = 0
        offered = []
        for s, driver in enumerate(self.src):
            beat = driver.offer(cycle)
            offered.append(beat)
            if beat is not None:
                valid |= 1 << s
                data |= beat.data << (DATA_W * s)
                user |= beat.user << (17 * s)
                last |= beat.last << s
        dut.s_axis_src_tvalid.value = valid
        dut.s_axis_src_tdata.value = data
        dut.s_axis_src_tuser.value = user
        dut.s_axis_src_tlast.value = last
        desc = self.desc.offer(cycle)
        dut.s_axis_uldesc_tvalid.value = int(desc is not None)
        dut.s_axis_uldesc_tdata.value = desc.word if desc is not None else 0
        credit = self.returner.drive(cycle)
        dut.credit_return.value = credit
        dut.window.value = self.window
        dut.ul_enable.value = self.ul_enable

        await ReadOnly()
        self.check(cycle, offered, desc, credit)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    def read(self, name):
        return int(getattr(self.dut, name).value)

    def check(self, cycle, offered, desc, credit):
        read = self.read
        at = f"cycle {cycle}"
        model = self.model

        # descriptor port
        desc_ready = read("s_axis_uldesc_tready")
        expect_ready = model.desc_ready(self.ul_enable)
        assert desc_ready == expect_ready, f"{at}: uldesc TREADY {desc_ready}, model {expect_ready}"
        accepted = None
        if desc is not None and desc_ready:
            accepted = desc
            self.desc.current = None
            self.desc_taken += 1

        # source ports: acceptance, heads in order and on time
        # TREADY high exactly while fewer than C beats are held. Before the
        # first rising edge after a reset release TREADY may still be low.
        src_ready = read("s_axis_src_tready")
        if cycle == self.released + 2:
            self.release_ready = src_ready
        if cycle != self.released + 1:
            for s in range(self.sources):
                held = len(self.ports[s])
                expect_ready = int(held < self.fifo_depth)
                assert src_ready >> s & 1 == expect_ready, (
                    f"{at}: source {s} TREADY {src_ready >> s & 1} with {held} of "
                    f"{self.fifo_depth} beats held"
                )
        head_valid = read("head_valid")
        head_mark = read("head_mark")
        head_id = read("head_id")
        head_last = read("head_last")
        head_data = read("head_data")
        pop = read("pop")
        heads = []
        for s in range(self.sources):
            port = self.ports[s]
            if head_valid >> s & 1:
                head = Head(head_mark >> s & 1, head_id >> (ID_W * s) & 0xFFFF, head_last >> s & 1)
                assert port, f"{at}: source {s} head valid with no beat accepted"
                record = port[0]
                beat = record.beat
                got = (head.mark, head.section_id, head.last, head_data >> (DATA_W * s) & (2**DATA_W - 1))
                assert got[:3] == (beat.mark, beat.section_id, beat.last) and got[3] == beat.data, (
                    f"{at}: source {s} head differs from the oldest accepted beat"
                )
                if record.arrived is None:
                    record.arrived = cycle
                    self.head_latency.append(cycle - record.accepted)
                heads.append(head)
            else:
                heads.append(None)
                if port:
                    record = port[0]
                    bound = max(record.accepted + HEAD_BOUND, self.last_pop[s] + 1)
                    assert cycle <= bound, (
                        f"{at}: source {s} beat accepted in cycle {record.accepted} not at the "
                        f"head by cycle {bound}"
                    )

        # the aligner against the model
        window = self.window
        expect = model.step(heads, credit, window, accepted)
        assert pop == expect.pop, f"{at}: pop {pop:04b}, model {expect.pop:04b} (heads {heads})"
        issue_valid = read("issue_valid")
        assert issue_valid == int(expect.issue is not None), (
            f"{at}: issue_valid {issue_valid}, model {int(expect.issue is not None)}"
        )
        if issue_valid:
            got = dict(add=read("issue_add"), shift=read("issue_shift"), mark=read("issue_mark"),
                       tag=read("issue_tag"), section_id=read("issue_section_id"),
                       fill=read("issue_fill"), last=read("issue_last"))
            want = vars(expect.issue)
            assert got == want, f"{at}: issue {got}, model {want}"
            self.record_issue(cycle, expect.issue)
            self.returner.issued(cycle)

        # events come one cycle after their cause
        self.check_events(at)
        self.pending_evt = expect

        # pops leave the port records
        if pop or accepted is not None or issue_valid:
            self.active_cycle = cycle
        for s in range(self.sources):
            if pop >> s & 1:
                record = self.ports[s].popleft()
                self.last_pop[s] = cycle
                if issue_valid and expect.issue.add >> s & 1:
                    self.issue_latency.append(cycle - record.accepted)

        # acceptance at the ports
        for s, beat in enumerate(offered):
            ready = src_ready >> s & 1
            if beat is not None and ready:
                self.active_cycle = cycle
                self.ports[s].append(PortRecord(beat, cycle))
                self.src[s].current = None
            if beat is not None and not ready:
                self.ready_low[s] += 1

        # busy shows the state at the start of the cycle, which the model held
        # at the end of the previous one
        busy = read("busy")
        expect_busy = int(not model.idle or model.discarding)
        assert busy == self.busy_expect, f"{at}: busy {busy}, model {self.busy_expect}"
        self.busy_expect = expect_busy
        assert read("evt_sum_fields") == 0, f"{at}: aligner drives a sum event"

    def check_events(self, at):
        read = self.read
        expect = self.pending_evt
        invalid = read("evt_invalid")
        zero = read("evt_zero_section")
        want_invalid = expect.invalid if expect else 0
        want_zero = expect.zero_section if expect else 0
        assert invalid == want_invalid, f"{at}: evt.invalid {invalid}, model {want_invalid}"
        assert zero == want_zero, f"{at}: evt.zero_section {zero}, model {want_zero}"
        self.invalid += invalid
        self.zero_sections += zero
        for name in EVENTS:
            got = read(f"evt_{name}")
            want = expect.events[name] if expect else 0
            assert got == want, f"{at}: evt.{name} {got:04b}, model {want:04b}"
            assert got >> self.sources == 0, f"{at}: evt.{name} of a source not built"
            for s in range(self.sources):
                if got >> s & 1:
                    self.events[name][s] += 1
                    if name == "late":
                        self.late_cycles.append((self.cycle - 1, s))

    def record_issue(self, cycle, issue):
        if issue.mark:
            assert self.open_section is None, f"cycle {cycle}: mark inside an open section"
            self.open_section = SectionRecord(issue.section_id, issue.tag, issue.shift)
        section = self.open_section
        assert section is not None, f"cycle {cycle}: beat without a marked first beat"
        assert issue.section_id == section.section_id and issue.tag == section.tag
        section.adds.append(issue.add)
        section.fills.append(issue.fill)
        section.cycles.append(cycle)
        self.issues.append(cycle)
        if issue.last:
            self.sections.append(section)
            self.open_section = None

    # -- runs ------------------------------------------------------------------

    @property
    def stimulus_done(self):
        return all(driver.done for driver in self.src) and self.desc.done

    async def run_until(self, condition, limit=50_000):
        for _ in range(limit):
            if condition():
                return
            await self.tick()
        raise AssertionError(f"condition not met after {limit} cycles: {self.describe()}")

    async def run_until_done(self, limit=50_000, settle=20):
        """Until every item is taken, every section is complete and every
        credit is back."""
        def finished():
            return (self.stimulus_done and self.model.idle
                    and self.model.credits == self.out_slots and not self.returner.due)
        await self.run_until(finished, limit)
        await self.idle(settle)

    @property
    def gaps_over(self):
        return all(self.cycle >= driver.wait_until for driver in self.src)

    async def settle(self, quiet=64, limit=60_000):
        """Until the descriptors are all taken and complete, no source is in
        a gap, and nothing has moved for `quiet` cycles. Source beats may be
        left over."""
        def settled():
            return (self.desc.done and self.model.idle and not self.returner.due
                    and self.gaps_over and self.cycle - self.active_cycle >= quiet)
        await self.run_until(settled, limit)

    async def drain(self, section_id, rounds=8):
        """Closes every source that has beats left with one section of its
        own, after which its leftovers are gone under the usual rules.

        A source can still be in a gap when its closing section becomes
        active, and is then absent for it by persistence. Its beats behind
        the gap may not fit in its port, so the close is repeated until
        every source beat has been accepted."""
        for _ in range(rounds):
            for s in range(self.sources):
                if self.ports[s] or not self.src[s].done:
                    self.send(s, source_section(self.rng, section_id, 2))
                    self.send_desc(Desc(section_id=section_id & 0xFFFF, mask=1 << s))
                    section_id += 1
            await self.settle()
            if self.stimulus_done:
                await self.run_until_done()
                return
        raise AssertionError(f"source beats left after {rounds} closing sections: "
                             f"{self.describe()}")

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    # -- summaries -------------------------------------------------------------

    def describe(self):
        model = self.model
        active = model.active
        text = [f"cycle {self.cycle}",
                f"active {active.section_id:#06x} mask {active.mask:b} beat {model.position}"
                if active else "no active section",
                f"queued {len(model.queue)}, credits {model.credits}, count {model.count}"]
        for s, source in enumerate(model.src):
            port = self.ports[s]
            head = port[0].beat if port else None
            text.append(f"source {s}: {source.standing}, discard {source.discarding}, "
                        f"persist {source.persistent}, held {len(port)}, "
                        f"head {(head.mark, hex(head.section_id), head.last) if head else None}, "
                        f"to send {len(self.src[s].items)}")
        return "; ".join(text)

    def totals(self):
        return {name: sum(counts) for name, counts in self.events.items()}


async def start_env(dut):
    env = AlignEnv(dut)
    await env.start()
    return env
