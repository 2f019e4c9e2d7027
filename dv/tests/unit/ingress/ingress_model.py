"""Reference model of the ingress framing rules.

The model takes the descriptors and sample beats in the order the ingress
accepted them and returns the beats it must send, in order, with the error
counts. Waiting (for a descriptor, for credit or for the global enable) never
changes the outcome, so time is not modelled.
"""

from collections import deque
from dataclasses import dataclass, field

NUM_STREAMS = 16
PRB_LIMIT = 273
TAG_MOD = 16
SEQ_MOD = 1024
BEAT_COMPS = 12

ERRORS = (
    "invalid_desc",
    "disabled_sec",
    "short_sec",
    "long_sec",
    "unmarked_beat",
    "orphan_desc",
    "orphan_sec",
)


@dataclass
class Desc:
    stream: int
    start_prb: int
    prb_count: int
    mask: int
    qam_bits: int
    step: int
    recip: int
    tag: int

    def pack(self) -> int:
        return (
            (self.stream & 0xF)
            | (self.start_prb & 0x1FF) << 4
            | (self.prb_count & 0x1FF) << 13
            | (self.mask & 0x7F) << 22
            | (self.qam_bits & 0x7) << 29
            | (self.step & 0xFFFF) << 32
            | (self.tag & 0xF) << 48
            | (self.recip & 0x1FFFF) << 64
        )

    def invalid(self) -> bool:
        if self.start_prb + self.prb_count > PRB_LIMIT:
            return True
        if self.mask & 1 and (not 1 <= self.qam_bits <= 5 or self.step == 0):
            return True
        return False


@dataclass
class Beat:
    comps: tuple
    mark: bool = False
    tag: int = 0
    last: bool = False

    def data(self) -> int:
        value = 0
        for j, comp in enumerate(self.comps):
            value |= (comp & 0xFFFF) << (16 * j)
        return value

    def user(self) -> int:
        return int(self.mark) | (self.tag & 0xF) << 1


@dataclass
class OutBeat:
    stream: int
    start_prb: int
    prb_count: int
    mask: int
    qam_bits: int
    step: int
    recip: int
    budget: int
    seq: int
    sec_first: bool
    sec_last: bool
    beat_b: bool
    comps: tuple


@dataclass
class Ctrl:
    stream_enable: list = field(default_factory=lambda: [True] * NUM_STREAMS)
    stream_budget: list = field(default_factory=lambda: [12] * NUM_STREAMS)


ZERO_COMPS = (0,) * BEAT_COMPS


class IngressModel:
    """Framing of one run between resets."""

    def __init__(self, ctrl: Ctrl, ctrl_changes=None):
        self.ctrl = ctrl
        self.ctrl_changes = dict(ctrl_changes or {})
        self.queue = deque()
        self.seq = [0] * NUM_STREAMS
        self.errors = dict.fromkeys(ERRORS, 0)
        self.out = []
        self.state = "idle"
        self.sec = None
        self.prb = 0
        self.phase_b = False
        self.stuck = False

    # -- helpers -------------------------------------------------------------

    def _drop_zero_heads(self):
        while self.queue and self.queue[0].prb_count == 0:
            self.queue.popleft()
            self.errors["invalid_desc"] += 1

    def _emit(self, comps):
        desc, budget, seq = self.sec
        self.out.append(
            OutBeat(
                stream=desc.stream,
                start_prb=desc.start_prb,
                prb_count=desc.prb_count,
                mask=desc.mask,
                qam_bits=desc.qam_bits,
                step=desc.step,
                recip=desc.recip,
                budget=budget,
                seq=seq,
                sec_first=self.prb == 0,
                sec_last=self.prb == desc.prb_count - 1,
                beat_b=self.phase_b,
                comps=tuple(comps),
            )
        )
        if self.phase_b:
            self.prb += 1
        self.phase_b = not self.phase_b

    def _section_done(self):
        return self.prb == self.sec[0].prb_count

    def _zero_fill(self):
        while not self._section_done():
            self._emit(ZERO_COMPS)
        self.state = "idle"

    # -- one accepted beat ---------------------------------------------------

    def _join(self, beat: Beat) -> bool:
        """Pairs a marked beat with the queue head; False when it must wait."""
        while True:
            self._drop_zero_heads()
            if not self.queue:
                return False
            head = self.queue[0]
            diff = (beat.tag - head.tag) % TAG_MOD
            if diff == 0:
                self.queue.popleft()
                if head.invalid():
                    self.errors["invalid_desc"] += 1
                    self.state = "idle" if beat.last else "discard"
                elif not self.ctrl.stream_enable[head.stream]:
                    self.errors["disabled_sec"] += 1
                    self.state = "idle" if beat.last else "discard"
                else:
                    budget = self.ctrl.stream_budget[head.stream]
                    self.sec = (head, budget, self.seq[head.stream])
                    self.seq[head.stream] = (self.seq[head.stream] + 1) % SEQ_MOD
                    self.prb = 0
                    self.phase_b = False
                    self._emit(beat.comps)
                    self.state = "section"
                    if beat.last:
                        self.errors["short_sec"] += 1
                        self._zero_fill()
                return True
            if diff < 8:
                self.queue.popleft()
                self.errors["orphan_desc"] += 1
                continue
            self.errors["orphan_sec"] += 1
            self.state = "idle" if beat.last else "discard"
            return True

    def _beat(self, beat: Beat) -> bool:
        if self.state == "section":
            if beat.mark:
                self.errors["short_sec"] += 1
                self._zero_fill()
            else:
                self._emit(beat.comps)
                if self._section_done():
                    if beat.last:
                        self.state = "idle"
                    else:
                        self.errors["long_sec"] += 1
                        self.state = "discard"
                elif beat.last:
                    self.errors["short_sec"] += 1
                    self._zero_fill()
                return True
        if not beat.mark:
            if self.state == "idle":
                self.errors["unmarked_beat"] += 1
            elif beat.last:
                self.state = "idle"
            return True
        return self._join(beat)

    # -- whole run -----------------------------------------------------------

    def run(self, descs, beats):
        """Processes every accepted descriptor and beat, returns self."""
        self.queue.extend(descs)
        for index, beat in enumerate(beats):
            if index in self.ctrl_changes:
                self.ctrl = self.ctrl_changes[index]
            if not self._beat(beat):
                self.stuck = True
                break
        self._drop_zero_heads()
        return self


def reserve_beats(first: bool, last: bool) -> int:
    """Egress FIFO beats reserved for a PRB by its place in the section."""
    if first and not last:
        return 1
    if last and not first:
        return 3
    return 2
