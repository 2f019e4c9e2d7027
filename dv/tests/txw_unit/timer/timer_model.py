"""Cycle model of the scheduler's timer, written from the specification."""

from dataclasses import dataclass, replace
from typing import NamedTuple

SYMBOLS = 14
SLOTS = 2
SUBFRAMES = 10


@dataclass(frozen=True)
class TimerConfig:
    sym0_cycles: int = 20
    sym_cycles: int = 16
    frames_per_second: int = 4
    sfn_frames: int = 16
    sync_stages: int = 2

    @property
    def slot(self):
        return self.sym0_cycles + (SYMBOLS - 1) * self.sym_cycles

    @property
    def frame(self):
        return self.slot * SLOTS * SUBFRAMES

    @property
    def second(self):
        return self.frame * self.frames_per_second

    @property
    def period(self):
        return self.frame * self.sfn_frames

    @property
    def latency(self):
        return 4 + self.sync_stages

    def symbol_start(self, symbol):
        return 0 if symbol == 0 else self.sym0_cycles + (symbol - 1) * self.sym_cycles

    def split(self, now):
        """Frame, subframe, slot, symbol and cycle within the symbol."""
        frame, rest = divmod(now, self.frame)
        subframe, rest = divmod(rest, SLOTS * self.slot)
        slot, rest = divmod(rest, self.slot)
        if rest < self.sym0_cycles:
            return frame, subframe, slot, 0, rest
        symbol, cycle = divmod(rest - self.sym0_cycles, self.sym_cycles)
        return frame, subframe, slot, symbol + 1, cycle

    def frame_of(self, seconds, offset):
        return ((seconds & 0x3FF) * self.frames_per_second + offset) % self.sfn_frames

    def fold(self, value):
        """Value mod P as a signed number in [-P/2, P/2)."""
        value %= self.period
        return value - self.period if value >= self.period // 2 else value


@dataclass(frozen=True)
class Inputs:
    rst_n: int = 1
    pps: int = 0
    tai_seconds: int = 0
    pps_delay: int = 0
    frame_offset: int = 0
    pps_tolerance: int = 1

    def but(self, **changes):
        return replace(self, **changes)


class Outputs(NamedTuple):
    """Outputs of one cycle; error is None while error_valid is low."""

    locked: int
    holdover: int
    flush: int
    now: int
    frame: int
    subframe: int
    slot: int
    symbol: int
    time_jump: int
    missing_pps: int
    error_valid: int
    error: int
    sym_tick: int
    time_valid: int


class TimerModel:
    """Expected outputs of each cycle.

    Cycle c is the clock period after rising edge c. `outputs` gives cycle
    c from the RESYNC of that cycle, and `advance` takes the inputs that
    edge c + 1 samples (a low rst_n there leaves every state in reset).
    """

    def __init__(self, cfg=TimerConfig()):
        self.cfg = cfg
        self.cycle = 0
        self.edges = []
        self.alignments = []
        self._reset()

    def _reset(self):
        self.now = 0
        self.locked = False
        self.holdover = False
        self.last_sample = 1
        self.detections = []
        self.pending = None
        self.last_alignment = None
        self.aligned = False
        self.jumped = False
        self.missing = False
        self.error = 0

    # -- outputs of the current cycle -----------------------------------------

    def outputs(self, resync):
        locked = self.locked and not resync
        frame, subframe, slot, symbol, cycle = self.cfg.split(self.now)
        result = Outputs(
            locked=int(locked),
            holdover=int(self.holdover and not resync),
            flush=int(self.jumped or resync),
            now=self.now,
            frame=frame,
            subframe=subframe,
            slot=slot,
            symbol=symbol,
            time_jump=int(self.jumped and not resync),
            missing_pps=int(self.missing and not resync),
            error_valid=int(self.aligned and not resync),
            error=self.error if self.aligned and not resync else None,
            sym_tick=int(locked and cycle == 0),
            time_valid=int(locked),
        )
        if resync:
            self.locked = False
            self.holdover = False
        return result

    # -- the clock edge that ends the current cycle -----------------------------

    def advance(self, inputs):
        self.cycle += 1
        if not inputs.rst_n:
            self._reset()
            return
        cfg = self.cfg
        cycle = self.cycle

        # Edge E: the first synchronizer flop samples high after a low
        if inputs.pps and not self.last_sample:
            self.edges.append(cycle)
            self.detections.append(cycle + cfg.sync_stages - 1)
        self.last_sample = inputs.pps

        # An edge detected in the cycle that ends here replaces any alignment
        # that has not happened yet
        if cycle - 1 in self.detections:
            self.detections.remove(cycle - 1)
            edge = cycle - cfg.sync_stages
            align = edge + cfg.latency + inputs.pps_delay
            frame = cfg.frame_of(inputs.tai_seconds, inputs.frame_offset)
            self.pending = (align, frame)

        self.aligned = self.jumped = self.missing = False
        running = (self.now + 1) % cfg.period
        tolerance = inputs.pps_tolerance

        if self.pending is not None and self.pending[0] == cycle:
            frame = self.pending[1]
            self.pending = None
            self.aligned = True
            load = frame * cfg.frame
            if not self.locked:
                self.now = load
                self.locked = True
                self.error = 0
            else:
                self.error = cfg.fold(running - load)
                if abs(self.error) > tolerance:
                    self.now = load
                    self.jumped = True
                else:
                    self.now = running
            self.holdover = False
            self.last_alignment = cycle
            self.alignments.append(cycle)
        else:
            self.now = running
            if (self.locked and not self.holdover
                    and cycle >= self.last_alignment + cfg.second + tolerance + 1):
                self.holdover = True
                self.missing = True
