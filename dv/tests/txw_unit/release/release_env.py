"""Stimulus and spec checks for the release unit tests."""

from collections import deque
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLASSES = 4
QUEUE_DEPTH = 64
COUNT_W = 8
CLOCK_NS = 4
HISTORY = 8

# Cycles a head must have been visible (queue head, or next entry not held
# back) before the checks expect the release to act on it
SETTLE = 2

# Cycles a late head of a dropping class may stay at the head of its queue
LATE_GRACE = 1

# Spec 5.2 rule 5: one presentation in every 4 cycles while one waits
IDLE_LIMIT = 4


# =============================================================================
# Modular time, from the specification's definitions
# =============================================================================


class Times:
    """Reached, passed and close order modulo the SFN period P."""

    def __init__(self, period):
        self.period = period
        self.half = period // 2

    def add(self, x, cycles):
        return (x + cycles) % self.period

    def reached(self, x, now):
        return (now - x) % self.period < self.half

    def passed(self, x, now):
        return self.reached(x, now) and now != x

    def earlier(self, a, b):
        return 1 <= (b - a) % self.period <= self.half - 1


# =============================================================================
# Requests
# =============================================================================


@dataclass
class Entry:
    ident: int
    cls: int
    open: int
    close: int
    data: int = 0
    seen: int = None
    outcome: str = None
    shown_at: int = None
    pushed_at: int = None


def make_data(rng, ident, cls):
    """Ident in bits 31:0, class in bits 117:116, every other bit random."""
    low, high = (int(x) for x in rng.integers(0, 1 << 64, size=2, dtype=np.uint64))
    word = high << 64 | low
    word &= ~0xFFFF_FFFF & ~(0x3 << 116)
    return word | ident & 0xFFFF_FFFF | cls << 116


@dataclass
class Shown:
    cycle: int
    now: int
    entry: Entry
    tuser: int


@dataclass
class Cycle:
    """Inputs and outputs of one clock cycle."""

    index: int
    now: int
    locked: bool
    flush: bool
    jump: bool
    enable: bool
    late_send: tuple
    tready: bool
    hide: tuple
    tvalid: bool = False
    tdata: int = 0
    tuser: int = 0
    pop: int = 0
    released: int = 0
    released_late: int = 0
    dropped: int = 0
    queue_flushed: tuple = ()
    release_flushed: tuple = ()
    levels: tuple = ()
    busy: bool = False


# =============================================================================
# Environment
# =============================================================================


class ReleaseEnv:
    """Drives the release wrapper cycle by cycle and checks it against spec 5."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.period = None
        self.times = None
        self.cycle = 0
        self.now = 0
        self.locked = True
        self.enable = True
        self.late_send = [False] * CLASSES
        self.tready_prob = 1.0
        self.hide_prob = 0.0
        self.flush_next = False
        self.jump_to = None
        self.pushes = deque()
        self.queues = [deque() for _ in range(CLASSES)]
        self.entries = []
        self.history = deque(maxlen=HISTORY)
        self.pending = None
        self.shown = None
        self.errors = []
        self.counts = {
            kind: [0] * CLASSES
            for kind in ("released", "released_late", "dropped_late", "flushed")
        }
        self.presented = []
        self.dropped = []
        self.idle_run = 0
        self.next_ident = 1
        self.strict_order = True
        self.flush_check = None
        self._arrived = None

    # -- set-up ----------------------------------------------------------------

    async def start(self, now=0, locked=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.locked = locked
        self.drive_idle()
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)

        # The period port is a constant, read once the model has settled
        await FallingEdge(dut.clk)
        self.period = int(dut.period.value)
        self.times = Times(self.period)
        self.now = now % self.period
        dut.now.value = self.now
        dut.rst_n.value = 1
        self.cycle = 0

    def drive_idle(self):
        dut = self.dut
        dut.now.value = self.now
        dut.locked.value = int(self.locked)
        dut.flush.value = 0
        dut.enable.value = int(self.enable)
        dut.late_send.value = 0
        dut.push.value = 0
        dut.push_open.value = 0
        dut.push_close.value = 0
        dut.push_data.value = 0
        dut.next_hide.value = 0
        dut.m_axis_rel_tready.value = 0

    def request(self, cls, open_time, close_time):
        """Queues a request for pushing and returns its entry."""
        ident = self.next_ident
        self.next_ident += 1
        entry = Entry(
            ident=ident,
            cls=cls,
            open=open_time % self.period,
            close=close_time % self.period,
            data=make_data(self.rng, ident, cls),
        )
        self.entries.append(entry)
        self.pushes.append(entry)
        return entry

    def window(self, cls, open_in, length):
        """A request whose window opens open_in cycles from now."""
        open_time = self.now + open_in
        return self.request(cls, open_time, open_time + length)

    # -- one clock cycle -------------------------------------------------------

    async def step(self, count=1):
        for _ in range(count):
            await self._one_cycle()

    async def run_until(self, condition, limit):
        for _ in range(limit):
            if condition():
                return True
            await self._one_cycle()
        return condition()

    async def drain(self, limit=2000):
        done = await self.run_until(
            lambda: not self.pushes and not any(self.queues) and self.shown is None
            and self._arrived is None,
            limit,
        )
        if not done:
            self.errors.append(f"not drained after {limit} cycles")

    async def _one_cycle(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        n = self.cycle

        jump = False
        if self.jump_to is not None:
            self.now = self.jump_to % self.period
            self.jump_to = None
            jump = True
        elif n > 1:
            self.now = self.times.add(self.now, 1)
        flush = self.flush_next
        self.flush_next = False

        push = None
        if self.pushes and not flush:
            entry = self.pushes[0]
            if len(self.queues[entry.cls]) < QUEUE_DEPTH:
                push = self.pushes.popleft()
                push.pushed_at = n

        tready = bool(self.rng.random() < self.tready_prob)
        hide = tuple(bool(self.rng.random() < self.hide_prob) for _ in range(CLASSES))
        state = Cycle(
            index=n,
            now=self.now,
            locked=self.locked,
            flush=flush,
            jump=jump,
            enable=self.enable,
            late_send=tuple(self.late_send),
            tready=tready,
            hide=hide,
        )

        dut.now.value = self.now
        dut.locked.value = int(self.locked)
        dut.flush.value = int(flush)
        dut.enable.value = int(self.enable)
        dut.late_send.value = sum(1 << c for c in range(CLASSES) if self.late_send[c])
        dut.m_axis_rel_tready.value = int(tready)
        dut.next_hide.value = sum(1 << c for c in range(CLASSES) if hide[c])
        if push is None:
            dut.push.value = 0
        else:
            dut.push.value = 1 << push.cls
            dut.push_open.value = push.open
            dut.push_close.value = push.close
            dut.push_data.value = push.data

        await FallingEdge(dut.clk)
        self._sample(state)
        self._check(state, push)
        self.history.append(state)

    def _sample(self, state):
        dut = self.dut
        state.tvalid = bool(dut.m_axis_rel_tvalid.value)
        state.tdata = int(dut.m_axis_rel_tdata.value) if state.tvalid else 0
        state.tuser = int(dut.m_axis_rel_tuser.value) if state.tvalid else 0
        state.pop = int(dut.pop.value)
        state.released = int(dut.released.value)
        state.released_late = int(dut.released_late.value)
        state.dropped = int(dut.dropped_late.value)
        queue_flushed = int(dut.queue_flushed.value)
        release_flushed = int(dut.release_flushed.value)
        levels = int(dut.queue_level.value)
        mask = (1 << COUNT_W) - 1
        state.queue_flushed = tuple(
            (queue_flushed >> (COUNT_W * c)) & mask for c in range(CLASSES)
        )
        state.release_flushed = tuple(
            (release_flushed >> (COUNT_W * c)) & mask for c in range(CLASSES)
        )
        state.levels = tuple((levels >> (COUNT_W * c)) & mask for c in range(CLASSES))
        state.busy = bool(dut.busy.value)

    # -- history helpers -------------------------------------------------------

    def _past(self, back):
        """The cycle `back` cycles before the current one, or None."""
        if back <= 0 or back > len(self.history):
            return None
        return self.history[-back]

    def _steady(self, state, span):
        """Locked, no flush and no time jump over the last `span` cycles."""
        cycles = [state] + [self._past(b) for b in range(1, span)]
        if any(c is None for c in cycles):
            return False
        return all(c.locked and not c.flush and not c.jump for c in cycles)

    def _settled(self, entry, n):
        return entry.seen is not None and entry.seen <= n - SETTLE

    def _error(self, state, text):
        message = f"cycle {state.index} now {state.now}: {text}"
        if len(self.errors) < 50:
            self.errors.append(message)
        self.dut._log.error(message)

    # -- spec checks -----------------------------------------------------------

    def _eligible_at(self, entry, state, at):
        """Spec 5.1 eligibility for presentation at time `at`."""
        t = self.times
        if not (state.locked and state.enable and t.reached(entry.open, at)):
            return False
        return not t.passed(entry.close, at) or state.late_send[entry.cls]

    def _goes_before(self, a, b):
        """Spec 5.2 rule 4: a's close is earlier, ties to the lower class."""
        if a.close == b.close:
            return a.cls < b.cls
        return self.times.earlier(a.close, b.close)

    def _check(self, state, push):
        t = self.times
        n = state.index
        previous = self._past(1)

        # Visibility to the release, counted from the cycle since which an
        # entry has been shown without a break as head or next entry
        for c in range(CLASSES):
            queue = self.queues[c]
            if queue and queue[0].seen is None:
                queue[0].seen = n
            if len(queue) > 1:
                if state.hide[c]:
                    queue[1].seen = None
                elif queue[1].seen is None:
                    queue[1].seen = n

        for c in range(CLASSES):
            if state.levels[c] != len(self.queues[c]):
                self._error(state, f"class {c} queue holds {state.levels[c]}, "
                            f"expected {len(self.queues[c])}")

        # Pops: never in a flush cycle, while unlocked or from an empty queue
        if state.pop and (state.flush or not state.locked):
            self._error(state, f"pop {state.pop:04b} in a flush or unlocked cycle")
        for c in range(CLASSES):
            if state.pop >> c & 1 and not self.queues[c]:
                self._error(state, f"pop of empty class {c}")
            if state.dropped >> c & 1 and not state.pop >> c & 1:
                self._error(state, f"class {c} dropped without a pop")

        # Late drops (spec 5.3): late in the presentation cycle, drop policy
        at = t.add(state.now, 1)
        for c in range(CLASSES):
            if not (state.dropped >> c & 1) or not self.queues[c]:
                continue
            head = self.queues[c][0]
            send = state.late_send[c] and state.enable
            if not t.passed(head.close, at) or send:
                self._error(state, f"class {c} request {head.ident} dropped "
                            f"(close {head.close}, send {send})")
            self._finish(head, "dropped_late", state)
            self.dropped.append((n, state.now, head))

        # Release pop: at most one, presented in the next cycle
        winners = [c for c in range(CLASSES)
                   if state.pop >> c & 1 and not state.dropped >> c & 1 and self.queues[c]]
        if len(winners) > 1:
            self._error(state, f"classes {winners} released together")
        if winners:
            w = winners[0]
            head = self.queues[w][0]
            if not (state.locked and state.enable):
                self._error(state, "release while unlocked or disabled")
            if state.tvalid and not state.tready:
                self._error(state, "release while the output is held")
            if not t.reached(head.open, at):
                self._error(state, f"request {head.ident} released for {at}, "
                            f"before open {head.open}")
            if t.passed(head.close, at) and not state.late_send[w]:
                self._error(state, f"late request {head.ident} of a dropping class released")
            self._check_order(state, w, head, at)
            self.pending = head

        # Presentation
        arrived = self._arrived
        self._arrived = None
        taken_before = previous is not None and previous.tvalid and previous.tready
        if arrived is not None:
            self._present(state, arrived, previous)
        elif self.shown is not None and not taken_before:
            if not state.tvalid or state.tdata != self.shown.data:
                self._error(state, f"held request {self.shown.ident} changed or withdrawn")
        else:
            if state.tvalid:
                self._error(state, "release stream valid without a released request")
            self.shown = None

        # Handshake events
        expect_released = expect_late = 0
        if state.tvalid and state.tready and self.shown is not None:
            entry = self.shown
            if state.tuser:
                expect_late = 1 << entry.cls
                self._finish(entry, "released_late", state)
            else:
                expect_released = 1 << entry.cls
                self._finish(entry, "released", state)
        if state.released != expect_released or state.released_late != expect_late:
            self._error(state, f"released {state.released:04b} late {state.released_late:04b}, "
                        f"expected {expect_released:04b} {expect_late:04b}")
        if state.busy != state.tvalid:
            self._error(state, "busy differs from the output register")

        # Flush: every request not yet presented is removed and counted, in
        # the flush cycle or the next
        counted = [state.queue_flushed[c] + state.release_flushed[c] for c in range(CLASSES)]
        if self.flush_check is not None:
            expected, first = self.flush_check
            self.flush_check = None
            for c in range(CLASSES):
                if first[c] + counted[c] != expected[c]:
                    self._error(state, f"class {c} flush counted {first[c] + counted[c]}, "
                                f"held {expected[c]}")
        elif any(counted) and not state.flush:
            self._error(state, "flush count outside a flush cycle")
        if state.flush:
            self.flush_check = ([len(q) for q in self.queues], counted)
            for c in range(CLASSES):
                for entry in self.queues[c]:
                    self._finish(entry, "flushed", state)

        self._check_idle(state, arrived is not None)
        self._check_late_heads(state)

        # Queue update at the clock edge
        if state.flush:
            for c in range(CLASSES):
                self.queues[c].clear()
        else:
            for c in range(CLASSES):
                if state.pop >> c & 1 and self.queues[c]:
                    self.queues[c].popleft()
            if push is not None:
                self.queues[push.cls].append(push)

        self._arrived = self.pending
        self.pending = None

    def _present(self, state, entry, previous):
        t = self.times
        self.shown = entry
        entry.shown_at = state.index
        self.presented.append(Shown(state.index, state.now, entry, state.tuser))
        if not state.tvalid:
            self._error(state, f"request {entry.ident} released but not presented")
            return
        if state.tdata != entry.data:
            self._error(state, f"request {entry.ident} presented with other data")
        if not state.jump:
            if not t.reached(entry.open, state.now):
                self._error(state, f"request {entry.ident} presented before open {entry.open}")
            late = t.passed(entry.close, state.now)
            if state.tuser != int(late):
                self._error(state, f"request {entry.ident} TUSER {state.tuser}, "
                            f"close {entry.close}")
        was_enabled = state.enable or (previous is not None and previous.enable)
        was_locked = state.locked or state.flush
        if not (was_enabled and was_locked):
            self._error(state, f"request {entry.ident} presented while disabled or unlocked")
        send = state.late_send[entry.cls] or (previous is not None
                                              and previous.late_send[entry.cls])
        if state.tuser and not send:
            self._error(state, f"request {entry.ident} of a dropping class sent late")

    def _check_order(self, state, w, head, at):
        """Spec 5.2 rule 4 among heads that were settled and eligible."""
        n = state.index
        # Within a class: the head in acceptance order, checked by the queue model
        if not self.strict_order or not self._steady(state, 4):
            return
        for d in range(CLASSES):
            if d == w or not self.queues[d]:
                continue
            other = self.queues[d][0]
            if state.dropped >> d & 1 or not self._settled(other, n):
                continue
            if self._eligible_at(other, state, at) and self._goes_before(other, head):
                self._error(state, f"class {w} request {head.ident} (close {head.close}) "
                            f"released before class {d} request {other.ident} "
                            f"(close {other.close})")

    def _check_idle(self, state, presented):
        """Spec 5.2 rule 5 with TREADY high and an eligible settled head."""
        n = state.index
        waiting = False
        if state.tready and self._steady(state, 4) and all(
            self._past(b) is not None and self._past(b).enable for b in range(1, 4)
        ) and state.enable:
            for c in range(CLASSES):
                if self.queues[c]:
                    head = self.queues[c][0]
                    if self._settled(head, n) and self._eligible_at(head, state, state.now):
                        waiting = True
        if waiting and not presented:
            self.idle_run += 1
            if self.idle_run >= IDLE_LIMIT:
                self._error(state, f"no presentation for {self.idle_run} cycles "
                            "with an eligible request waiting")
        else:
            self.idle_run = 0

    def _check_late_heads(self, state):
        """Spec 5.3: a late head of a dropping class never blocks its class."""
        n = state.index
        t = self.times
        earlier = self._past(LATE_GRACE)
        if earlier is None or not self._steady(state, 4):
            return
        for c in range(CLASSES):
            if not self.queues[c] or state.pop >> c & 1:
                continue
            head = self.queues[c][0]
            if not self._settled(head, n - LATE_GRACE):
                continue
            dropping = all(
                not (p.late_send[c] and p.enable)
                for p in [state] + [self._past(b) for b in range(1, LATE_GRACE + 1)]
            )
            if dropping and t.passed(head.close, earlier.now):
                self._error(state, f"late class {c} request {head.ident} (close {head.close}) "
                            "still blocks its queue")

    def _finish(self, entry, outcome, state):
        if entry.outcome is not None:
            self._error(state, f"request {entry.ident} ended twice: "
                        f"{entry.outcome} and {outcome}")
            return
        entry.outcome = outcome
        self.counts[outcome][entry.cls] += 1

    # -- end of test -----------------------------------------------------------

    def check_accounting(self):
        """Every request pushed ends in exactly one counter of its class."""
        for entry in self.entries:
            if entry in self.pushes:
                continue
            if entry.outcome is None:
                self.errors.append(f"request {entry.ident} of class {entry.cls} has no outcome")

    def report(self):
        self.check_accounting()
        assert not self.errors, "\n".join(self.errors[:20])
