# =============================================================================
# axis.py : AXI4-Stream sources and egress sink
# =============================================================================

from collections import deque
from dataclasses import dataclass

import numpy as np

from .signals import Driver, read_bit, read_int

EGRESS_BYTES = 32


# =============================================================================
# Transfers
# =============================================================================

@dataclass
class IqBeat:
    tdata: int
    tuser: int
    tlast: int
    gap: int = 0
    meta: object = None


@dataclass
class Accepted:
    cycle: int
    epoch: int
    item: object


@dataclass
class EgressBeat:
    data: bytes
    keep: int
    last: bool
    valid_cycle: int
    taken_cycle: int


@dataclass
class Packet:
    data: bytes
    beats: list
    epoch: int
    cut: bool = False


# =============================================================================
# Sources
# =============================================================================

class _Source:
    """Master that presents one queued item at a time and holds it until
    TREADY. Idle gaps and pauses are applied only between transfers."""

    def __init__(self, env, valid, ready):
        self.env = env
        self.valid = Driver(valid)
        self.ready = ready
        self.queue = deque()
        self.current = None
        self.idle_left = None
        self.paused = False
        self.reoffer = False
        self.accepted = []
        self.stalls = []
        self.on_bus_at_reset = []

    def push(self, item):
        self.queue.append(item)

    def extend(self, items):
        self.queue.extend(items)

    @property
    def empty(self):
        return self.current is None and not self.queue

    def flush(self):
        """Drops the item on the bus and the queue, as a master in reset does."""
        self.queue.clear()
        self.current = None
        self.idle_left = None

    def abandon(self):
        """Drops only the item on the bus; the master resumes with the queue.
        With reoffer set, that item goes back to the head of the queue and is
        offered again after the release."""
        self.on_bus_at_reset.append(self.current)
        if self.reoffer and self.current is not None:
            self.queue.appendleft(self.current)
        self.current = None
        self.idle_left = None

    def drive(self, cycle):
        if self.env.in_reset:
            self.valid.set(0)
            return
        if self.current is None:
            if self.idle_left is None and self.queue:
                self.idle_left = getattr(self.queue[0], "gap", 0)
            if self.idle_left:
                self.idle_left -= 1
            elif self.queue and not self.paused:
                self.current = self.queue.popleft()
                self.idle_left = None
                self._present(self.current)
        self.valid.set(self.current is not None)

    def sample(self, cycle):
        if self.current is None or self.env.in_reset:
            return
        ready = read_bit(self.ready)
        if ready is None:
            self.env.violation(f"cycle {cycle}: TREADY of the {type(self).__name__} is X")
            return
        if ready:
            self.accepted.append(Accepted(cycle, self.env.epoch, self.current))
            self.current = None
        else:
            self.stalls.append((cycle, self.current))

    def _present(self, item):
        raise NotImplementedError


class IqSource(_Source):
    def __init__(self, env, dut):
        super().__init__(env, dut.s_axis_iq_tvalid, dut.s_axis_iq_tready)
        self.tdata = Driver(dut.s_axis_iq_tdata)
        self.tuser = Driver(dut.s_axis_iq_tuser)
        self.tlast = Driver(dut.s_axis_iq_tlast)

    def _present(self, item):
        self.tdata.set(item.tdata)
        self.tuser.set(item.tuser)
        self.tlast.set(item.tlast)


@dataclass
class DescItem:
    tdata: int
    gap: int = 0
    meta: object = None


class DescSource(_Source):
    def __init__(self, env, dut):
        super().__init__(env, dut.s_axis_desc_tvalid, dut.s_axis_desc_tready)
        self.tdata = Driver(dut.s_axis_desc_tdata)

    def _present(self, item):
        self.tdata.set(item.tdata)


# =============================================================================
# Egress sink and monitor
# =============================================================================

class EgressSink:
    """Slave with seeded random TREADY; collects packets and checks the
    AXI4-Stream rules of Section 2.4."""

    def __init__(self, env, dut, backpressure=0.0, seed=1):
        self.env = env
        self.tvalid = dut.m_axis_egress_tvalid
        self.tdata = dut.m_axis_egress_tdata
        self.tkeep = dut.m_axis_egress_tkeep
        self.tlast = dut.m_axis_egress_tlast
        self.tready = Driver(dut.m_axis_egress_tready)
        self.rng = np.random.default_rng(seed)
        self.backpressure = backpressure
        self.hold = False
        self.flush_enabled = True
        self.packets = []
        self.cut_packets = []
        self.ready_low = 0
        self.last_activity = 0
        self._beats = []
        self._bytes = bytearray()
        self._pending = None
        self._ready_now = 0

    def set_backpressure(self, probability):
        self.backpressure = probability

    def reset(self):
        """Reset of the slave: a packet in progress is kept aside as cut."""
        if self._beats:
            self.cut_packets.append(Packet(bytes(self._bytes), self._beats,
                                           self.env.epoch, cut=True))
        self._beats = []
        self._bytes = bytearray()
        self._pending = None

    def drive(self, cycle):
        if self.env.in_reset or self.hold:
            ready = 0
        elif self.backpressure <= 0.0:
            ready = 1
        else:
            ready = int(self.rng.random() >= self.backpressure)
        self._ready_now = ready
        if not ready:
            self.ready_low += 1
        self.tready.set(ready)

    def sample(self, cycle):
        if self.env.in_reset:
            return
        valid = read_bit(self.tvalid)
        if valid is None:
            self.env.violation(f"cycle {cycle}: egress TVALID is X")
            return
        pending = self._pending
        if not valid:
            if pending is not None:
                self.env.violation(f"cycle {cycle}: egress TVALID dropped before the "
                                   "beat was taken")
            self._pending = None
            return

        self.last_activity = cycle
        data, keep, last = read_int(self.tdata), read_int(self.tkeep), read_bit(self.tlast)
        if data is None or keep is None or last is None:
            self.env.violation(f"cycle {cycle}: egress TDATA, TKEEP or TLAST has X "
                               "while TVALID is high")
            data, keep, last = data or 0, keep or 0, last or 0
        if pending is not None:
            valid_cycle = pending[0]
            if (data, keep, last) != pending[1:]:
                self.env.violation(f"cycle {cycle}: egress beat changed while TREADY "
                                   f"was low (keep {pending[2]:#x} -> {keep:#x}, last "
                                   f"{pending[3]} -> {last})")
        else:
            valid_cycle = cycle

        if not self._ready_now:
            self._pending = (valid_cycle, data, keep, last)
            return
        self._pending = None
        self._take(cycle, valid_cycle, data, keep, last)

    def _take(self, cycle, valid_cycle, data, keep, last):
        count = bin(keep).count("1")
        if keep == 0 or keep & (keep + 1):
            self.env.violation(f"cycle {cycle}: egress TKEEP {keep:#010x} is not "
                               "contiguous from byte 0")
        raw = data.to_bytes(EGRESS_BYTES, "little")
        payload = bytes(raw[b] for b in range(EGRESS_BYTES) if (keep >> b) & 1)
        if count < EGRESS_BYTES and not last and not self.flush_enabled:
            self.env.violation(f"cycle {cycle}: partial egress beat of {count} bytes "
                               "without TLAST while the flush is disabled")
        beat = EgressBeat(payload, keep, bool(last), valid_cycle, cycle)
        self._beats.append(beat)
        self._bytes += payload
        if last:
            self.packets.append(Packet(bytes(self._bytes), self._beats, self.env.epoch))
            self._beats = []
            self._bytes = bytearray()

    @property
    def in_packet(self):
        return bool(self._beats) or self._pending is not None
