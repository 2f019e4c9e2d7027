# =============================================================================
# txw_agents.py : scheduler stream, APB, PPS and time agents
# =============================================================================

from collections import deque
from dataclasses import dataclass

import numpy as np
from cocotb.triggers import Event

from model.txw_model import CLASS_SHIFT, MAX_CLASSES, ReleaseBeat

from .signals import Driver, read_bit, read_int

PREADY_LIMIT = 16
TAI_SETUP    = 6
TAI_HOLD     = 10

# =============================================================================
# Request source
# =============================================================================


@dataclass
class RequestItem:
    tdata: int
    gap: int = 0        # idle cycles before the beat
    at: int = 0         # earliest cycle of the beat


def class_of(tdata):
    return (tdata >> CLASS_SHIFT) & (MAX_CLASSES - 1)


class RequestSource:
    """AXI4-Stream master of the request port. Each item waits for its gap,
    its earliest cycle and the end of any hold on its class, then stays on
    the bus until TREADY. transfers holds (cycle, tdata) of every transfer
    and last_transfer the latest transfer cycle of each class."""

    def __init__(self, env, dut):
        self.env = env
        self.tvalid = Driver(dut.s_axis_req_tvalid)
        self.tdata = Driver(dut.s_axis_req_tdata)
        self.tready = dut.s_axis_req_tready
        self.queue = deque()
        self.current = None
        self.idle_left = None
        self.paused = False
        self.transfers = []
        self.stalls = []
        self.hold_until = [-1] * MAX_CLASSES
        self.last_transfer = [-(1 << 40)] * MAX_CLASSES

    def push(self, tdata, gap=0, at=0):
        self.queue.append(RequestItem(tdata, gap, at))

    def extend(self, items):
        for item in items:
            self.queue.append(item if isinstance(item, RequestItem) else RequestItem(item))

    @property
    def empty(self):
        return self.current is None and not self.queue

    def reset(self):
        self.queue.clear()
        self.current = None
        self.idle_left = None

    def drive(self, cycle):
        if self.env.in_reset:
            self.tvalid.set(0)
            return
        if self.current is None and self.queue and not self.paused:
            item = self.queue[0]
            if self.idle_left is None:
                self.idle_left = item.gap
            if self.idle_left > 0:
                self.idle_left -= 1
            elif cycle >= item.at and cycle > self.hold_until[class_of(item.tdata)]:
                self.current = self.queue.popleft()
                self.idle_left = None
                self.tdata.set(self.current.tdata)
        self.tvalid.set(self.current is not None)

    def sample(self, cycle):
        ready = read_bit(self.tready)
        self.env.monitor.req_ready[cycle] = -1 if ready is None else ready
        if self.env.in_reset or self.current is None:
            return
        if ready is None:
            self.env.violation(f"cycle {cycle}: s_axis_req_tready is X")
            return
        if ready:
            self.transfers.append((cycle, self.current.tdata))
            self.last_transfer[class_of(self.current.tdata)] = cycle
            self.current = None
        else:
            self.stalls.append(cycle)


# =============================================================================
# Release sink
# =============================================================================

class ReleaseSink:
    """AXI4-Stream slave of the release port with seeded random TREADY.
    Checks that a presented beat stays, unchanged, until it is taken, and
    collects ReleaseBeat records. ready_pattern, when set, is a function of
    the cycle that overrides the random TREADY."""

    def __init__(self, env, dut, backpressure=0.0, seed=1):
        self.env = env
        self.tvalid = dut.m_axis_rel_tvalid
        self.tdata = dut.m_axis_rel_tdata
        self.tuser = dut.m_axis_rel_tuser
        self.tready = Driver(dut.m_axis_rel_tready)
        self.rng = np.random.default_rng(seed)
        self.backpressure = backpressure
        self.ready_pattern = None
        self.beats = []
        self.cut = []
        self.last_activity = -1
        self._pending = None
        self._ready_now = 0

    def set_backpressure(self, probability):
        self.backpressure = probability

    def reset(self):
        if self._pending is not None:
            first, tdata, tuser = self._pending
            beat = ReleaseBeat(first, None, tdata, tuser)
            self.beats.append(beat)
            self.cut.append(beat)
        self._pending = None

    @property
    def waiting(self):
        return self._pending is not None

    def drive(self, cycle):
        if self.env.in_reset:
            ready = 0
        elif self.ready_pattern is not None:
            ready = int(bool(self.ready_pattern(cycle)))
        elif self.backpressure <= 0.0:
            ready = 1
        else:
            ready = int(self.rng.random() >= self.backpressure)
        self._ready_now = ready
        self.env.monitor.rel_ready[cycle] = ready
        self.tready.set(ready)

    def sample(self, cycle):
        valid = read_bit(self.tvalid)
        self.env.monitor.rel_valid[cycle] = -1 if valid is None else valid
        if self.env.in_reset:
            return
        if valid is None:
            self.env.violation(f"cycle {cycle}: m_axis_rel_tvalid is X")
            return
        pending = self._pending
        if not valid:
            if pending is not None:
                self.env.violation(f"cycle {cycle}: m_axis_rel_tvalid dropped before the beat "
                                   f"presented in cycle {pending[0]} was taken")
            self._pending = None
            return
        self.last_activity = cycle
        tdata, tuser = read_int(self.tdata), read_int(self.tuser)
        if tdata is None or tuser is None:
            self.env.violation(f"cycle {cycle}: release TDATA or TUSER is X with TVALID high")
            tdata, tuser = tdata or 0, tuser or 0
        if pending is not None:
            if (tdata, tuser) != pending[1:]:
                self.env.violation(f"cycle {cycle}: release beat changed while waiting for "
                                   f"TREADY (presented in cycle {pending[0]})")
            first = pending[0]
        else:
            first = cycle
        if self._ready_now:
            self._pending = None
            self.beats.append(ReleaseBeat(first, cycle, tdata, tuser))
        else:
            self._pending = (first, tdata, tuser)


# =============================================================================
# APB master
# =============================================================================

@dataclass
class ApbResult:
    """One completed access. setup is the cycle of the setup phase and
    complete the cycle in which PREADY was seen high; a write takes effect
    in cycle complete + 1 and a TIME_LO read captures cycle setup + 1."""
    write: int
    offset: int
    data: int
    slverr: int
    waits: int
    setup: int
    complete: int

    @property
    def effect(self):
        return self.complete + 1

    @property
    def capture(self):
        return self.setup + 1


class _Access:
    def __init__(self, write, offset, data, strb, at):
        self.write = write
        self.offset = offset
        self.data = data
        self.strb = strb
        self.at = at
        self.done = Event()
        self.result = None
        self.setup = None
        self.waits = 0


class TxwApb:
    """APB4 master. Accesses run one at a time, each from its earliest
    cycle; a write completes in zero wait states and a read in one, and any
    other count is logged as a violation."""

    def __init__(self, env, dut):
        self.env = env
        self.psel = Driver(dut.apb_psel)
        self.penable = Driver(dut.apb_penable)
        self.pwrite = Driver(dut.apb_pwrite)
        self.paddr = Driver(dut.apb_paddr)
        self.pwdata = Driver(dut.apb_pwdata)
        self.pstrb = Driver(dut.apb_pstrb)
        self.pprot = Driver(dut.apb_pprot)
        self.prdata = dut.apb_prdata
        self.pready = dut.apb_pready
        self.pslverr = dut.apb_pslverr
        self.queue = deque()
        self.active = None
        self.phase = None
        self.log = []

    async def write(self, offset, data, strb=0xF, at=0):
        return await self._issue(_Access(1, offset, data & 0xFFFFFFFF, strb, at))

    async def read(self, offset, at=0):
        return await self._issue(_Access(0, offset, 0, 0, at))

    async def _issue(self, access):
        self.queue.append(access)
        await access.done.wait()
        if access.result is None:
            raise AssertionError(f"APB access to {access.offset:#05x} cut by reset")
        return access.result

    @property
    def idle(self):
        return self.active is None and not self.queue

    def reset(self):
        for access in ([self.active] if self.active else []) + list(self.queue):
            access.done.set()
        self.queue.clear()
        self.active = None
        self.phase = None

    def drive(self, cycle):
        if self.env.in_reset:
            self.psel.set(0)
            self.penable.set(0)
            return
        if self.phase == "setup":
            self.penable.set(1)
            self.phase = "access"
            return
        if self.phase == "access":
            return
        if not self.queue or cycle < self.queue[0].at:
            self.psel.set(0)
            self.penable.set(0)
            return
        access = self.queue.popleft()
        access.setup = cycle
        self.active = access
        self.psel.set(1)
        self.penable.set(0)
        self.pwrite.set(access.write)
        self.paddr.set(access.offset & 0xFFF)
        self.pwdata.set(access.data)
        self.pstrb.set(access.strb if access.write else 0)
        self.pprot.set(0)
        self.phase = "setup"

    def sample(self, cycle):
        if self.phase != "access" or self.env.in_reset:
            return
        access = self.active
        ready = read_bit(self.pready)
        if not ready:
            access.waits += 1
            if access.waits > PREADY_LIMIT:
                self.env.violation(f"cycle {cycle}: PREADY missing for {access.waits} "
                                   f"cycles at {access.offset:#05x}")
                self.active = None
                self.phase = None
                access.done.set()
            return
        data = read_int(self.prdata) if not access.write else 0
        slverr = read_bit(self.pslverr)
        if data is None or slverr is None:
            self.env.violation(f"cycle {cycle}: PRDATA or PSLVERR is X at {access.offset:#05x}")
            data, slverr = data or 0, slverr or 0
        expected = 0 if access.write else 1
        if access.waits != expected:
            kind = "write" if access.write else "read"
            self.env.violation(f"cycle {cycle}: {kind} of {access.offset:#05x} took "
                               f"{access.waits} wait states, expected {expected}")
        access.result = ApbResult(access.write, access.offset, data, slverr, access.waits,
                                  access.setup, cycle)
        self.log.append(access.result)
        if access.write:
            self.env.log_write(access.result, access.data, access.strb)
        self.active = None
        self.phase = None
        access.done.set()


# =============================================================================
# PPS and seconds driver
# =============================================================================

class PpsDriver:
    """Drives pps and tai_seconds. pulse() schedules a rising edge so that
    the given edge is edge E, the first clock edge to sample pps high: pps
    goes high in cycle E - 1
    and tai_seconds changes TAI_SETUP cycles before that. Every change is
    logged with the cycle in which it is driven."""

    def __init__(self, env, dut):
        self.env = env
        self.pps = Driver(dut.pps)
        self.tai = Driver(dut.tai_seconds)
        self.events = {}
        self.pps_log = [(-1, 0)]
        self.tai_log = [(-1, 0)]
        self.level = 0
        self.seconds = 0
        self.pulses = []

    def _at(self, cycle, kind, value):
        if cycle <= self.env.cycle:
            raise ValueError(f"PPS change for cycle {cycle} scheduled in cycle "
                             f"{self.env.cycle}")
        self.events.setdefault(cycle, []).append((kind, value))

    def pulse(self, edge, seconds, width=32):
        rise = edge - 1
        self._at(rise - TAI_SETUP, "tai", seconds & 0xFFFFFFFF)
        self._at(rise, "pps", 1)
        self._at(rise + width, "pps", 0)
        self.pulses.append((edge, seconds))

    def set_level(self, cycle, level):
        self._at(cycle, "pps", level)

    def drive(self, cycle):
        for kind, value in self.events.pop(cycle, ()):
            if kind == "pps":
                self.pps.set(value)
                if value != self.level:
                    self.pps_log.append((cycle, value))
                self.level = value
            else:
                self.tai.set(value)
                if value != self.seconds:
                    self.tai_log.append((cycle, value))
                self.seconds = value


# =============================================================================
# Time and interrupt monitor
# =============================================================================

TIME_SIGNALS = ("time_valid", "sym_tick", "time_frame", "time_subframe", "time_slot",
                "time_symbol", "irq")


class TimeMonitor:
    """Per-cycle record of the time outputs, irq and both streams'
    handshake signals, as arrays indexed by cycle (-1 for X)."""

    def __init__(self, env, dut, length):
        self.env = env
        self.handles = [getattr(dut, name) for name in TIME_SIGNALS]
        self.arrays = {name: np.full(length, -1, dtype=np.int32) for name in TIME_SIGNALS}
        self._columns = [self.arrays[name] for name in TIME_SIGNALS]
        self.req_ready = np.full(length, -1, dtype=np.int8)
        self.rel_valid = np.full(length, -1, dtype=np.int8)
        self.rel_ready = np.zeros(length, dtype=np.int8)

    def __getitem__(self, name):
        return self.arrays[name]

    def sample(self, cycle):
        for handle, column in zip(self.handles, self._columns):
            value = read_int(handle)
            column[cycle] = -1 if value is None else value
