# =============================================================================
# bfw_agents.py : applicator weight source and output sink
# =============================================================================

from dataclasses import dataclass

import numpy as np

from model.bfw_model import OutBeat

from .axis import _Source
from .signals import Driver, read_bit, read_int


# =============================================================================
# Weight port
# =============================================================================

@dataclass
class WeightItem:
    tdata: int
    tuser: int
    tlast: int
    gap: int = 0


class WeightSource(_Source):
    def __init__(self, env, dut):
        super().__init__(env, dut.s_axis_bfw_tvalid, dut.s_axis_bfw_tready)
        self.tdata = Driver(dut.s_axis_bfw_tdata)
        self.tuser = Driver(dut.s_axis_bfw_tuser)
        self.tlast = Driver(dut.s_axis_bfw_tlast)

    def _present(self, item):
        self.tdata.set(item.tdata)
        self.tuser.set(item.tuser)
        self.tlast.set(item.tlast)


# =============================================================================
# Output sink
# =============================================================================

class OutputSink:
    """Slave of the antenna output with seeded random TREADY. Records every
    beat taken and checks that a presented beat stays valid and stable
    until it is taken."""

    def __init__(self, env, dut, backpressure=0.0, seed=1):
        self.env = env
        self.tvalid = dut.m_axis_out_tvalid
        self.tdata = dut.m_axis_out_tdata
        self.tuser = dut.m_axis_out_tuser
        self.tlast = dut.m_axis_out_tlast
        self.tready = Driver(dut.m_axis_out_tready)
        self.rng = np.random.default_rng(seed)
        self.backpressure = backpressure
        self.hold = False
        self.beats = []
        self.cut = []
        self.last_activity = 0
        self._pending = None
        self._ready_now = 0

    def set_backpressure(self, probability):
        self.backpressure = probability

    @property
    def waiting(self):
        return self._pending is not None

    def reset(self):
        if self._pending is not None:
            self.cut.append(self._pending)
        self._pending = None

    def drive(self, cycle):
        if self.env.in_reset or self.hold:
            ready = 0
        elif self.backpressure <= 0.0:
            ready = 1
        else:
            ready = int(self.rng.random() >= self.backpressure)
        self._ready_now = ready
        self.tready.set(ready)

    def sample(self, cycle):
        if self.env.in_reset:
            return
        valid = read_bit(self.tvalid)
        if valid is None:
            self.env.violation(f"cycle {cycle}: m_axis_out_tvalid is X")
            return
        pending = self._pending
        if not valid:
            if pending is not None:
                self.env.violation(f"cycle {cycle}: m_axis_out_tvalid dropped before the "
                                   "beat was taken")
            self._pending = None
            return

        self.last_activity = cycle
        data, user, last = read_int(self.tdata), read_int(self.tuser), read_bit(self.tlast)
        if data is None or user is None or last is None:
            self.env.violation(f"cycle {cycle}: output TDATA, TUSER or TLAST has X while "
                               "TVALID is high")
            data, user, last = data or 0, user or 0, last or 0
        if pending is not None:
            if (data, user, last) != (pending.tdata, pending.tuser, pending.tlast):
                self.env.violation(f"cycle {cycle}: output beat changed while TREADY was low")
            beat = OutBeat(data, user, last, pending.valid_cycle, cycle, self.env.epoch)
        else:
            beat = OutBeat(data, user, last, cycle, cycle, self.env.epoch)
        if not self._ready_now:
            self._pending = beat
            return
        self._pending = None
        self.beats.append(beat)
