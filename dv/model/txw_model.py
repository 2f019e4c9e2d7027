# =============================================================================
# txw_model.py : transmit-window scheduler reference model
# =============================================================================

import bisect
from dataclasses import dataclass
from typing import NamedTuple, Optional

import numpy as np

# =============================================================================
# Sizes
# =============================================================================

SYMBOLS      = 14
SLOTS        = 2
SUBFRAMES    = 10
MAX_CLASSES  = 4
SYNC_FIXED   = 4

PAYLOAD_BITS  = 96
FRAME_SHIFT   = 96
SUBFRAME_SHIFT = 106
SLOT_SHIFT    = 110
SYMBOL_SHIFT  = 112
CLASS_SHIFT   = 116
RESERVED_SHIFT = 118

# Requests of a class must not be in the intake when its advances or enable
# change, and the intake is taken to hold a request for at most this long.
INTAKE_GUARD = 8

# A request is taken to be in its queue this long after its transfer, and the
# release pipeline to decide no earlier than this before a presentation.
INTAKE_BOUND    = 8
DECISION_MARGIN = 16

# Exact-cycle bounds of the release rules
OPENING_QUIET  = 16
LATE_ENTRY     = 8
IDLE_WINDOW    = 4
FLUSH_COUNT    = 8

NEVER = 1 << 62

# =============================================================================
# Register map
# =============================================================================

ID            = 0x000
VERSION       = 0x004
CTRL          = 0x008
STATUS        = 0x00C
IRQ_ENABLE    = 0x010
PPS_DELAY     = 0x014
FRAME_OFFSET  = 0x018
PPS_TOLERANCE = 0x01C
PPS_ERROR     = 0x020
TIME_LO       = 0x024
TIME_HI       = 0x028
INFO          = 0x02C
DROP_INVALID  = 0x030
DROP_ORDER    = 0x034
DROP_UNLOCKED = 0x038

CLASS_BASE    = 0x100
CLASS_STRIDE  = 32
OPEN_ADVANCE  = 0x00
CLOSE_ADVANCE = 0x04
CLASS_CFG     = 0x08
LEVEL         = 0x0C
RELEASED      = 0x10
RELEASED_LATE = 0x14
DROPPED_LATE  = 0x18
FLUSHED       = 0x1C

ID_VALUE      = 0x54585731
VERSION_VALUE = 0x00010000

CTRL_ENABLE      = 1 << 0
CTRL_RESYNC      = 1 << 1
CTRL_FLUSH       = 1 << 2
CTRL_STATS_CLEAR = 1 << 3

STATUS_LOCKED      = 1 << 0
STATUS_HOLDOVER    = 1 << 1
STATUS_IDLE        = 1 << 2
STATUS_INVALID     = 1 << 8
STATUS_ORDER       = 1 << 9
STATUS_UNLOCKED    = 1 << 10
STATUS_LATE        = 1 << 11
STATUS_TIME_JUMP   = 1 << 12
STATUS_MISSING_PPS = 1 << 13
STATUS_STICKY      = 0x3F00

CFG_ENABLE    = 1 << 0
CFG_LATE_SEND = 1 << 1

COUNTER_NAMES = ("released", "released_late", "dropped_late", "flushed")
COUNTER_OFFSETS = (RELEASED, RELEASED_LATE, DROPPED_LATE, FLUSHED)
GLOBAL_COUNTERS = {"invalid": DROP_INVALID, "order": DROP_ORDER,
                   "unlocked": DROP_UNLOCKED}
STICKY_BITS = {"invalid": STATUS_INVALID, "order": STATUS_ORDER,
               "unlocked": STATUS_UNLOCKED, "late": STATUS_LATE,
               "time_jump": STATUS_TIME_JUMP, "missing_pps": STATUS_MISSING_PPS}


def class_reg(window_class, offset):
    """Byte address of a per-class register."""
    return CLASS_BASE + CLASS_STRIDE * window_class + offset


# =============================================================================
# Configuration
# =============================================================================

class TimeFields(NamedTuple):
    frame: int
    subframe: int
    slot: int
    symbol: int
    cycle: int


@dataclass(frozen=True)
class TxwConfig:
    """The CFG parameter, field for field as fhc_txw_cfg_t, with the derived
    periods (slot S, frame F, second, period P)."""

    sym0_cycles: int = 13344
    sym_cycles: int = 13152
    frames_per_second: int = 100
    sfn_frames: int = 1024
    num_classes: int = 4
    queue_depth: int = 64
    sync_stages: int = 2
    enable_reset: int = 1
    class_enable_reset: int = 1
    pps_delay_reset: int = 0
    frame_offset_reset: int = 0
    pps_tolerance_reset: int = 1
    open_advance_reset: int = 0
    close_advance_reset: int = 0

    # =========================================================================
    # Periods
    # =========================================================================

    @property
    def slot(self):
        return self.sym0_cycles + (SYMBOLS - 1) * self.sym_cycles

    @property
    def subframe(self):
        return SLOTS * self.slot

    @property
    def frame(self):
        return SUBFRAMES * self.subframe

    @property
    def second(self):
        return self.frame * self.frames_per_second

    @property
    def period(self):
        return self.frame * self.sfn_frames

    @property
    def half(self):
        return self.period // 2

    @property
    def pps_latency(self):
        return SYNC_FIXED + self.sync_stages

    def symbol_start(self, symbol):
        """SYMBOL_START[symbol], the first cycle of a symbol within its slot."""
        if not 0 <= symbol < SYMBOLS:
            raise ValueError(f"symbol {symbol} out of range")
        return 0 if symbol == 0 else self.sym0_cycles + (symbol - 1) * self.sym_cycles

    def target(self, frame, subframe, slot, symbol):
        """Linear target time t of a symbol."""
        return (frame * self.frame + subframe * self.subframe + slot * self.slot
                + self.symbol_start(symbol))

    def frame_start(self, seconds, frame_offset):
        """Frame N loaded at an alignment for a seconds value."""
        low = seconds & 0x3FF
        return (low * self.frames_per_second + frame_offset) % self.sfn_frames

    def time_fields(self, now):
        """Hierarchical time of a linear time."""
        frame, rest = divmod(now, self.frame)
        subframe, rest = divmod(rest, self.subframe)
        slot, rest = divmod(rest, self.slot)
        if rest < self.sym0_cycles:
            return TimeFields(frame, subframe, slot, 0, rest)
        symbol, cycle = divmod(rest - self.sym0_cycles, self.sym_cycles)
        return TimeFields(frame, subframe, slot, symbol + 1, cycle)

    def time_fields_array(self, now):
        """time_fields for an array of linear times."""
        now = np.asarray(now, dtype=np.int64)
        frame, rest = np.divmod(now, self.frame)
        subframe, rest = np.divmod(rest, self.subframe)
        slot, rest = np.divmod(rest, self.slot)
        long_symbol = rest < self.sym0_cycles
        symbol, cycle = np.divmod(rest - self.sym0_cycles, self.sym_cycles)
        symbol = np.where(long_symbol, 0, symbol + 1)
        cycle = np.where(long_symbol, rest, cycle)
        return TimeFields(frame, subframe, slot, symbol, cycle)

    # =========================================================================
    # Modular time
    # =========================================================================

    def reached(self, now, time):
        """Whether time has been reached at now, within half a period."""
        return (now - time) % self.period < self.half

    def passed(self, now, time):
        return self.reached(now, time) and now != time

    def earlier(self, first, second):
        """Whether first is earlier than second, within half a period."""
        return 1 <= (second - first) % self.period <= self.half - 1

    def fold(self, difference):
        """Signed value in -P/2 to P/2 - 1 of a difference modulo P."""
        value = difference % self.period
        return value - self.period if value >= self.half else value


TxwConfig.DEFAULT = TxwConfig()
TxwConfig.SCALED = TxwConfig(sym0_cycles=20, sym_cycles=16, frames_per_second=4,
                             sfn_frames=16)


# =============================================================================
# Requests
# =============================================================================

@dataclass(frozen=True)
class TxwRequest:
    """One request beat and its fields."""

    payload: int
    frame: int
    subframe: int
    slot: int
    symbol: int
    window_class: int
    reserved: int = 0

    def pack(self):
        return ((self.payload & ((1 << PAYLOAD_BITS) - 1))
                | (self.frame & 0x3FF) << FRAME_SHIFT
                | (self.subframe & 0xF) << SUBFRAME_SHIFT
                | (self.slot & 0x3) << SLOT_SHIFT
                | (self.symbol & 0xF) << SYMBOL_SHIFT
                | (self.window_class & 0x3) << CLASS_SHIFT
                | (self.reserved & 0x3FF) << RESERVED_SHIFT)

    @staticmethod
    def unpack(tdata):
        return TxwRequest(payload=tdata & ((1 << PAYLOAD_BITS) - 1),
                          frame=(tdata >> FRAME_SHIFT) & 0x3FF,
                          subframe=(tdata >> SUBFRAME_SHIFT) & 0xF,
                          slot=(tdata >> SLOT_SHIFT) & 0x3,
                          symbol=(tdata >> SYMBOL_SHIFT) & 0xF,
                          window_class=(tdata >> CLASS_SHIFT) & 0x3,
                          reserved=(tdata >> RESERVED_SHIFT) & 0x3FF)

    def fields_valid(self, cfg):
        """Field validity, less the class enable."""
        return (self.frame < cfg.sfn_frames and self.subframe < SUBFRAMES
                and self.slot < SLOTS and self.symbol < SYMBOLS
                and self.window_class < cfg.num_classes)

    def target(self, cfg):
        return cfg.target(self.frame, self.subframe, self.slot, self.symbol)


def request_for_time(cfg, target, window_class, payload, reserved=0):
    """Request whose target time is the symbol start at target."""
    fields = cfg.time_fields(target % cfg.period)
    if fields.cycle:
        raise ValueError(f"{target} is not a symbol start")
    return TxwRequest(payload, fields.frame, fields.subframe, fields.slot, fields.symbol,
                      window_class, reserved)


# =============================================================================
# Register map description
# =============================================================================

@dataclass(frozen=True)
class RegisterSpec:
    name: str
    access: str          # "RO", "RW" or "W1C"
    writable: int        # bits a write changes and a read returns
    reset: Optional[int]  # None where the value is not fixed by reset


def register_map(cfg):
    """Every mapped register for a configuration."""
    regs = {
        ID:            RegisterSpec("ID", "RO", 0, ID_VALUE),
        VERSION:       RegisterSpec("VERSION", "RO", 0, VERSION_VALUE),
        CTRL:          RegisterSpec("CTRL", "RW", CTRL_ENABLE, cfg.enable_reset & 1),
        STATUS:        RegisterSpec("STATUS", "W1C", 0, STATUS_IDLE),
        IRQ_ENABLE:    RegisterSpec("IRQ_ENABLE", "RW", STATUS_STICKY, 0),
        PPS_DELAY:     RegisterSpec("PPS_DELAY", "RW", 0xFFFFFFFF, cfg.pps_delay_reset),
        FRAME_OFFSET:  RegisterSpec("FRAME_OFFSET", "RW", 0x3FF, cfg.frame_offset_reset),
        PPS_TOLERANCE: RegisterSpec("PPS_TOLERANCE", "RW", 0xFFFFFFFF,
                                    cfg.pps_tolerance_reset),
        PPS_ERROR:     RegisterSpec("PPS_ERROR", "RO", 0, 0),
        TIME_LO:       RegisterSpec("TIME_LO", "RO", 0, None),
        TIME_HI:       RegisterSpec("TIME_HI", "RO", 0, None),
        INFO:          RegisterSpec("INFO", "RO", 0,
                                    (cfg.num_classes & 0xFF) | (cfg.queue_depth & 0xFFFF) << 8),
        DROP_INVALID:  RegisterSpec("DROP_INVALID", "RO", 0, 0),
        DROP_ORDER:    RegisterSpec("DROP_ORDER", "RO", 0, 0),
        DROP_UNLOCKED: RegisterSpec("DROP_UNLOCKED", "RO", 0, 0),
    }
    for n in range(cfg.num_classes):
        regs[class_reg(n, OPEN_ADVANCE)] = RegisterSpec(f"OPEN_ADVANCE[{n}]", "RW",
                                                        0xFFFFFFFF, cfg.open_advance_reset)
        regs[class_reg(n, CLOSE_ADVANCE)] = RegisterSpec(f"CLOSE_ADVANCE[{n}]", "RW",
                                                         0xFFFFFFFF, cfg.close_advance_reset)
        regs[class_reg(n, CLASS_CFG)] = RegisterSpec(f"CLASS_CFG[{n}]", "RW", 0x3,
                                                     cfg.class_enable_reset & 1)
        regs[class_reg(n, LEVEL)] = RegisterSpec(f"LEVEL[{n}]", "RO", 0, 0)
        for name, offset in zip(COUNTER_NAMES, COUNTER_OFFSETS):
            regs[class_reg(n, offset)] = RegisterSpec(f"{name.upper()}[{n}]", "RO", 0, 0)
    return regs


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if (strb >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


# =============================================================================
# Register fields over time
# =============================================================================

class Timeline:
    """A value as a step function of the cycle."""

    def __init__(self, value):
        self.starts = [-NEVER]
        self.values = [value]

    def set(self, cycle, value):
        if value == self.values[-1]:
            return
        if self.starts[-1] == cycle:
            self.values[-1] = value
        else:
            self.starts.append(cycle)
            self.values.append(value)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.starts, cycle) - 1]

    def values_in(self, first, last):
        """Every value held in the cycles first to last."""
        low = bisect.bisect_right(self.starts, first) - 1
        high = bisect.bisect_right(self.starts, last) - 1
        return self.values[low:high + 1]

    def always(self, first, last):
        return all(self.values_in(first, last))

    def ever(self, first, last):
        return any(self.values_in(first, last))

    def changes(self):
        return list(zip(self.starts[1:], self.values[1:]))

    def array(self, length):
        out = np.zeros(length, dtype=bool)
        for index, start in enumerate(self.starts):
            end = self.starts[index + 1] if index + 1 < len(self.starts) else length
            out[max(start, 0):max(min(end, length), 0)] = bool(self.values[index])
        return out


@dataclass(frozen=True)
class RegisterWrite:
    """A completed APB write, stamped with its effect cycle."""
    cycle: int
    offset: int
    data: int
    strb: int = 0xF


@dataclass(frozen=True)
class ResetSpan:
    """rst_n is low from cycle start to cycle release; the first cycle after
    the reset is release + 1."""
    start: int
    release: int


class TxwRegisters:
    """The register fields over time, replayed from the writes
    and resets that the testbench logged. Pulses (RESYNC, FLUSH,
    STATS_CLEAR) and W1C writes are kept as cycle lists."""

    FIELDS = ("enable", "irq_enable", "pps_delay", "frame_offset", "pps_tolerance")
    CLASS_FIELDS = ("open_advance", "close_advance", "class_enable", "late_send")

    def __init__(self, cfg, writes, resets):
        self.cfg = cfg
        self.writes = sorted(writes, key=lambda write: write.cycle)
        self.resets = sorted(resets, key=lambda span: span.start)
        self.resyncs = []
        self.flushes = []
        self.stats_clears = []
        self.status_clears = []
        self.class_writes = [[] for _ in range(cfg.num_classes)]
        self.fields = {name: Timeline(value) for name, value in self._reset_fields().items()}
        self.raw = {}
        self._replay()

    def _reset_fields(self):
        cfg = self.cfg
        values = {"enable": cfg.enable_reset & 1, "irq_enable": 0,
                  "pps_delay": cfg.pps_delay_reset & 0xFFFFFFFF,
                  "frame_offset": cfg.frame_offset_reset & 0x3FF,
                  "pps_tolerance": cfg.pps_tolerance_reset & 0xFFFFFFFF}
        for n in range(cfg.num_classes):
            values[f"open_advance{n}"] = cfg.open_advance_reset & 0xFFFFFFFF
            values[f"close_advance{n}"] = cfg.close_advance_reset & 0xFFFFFFFF
            values[f"class_enable{n}"] = cfg.class_enable_reset & 1
            values[f"late_send{n}"] = 0
        return values

    def _reset_raw(self):
        spec = register_map(self.cfg)
        return {offset: reg.reset for offset, reg in spec.items() if reg.access == "RW"}

    def _replay(self):
        events = [(span.start, 0, span) for span in self.resets]
        events += [(write.cycle, 1, write) for write in self.writes]
        events.sort(key=lambda item: (item[0], item[1]))
        self.raw = self._reset_raw()
        reset_values = self._reset_fields()
        for cycle, kind, item in events:
            if kind == 0:
                self.raw = self._reset_raw()
                for name, value in reset_values.items():
                    self.fields[name].set(cycle, value)
            else:
                self._apply(item)

    def _apply(self, write):
        offset = write.offset & 0xFFC
        cycle = write.cycle
        mask = strobe_mask(write.strb)
        data = write.data & mask
        if offset == STATUS:
            if data & STATUS_STICKY:
                self.status_clears.append((cycle, data & STATUS_STICKY))
            return
        if offset not in self.raw:
            return
        value = (self.raw[offset] & ~mask) | data
        self.raw[offset] = value
        fields = self.fields
        if offset == CTRL:
            fields["enable"].set(cycle, value & CTRL_ENABLE)
            if write.strb & 1:
                if data & CTRL_RESYNC:
                    self.resyncs.append(cycle)
                if data & CTRL_FLUSH:
                    self.flushes.append(cycle)
                if data & CTRL_STATS_CLEAR:
                    self.stats_clears.append(cycle)
            self.raw[offset] = value & CTRL_ENABLE
        elif offset == IRQ_ENABLE:
            fields["irq_enable"].set(cycle, value & STATUS_STICKY)
        elif offset == PPS_DELAY:
            fields["pps_delay"].set(cycle, value)
        elif offset == FRAME_OFFSET:
            fields["frame_offset"].set(cycle, value & 0x3FF)
        elif offset == PPS_TOLERANCE:
            fields["pps_tolerance"].set(cycle, value)
        else:
            n, register = divmod(offset - CLASS_BASE, CLASS_STRIDE)
            if register == OPEN_ADVANCE:
                fields[f"open_advance{n}"].set(cycle, value)
            elif register == CLOSE_ADVANCE:
                fields[f"close_advance{n}"].set(cycle, value)
            elif register == CLASS_CFG:
                fields[f"class_enable{n}"].set(cycle, value & CFG_ENABLE)
                fields[f"late_send{n}"].set(cycle, (value & CFG_LATE_SEND) >> 1)
            self.class_writes[n].append(cycle)

    # =========================================================================
    # Queries
    # =========================================================================

    def value(self, name, cycle, window_class=None):
        key = name if window_class is None else f"{name}{window_class}"
        return self.fields[key].at(cycle)

    def timeline(self, name, window_class=None):
        return self.fields[name if window_class is None else f"{name}{window_class}"]

    def in_reset(self, cycle):
        return any(span.start <= cycle <= span.release for span in self.resets)

    def epochs(self, end):
        """(first, last) cycles of every stretch between resets up to end."""
        spans = []
        for index, span in enumerate(self.resets):
            last = self.resets[index + 1].start - 1 if index + 1 < len(self.resets) else end
            spans.append((span.release + 1, last))
        return spans

    def epoch_of(self, cycle):
        for index, span in enumerate(self.resets):
            following = self.resets[index + 1].start if index + 1 < len(self.resets) else NEVER
            if span.release < cycle < following:
                return index
        return None

    def pulses(self, kind, first, last):
        cycles = {"flush": self.flushes, "resync": self.resyncs,
                  "stats_clear": self.stats_clears}[kind]
        return [cycle for cycle in cycles if first <= cycle <= last]


# =============================================================================
# PPS edges
# =============================================================================

@dataclass(frozen=True)
class PpsEdge:
    """PPS edge E, the first clock edge at which the first synchronizer flop
    samples pps high after it sampled it low, and the seconds value
    sampled for it."""
    edge: int
    seconds: int


def detect_pps_edges(cfg, pps_log, tai_log, resets):
    """Edges E from the pps input as driven. pps_log and tai_log hold (cycle,
    value) for each change, stamped with the cycle in which the new value is
    driven. A level driven in cycle k is first sampled by edge k + 1. A rise
    counts only when the first flop has sampled pps low after the reset."""
    tai = Timeline(0)
    for cycle, value in tai_log:
        tai.set(cycle, value)
    edges = []
    level = 0
    for cycle, value in sorted(pps_log):
        rising = value and not level
        level = value
        if not rising:
            continue
        span = None
        for candidate in resets:
            if candidate.start <= cycle + 1:
                span = candidate
        if span is None or cycle < span.release + 1:
            continue
        edge = cycle + 1
        seconds = tai.at(edge + cfg.sync_stages - 1)
        edges.append(PpsEdge(edge, seconds & 0xFFFFFFFF))
    return edges


# =============================================================================
# Time model
# =============================================================================

@dataclass
class Alignment:
    edge: int
    cycle: int
    seconds: int
    frame: int
    kind: str           # "lock", "absorb" or "jump"
    error: int


@dataclass
class Segment:
    """Cycles start to end - 1 run locked from now = origin at start."""
    start: int
    end: int
    origin: int


class TxwTimeModel:
    """Air-interface time from the logged PPS edges, register
    writes and resets.

    Cycle n is the clock cycle that starts at rising edge n. The model gives,
    for every cycle, LOCKED, now and HOLDOVER, and lists the alignment
    cycles, time jumps, flush cycles and holdover entries.

    The alignments take PPS_DELAY, FRAME_OFFSET and PPS_TOLERANCE from
    settings, which defaults to registers. A test passes another register
    set to take a write in the guarded cycles of an edge with its other
    value, while the holdover decisions keep the PPS_TOLERANCE of
    registers."""

    def __init__(self, cfg, registers, edges, end, settings=None):
        self.cfg = cfg
        self.registers = registers
        self.settings = registers if settings is None else settings
        self.end = end
        self.edges = sorted(edges, key=lambda item: item.edge)
        self.segments = []
        self.alignments = []
        self.cancelled = []
        self.time_jumps = []
        self.holdovers = []          # [entry, exit or None]
        self.lock_losses = []
        self._simulate()
        self.flushes = sorted(set(registers.flushes + registers.resyncs + self.time_jumps))
        self._starts = [segment.start for segment in self.segments]

    # =========================================================================
    # Alignment cycles
    # =========================================================================

    def _candidates(self):
        cfg = self.cfg
        registers = self.registers
        pending = []
        for edge in self.edges:
            delay = self.settings.value("pps_delay", edge.edge)
            cycle = edge.edge + cfg.pps_latency + delay
            pending.append((edge, cycle))
        kept = []
        for index, (edge, cycle) in enumerate(pending):
            if index + 1 < len(pending):
                detected = pending[index + 1][0].edge + cfg.sync_stages
                if detected < cycle:
                    self.cancelled.append((edge, "restarted"))
                    continue
            if any(edge.edge <= span.start <= cycle for span in registers.resets):
                self.cancelled.append((edge, "reset"))
                continue
            kept.append((edge, cycle))
        return kept

    def _simulate(self):
        registers = self.registers
        events = [(span.start, 0, span) for span in registers.resets]
        events += [(cycle, 1, None) for cycle in registers.resyncs]
        events += [(cycle, 2, edge) for edge, cycle in self._candidates()]
        events.sort(key=lambda item: (item[0], item[1]))

        resyncs = set(registers.resyncs)
        self._locked = False
        self._segment = None
        self._last_alignment = None
        self._in_holdover = False
        for cycle, kind, item in events:
            self._check_holdover(cycle, kind == 2)
            if kind == 0:
                self._unlock(cycle)
            elif kind == 1:
                self._unlock(cycle)
            elif cycle in resyncs:
                # A RESYNC in the alignment cycle wins, and the next alignment locks
                self.cancelled.append((item, "resync"))
            else:
                self._align(cycle, item)
        self._check_holdover(self.end + 1, False)
        if self._segment is not None:
            self._segment.end = NEVER
            self.segments.append(self._segment)
            self._segment = None

    def _unlock(self, cycle):
        if self._segment is not None:
            self._segment.end = cycle
            self.segments.append(self._segment)
            self._segment = None
            self.lock_losses.append(cycle)
        if self._in_holdover:
            self.holdovers[-1][1] = cycle
        self._locked = False
        self._in_holdover = False
        self._last_alignment = None

    def holdover_cycle(self, alignment):
        """First cycle c after an alignment cycle whose distance from it
        exceeds one second plus the PPS_TOLERANCE in force in cycle c - 2."""
        limit = alignment + self.cfg.second
        tolerance = self.registers.timeline("pps_tolerance")
        starts = tolerance.starts
        for index, value in enumerate(tolerance.values):
            first = max(starts[index], alignment - 1) + 2
            last = starts[index + 1] + 1 if index + 1 < len(starts) else NEVER
            cycle = max(first, limit + value + 1)
            if cycle <= last:
                return cycle
        return NEVER

    def _check_holdover(self, cycle, aligning):
        if not self._locked or self._in_holdover or self._last_alignment is None:
            return
        entry = self.holdover_cycle(self._last_alignment)
        if entry < cycle or (entry == cycle and not aligning):
            self.holdovers.append([entry, None])
            self._in_holdover = True

    def _align(self, cycle, edge):
        cfg = self.cfg
        offset = self.settings.value("frame_offset", cycle)
        frame = cfg.frame_start(edge.seconds, offset)
        loaded = frame * cfg.frame
        if not self._locked:
            self._segment = Segment(cycle, NEVER, loaded)
            self._locked = True
            self.alignments.append(Alignment(edge.edge, cycle, edge.seconds, frame, "lock", 0))
        else:
            running = (self._segment.origin + cycle - self._segment.start) % cfg.period
            error = cfg.fold(running - loaded)
            tolerance = self.settings.value("pps_tolerance", cycle)
            if abs(error) <= tolerance:
                kind = "absorb"
            else:
                kind = "jump"
                self._segment.end = cycle
                self.segments.append(self._segment)
                self._segment = Segment(cycle, NEVER, loaded)
                self.time_jumps.append(cycle)
            self.alignments.append(Alignment(edge.edge, cycle, edge.seconds, frame, kind, error))
        if self._in_holdover:
            self.holdovers[-1][1] = cycle
            self._in_holdover = False
        self._last_alignment = cycle

    # =========================================================================
    # Queries
    # =========================================================================

    def segment(self, cycle):
        index = bisect.bisect_right(self._starts, cycle) - 1
        if index < 0:
            return None
        segment = self.segments[index]
        return segment if cycle < segment.end else None

    def locked(self, cycle):
        return self.segment(cycle) is not None

    def now(self, cycle):
        """Linear time in a cycle, or None while LOCKED is clear."""
        segment = self.segment(cycle)
        if segment is None:
            return None
        return (segment.origin + cycle - segment.start) % self.cfg.period

    def fields(self, cycle):
        now = self.now(cycle)
        return None if now is None else self.cfg.time_fields(now)

    def holdover(self, cycle):
        return any(entry <= cycle and (leave is None or cycle < leave)
                   for entry, leave in self.holdovers)

    def alignment_before(self, cycle):
        """Latest alignment at or before a cycle in the same reset epoch."""
        epoch = self.registers.epoch_of(cycle)
        found = None
        for alignment in self.alignments:
            if alignment.cycle <= cycle and self.registers.epoch_of(alignment.cycle) == epoch:
                found = alignment
        return found

    def pps_error(self, cycle):
        alignment = self.alignment_before(cycle)
        return 0 if alignment is None else alignment.error & 0xFFFFFFFF

    def flushes_in(self, first, last):
        return [cycle for cycle in self.flushes if first <= cycle <= last]

    def first_cycle_at(self, time, start):
        """First cycle at or after start in which now equals time, with the
        first cycle of its locked stretch, or (None, None)."""
        period = self.cfg.period
        for segment in self.segments:
            if segment.end <= start:
                continue
            begin = max(segment.start, start)
            now = (segment.origin + begin - segment.start) % period
            cycle = begin + (time - now) % period
            if cycle < segment.end:
                return cycle, segment.start
        return None, None

    def first_reached(self, time, start, last=NEVER):
        """First locked cycle from start on in which time has been reached."""
        period = self.cfg.period
        for segment in self.segments:
            if segment.end <= start or segment.start > last:
                continue
            begin = max(segment.start, start)
            now = (segment.origin + begin - segment.start) % period
            if self.cfg.reached(now, time):
                cycle = begin
            else:
                cycle = begin + (time - now) % period
            if cycle < segment.end and cycle <= last:
                return cycle
        return None

    def first_passed(self, time, start, last=NEVER):
        """First locked cycle from start on in which time has passed."""
        return self.first_reached((time + 1) % self.cfg.period, start, last)

    def arrays(self, first, last):
        """LOCKED and now for the cycles first to last (now is -1 while
        LOCKED is clear)."""
        count = last - first + 1
        locked = np.zeros(count, dtype=bool)
        now = np.full(count, -1, dtype=np.int64)
        for segment in self.segments:
            low = max(segment.start, first)
            high = min(segment.end - 1, last)
            if low > high:
                continue
            cycles = np.arange(low, high + 1, dtype=np.int64)
            locked[low - first:high - first + 1] = True
            now[low - first:high - first + 1] = (segment.origin + cycles
                                                 - segment.start) % self.cfg.period
        return locked, now

    def expected_outputs(self, first, last):
        """time_valid, sym_tick and the time fields for cycles first to last."""
        locked, now = self.arrays(first, last)
        fields = self.cfg.time_fields_array(np.where(locked, now, 0))
        return {"time_valid": locked.astype(np.int64),
                "sym_tick": (locked & (fields.cycle == 0)).astype(np.int64),
                "time_frame": fields.frame, "time_subframe": fields.subframe,
                "time_slot": fields.slot, "time_symbol": fields.symbol,
                "locked": locked, "now": now}

    def check_outputs(self, observed, first, last, limit=12):
        """Compares the time outputs seen in cycles first to last (arrays
        indexed by cycle) with the model. Returns the mismatches."""
        expected = self.expected_outputs(first, last)
        locked = expected["locked"]
        errors = []
        bad = np.zeros(last - first + 1, dtype=bool)
        for name in ("time_valid", "sym_tick"):
            seen = np.asarray(observed[name][first:last + 1], dtype=np.int64)
            bad |= seen != expected[name]
        for name in ("time_frame", "time_subframe", "time_slot", "time_symbol"):
            seen = np.asarray(observed[name][first:last + 1], dtype=np.int64)
            bad |= locked & (seen != expected[name])
        for index in np.flatnonzero(bad)[:limit]:
            cycle = first + int(index)
            seen = tuple(int(observed[name][cycle]) for name in
                         ("time_valid", "sym_tick", "time_frame", "time_subframe",
                          "time_slot", "time_symbol"))
            want = tuple(int(expected[name][index]) for name in
                         ("time_valid", "sym_tick", "time_frame", "time_subframe",
                          "time_slot", "time_symbol"))
            errors.append(f"cycle {cycle}: time outputs (valid, tick, frame, subframe, "
                          f"slot, symbol) {seen}, expected {want}")
        total = int(bad.sum())
        if total > limit:
            errors.append(f"{total} cycles with wrong time outputs in all")
        return errors


# =============================================================================
# Release stream
# =============================================================================

@dataclass
class ReleaseBeat:
    """One beat seen on the release stream: the cycle in which it was first
    presented, the handshake cycle (None when cut by a reset or still
    waiting), TDATA and TUSER."""
    first: int
    taken: Optional[int]
    tdata: int
    tuser: int


@dataclass
class RequestRecord:
    index: int
    cycle: int
    tdata: int
    request: TxwRequest
    epoch: Optional[int]
    verdict: str = ""
    target: Optional[int] = None
    open: Optional[int] = None
    close: Optional[int] = None
    beat: Optional[ReleaseBeat] = None
    flush: Optional[int] = None
    reached: Optional[int] = None
    passed: Optional[int] = None
    epoch_last: int = NEVER
    fate: str = ""

    @property
    def window_class(self):
        return self.request.window_class


# =============================================================================
# Scoreboard
# =============================================================================

class TxwScoreboard:
    """Classifies every transferred request, works out its window, and
    checks the release stream against the release rules.

    transfers holds (cycle, tdata) of every request transfer and beats the
    ReleaseBeat list. tvalid and tready are per-cycle arrays of the release
    stream, indexed by cycle. end is the last cycle observed, normally the
    cycle in which the counters are read. Every request payload must be
    unique within a reset epoch.

    After run(), errors lists every violation, records the requests with
    their verdict and fate, and expected_counters() gives the counter
    values, with a range where either of two counters is allowed.

    req_ready, when given, is the request stream's TREADY per cycle. A
    request can then wait in the intake behind a full queue (3.5) for as
    long as the stream stalls, and is taken to be in its queue only after
    TREADY has stayed high for INTAKE_BOUND + 1 cycles."""

    def __init__(self, cfg, time_model, registers, transfers, beats, tvalid, tready, end,
                 req_ready=None):
        self.cfg = cfg
        self.time = time_model
        self.registers = registers
        self.transfers = list(transfers)
        self.beats = list(beats)
        self.end = end
        length = end + 1
        self.tvalid = np.zeros(length, dtype=bool)
        self.tready = np.zeros(length, dtype=bool)
        count = min(length, len(tvalid))
        self.tvalid[:count] = np.asarray(tvalid[:count]) == 1
        count = min(length, len(tready))
        self.tready[:count] = np.asarray(tready[:count]) == 1
        self.enable = registers.timeline("enable").array(length)
        self.locked, _ = time_model.arrays(0, end)
        self.records = []
        self.errors = []
        self.notes = []
        self.req_ready = None
        self._queued = {}
        if req_ready is not None:
            self.req_ready = np.zeros(length, dtype=bool)
            count = min(length, len(req_ready))
            self.req_ready[:count] = np.asarray(req_ready[:count]) == 1

    def error(self, text):
        self.errors.append(text)

    # =========================================================================
    # Classification
    # =========================================================================

    def classify(self):
        cfg = self.cfg
        registers = self.registers
        order = {}
        for index, (cycle, tdata) in enumerate(self.transfers):
            request = TxwRequest.unpack(tdata)
            record = RequestRecord(index, cycle, tdata, request, registers.epoch_of(cycle))
            self.records.append(record)
            if record.epoch is None:
                self.error(f"cycle {cycle}: request transferred during reset")
                record.verdict = "reset"
                continue
            window_class = request.window_class
            self._check_intake_guard(record)
            if not request.fields_valid(cfg) or not registers.value(
                    "class_enable", cycle, window_class):
                record.verdict = "invalid"
                continue
            if not self.time.locked(cycle):
                record.verdict = "unlocked"
                continue
            target = request.target(cfg)
            flushes = [f for f in self.time.flushes if f <= cycle]
            since = flushes[-1] if flushes else -NEVER
            key = (record.epoch, window_class)
            previous = order.get(key)
            if previous is not None and previous.cycle >= since and cfg.earlier(
                    target, previous.target):
                record.verdict = "order"
                record.target = target
                continue
            record.verdict = "accepted"
            record.target = target
            record.open = (target - registers.value("open_advance", cycle, window_class)) \
                % cfg.period
            record.close = (target - registers.value("close_advance", cycle, window_class)) \
                % cfg.period
            order[key] = record

    def _check_intake_guard(self, record):
        window_class = record.window_class
        if window_class >= self.cfg.num_classes:
            return
        for cycle in self.registers.class_writes[window_class]:
            if record.cycle <= cycle <= record.cycle + INTAKE_GUARD:
                self.notes.append(f"request {record.index} of class {window_class} "
                                  f"was in the intake at a class write in cycle {cycle}")

    # =========================================================================
    # Release matching
    # =========================================================================

    def match(self):
        by_data = {}
        for record in self.records:
            key = (record.epoch, record.tdata)
            if key in by_data:
                raise ValueError(f"request payload repeated in transfer {record.index}; "
                                 "the testbench must make payloads unique")
            by_data[key] = record
        for beat in self.beats:
            epoch = self.registers.epoch_of(beat.first)
            record = by_data.get((epoch, beat.tdata))
            if record is None:
                self.error(f"cycle {beat.first}: released beat {beat.tdata:#034x} "
                           "matches no transferred request")
                continue
            if record.verdict != "accepted":
                self.error(f"cycle {beat.first}: request {record.index} released although "
                           f"it was dropped as {record.verdict}")
                continue
            if record.beat is not None:
                self.error(f"cycle {beat.first}: request {record.index} released twice "
                           f"(first in cycle {record.beat.first})")
                continue
            record.beat = beat

    def accepted(self, epoch=None, window_class=None):
        return [record for record in self.records if record.verdict == "accepted"
                and (epoch is None or record.epoch == epoch)
                and (window_class is None or record.window_class == window_class)]

    # =========================================================================
    # Fates
    # =========================================================================

    def settle(self):
        epochs = self.registers.epochs(self.end)
        for record in self.accepted():
            _, last = epochs[record.epoch]
            flushes = [f for f in self.time.flushes if record.cycle < f <= last]
            record.flush = flushes[0] if flushes else None
            record.reached = self.time.first_reached(record.open, record.cycle, last)
            record.passed = self.time.first_passed(record.close, record.cycle, last)
            record.epoch_last = last
            ended_by_reset = last < self.end
            beat = record.beat
            if beat is not None:
                if beat.taken is None:
                    record.fate = "cut" if ended_by_reset else "waiting"
                else:
                    record.fate = "released_late" if beat.tuser else "released"
                continue
            if record.flush is not None:
                if record.passed is not None and record.passed < record.flush:
                    record.fate = "either"
                else:
                    record.fate = "flushed"
            elif ended_by_reset:
                record.fate = "reset"
            elif record.passed is not None and record.passed <= self.end - FLUSH_COUNT:
                record.fate = "dropped_late"
            else:
                record.fate = "pending"

    def resolved_at(self, record):
        """Cycle from which a request is known to have left its queue, or
        None when only a bound is known."""
        if record.beat is not None:
            return record.beat.first
        if record.fate == "flushed":
            return record.flush
        return None

    def queued_by(self, record):
        """First cycle from which the request is known to be in its queue."""
        start = record.cycle + INTAKE_BOUND
        if self.req_ready is None:
            return start
        if record.index not in self._queued:
            run = 0
            found = NEVER
            for cycle in range(record.cycle, self.end + 1):
                run = run + 1 if self.req_ready[cycle] else 0
                if cycle >= start and run > INTAKE_BOUND:
                    found = cycle
                    break
            self._queued[record.index] = found
        return self._queued[record.index]

    def stalled(self, record):
        """Whether the request may have waited in the intake behind a full
        queue."""
        return self.queued_by(record) > record.cycle + INTAKE_BOUND

    def ready_from(self, record):
        """First cycle from which the request is known to be the head of
        its queue, or None."""
        start = self.queued_by(record)
        for earlier in self.accepted(record.epoch, record.window_class):
            if earlier.index >= record.index:
                break
            resolved = self.resolved_at(earlier)
            if resolved is None:
                return None
            start = max(start, resolved + 1)
        return start

    def ready_until(self, record):
        """Last cycle in which the request is known to be still queued. A
        request that was never presented may have been dropped in any cycle
        after its close passed."""
        last = record.epoch_last
        if record.beat is not None:
            last = min(last, record.beat.first - 1)
        elif record.passed is not None:
            last = min(last, record.passed - 1)
        if record.flush is not None:
            last = min(last, record.flush - 1)
        return min(last, self.end)

    def maybe_eligible(self, record, first, last):
        """Whether a request might be an eligible head at some cycle of
        first to last."""
        if record.cycle > last:
            return False
        resolved = self.resolved_at(record)
        if resolved is not None and resolved < first:
            return False
        if record.flush is not None and record.flush <= first:
            return False
        if record.reached is None or record.reached > last:
            return False
        if record.passed is None or record.passed > first:
            return True
        return self.registers.timeline("late_send", record.window_class).ever(first, last)

    # =========================================================================
    # Release checks
    # =========================================================================

    def check_beats(self):
        cfg = self.cfg
        registers = self.registers
        for record in self.accepted():
            beat = record.beat
            if beat is None:
                continue
            cycle = beat.first
            name = f"request {record.index} (class {record.window_class}, transferred " \
                   f"in cycle {record.cycle})"
            now = self.time.now(cycle)
            if now is None:
                self.error(f"cycle {cycle}: {name} presented while LOCKED is clear")
                continue
            if not (registers.value("enable", cycle) or registers.value("enable", cycle - 1)):
                self.error(f"cycle {cycle}: {name} presented while CTRL.ENABLE is clear")
            if not cfg.reached(now, record.open):
                self.error(f"cycle {cycle}: {name} presented early, now {now}, "
                           f"open {record.open}")
            late = cfg.passed(now, record.close)
            if beat.tuser != int(late):
                self.error(f"cycle {cycle}: {name} presented with TUSER {beat.tuser}, "
                           f"expected {int(late)} (now {now}, close {record.close})")
            if late and not registers.value("late_send", cycle, record.window_class):
                self.error(f"cycle {cycle}: {name} presented late although its class "
                           "drops late requests")
            if record.flush is not None and record.flush < cycle:
                self.error(f"cycle {cycle}: {name} presented after the flush in cycle "
                           f"{record.flush}")
            if cycle <= record.cycle:
                self.error(f"cycle {cycle}: {name} presented before its transfer")
            if beat.taken is None and record.epoch_last >= self.end:
                self.error(f"cycle {cycle}: {name} never taken by the end of the test")

    def check_class_order(self):
        for epoch in range(len(self.registers.resets)):
            for window_class in range(self.cfg.num_classes):
                presented = [record for record in self.accepted(epoch, window_class)
                             if record.beat is not None]
                presented.sort(key=lambda record: record.beat.first)
                for before, after in zip(presented, presented[1:]):
                    if after.index < before.index:
                        self.error(f"cycle {after.beat.first}: class {window_class} request "
                                   f"{after.index} presented after request {before.index}, "
                                   "against acceptance order")

    def check_fates(self):
        registers = self.registers
        for record in self.accepted():
            name = f"request {record.index} (class {record.window_class}, transferred " \
                   f"in cycle {record.cycle})"
            if record.fate == "pending":
                self.error(f"{name} neither released, dropped nor flushed by cycle "
                           f"{self.end} (open {record.open}, close {record.close})")
            elif record.fate == "waiting":
                self.error(f"{name} still waiting for TREADY at the end")
            elif record.fate == "dropped_late":
                sends = registers.timeline("late_send", record.window_class)
                enable = registers.timeline("enable")
                if sends.always(record.passed, self.end) and enable.always(record.passed,
                                                                            self.end):
                    self.error(f"{name} dropped although its class sends late requests "
                               "and CTRL.ENABLE stayed set")

    def _runs(self, mask, length):
        if len(mask) < length:
            return np.zeros(0, dtype=np.int64)
        window = mask[:len(mask) - length + 1].copy()
        for shift in range(1, length):
            window &= mask[shift:len(mask) - length + 1 + shift]
        return np.flatnonzero(window)

    def check_idle(self, limit=10):
        """No idle output: with TREADY high and an eligible request waiting, some
        request is presented in every IDLE_WINDOW consecutive cycles."""
        idle = ~self.tvalid & self.tready & self.enable & self.locked
        found = {}
        for record in self.accepted():
            start = self.ready_from(record)
            if start is None or record.reached is None:
                continue
            first = max(start, record.reached)
            last = self.ready_until(record)
            sends = self.registers.timeline("late_send", record.window_class)
            if record.passed is not None and not sends.always(first, max(first, last)):
                last = min(last, record.passed - 1)
            if last - first + 1 < IDLE_WINDOW:
                continue
            for index in self._runs(idle[first:last + 1], IDLE_WINDOW)[:1]:
                cycle = first + int(index)
                found.setdefault(cycle, record)
        for cycle in sorted(found)[:limit]:
            record = found[cycle]
            self.error(f"cycles {cycle} to {cycle + IDLE_WINDOW - 1}: nothing presented "
                       f"with TREADY high while request {record.index} (class "
                       f"{record.window_class}) was an eligible head")
        if len(found) > limit:
            self.error(f"{len(found)} idle windows in all")

    def check_arbitration(self, limit=10):
        """Earliest close time first across classes, where the eligible heads
        are known."""
        cfg = self.cfg
        registers = self.registers
        found = 0
        by_class = {}
        for record in self.accepted():
            by_class.setdefault((record.epoch, record.window_class), []).append(record)
        for record in self.accepted():
            beat = record.beat
            if beat is None:
                continue
            cycle = beat.first
            first = cycle - DECISION_MARGIN
            if first < 0:
                continue
            if not (self.enable[first:cycle + 1].all() and self.locked[first:cycle + 1].all()):
                continue
            for other_class in range(cfg.num_classes):
                if other_class == record.window_class:
                    continue
                head = self._head(by_class.get((record.epoch, other_class), []), first)
                if head is None:
                    continue
                start = self.ready_from(head)
                if start is None or start > first or self.ready_until(head) < cycle:
                    continue
                if head.reached is None or head.reached > first:
                    continue
                sends = registers.timeline("late_send", other_class).always(first, cycle)
                if not sends and head.passed is not None and head.passed <= cycle:
                    continue
                ahead = cfg.earlier(head.close, record.close) or (
                    head.close == record.close and other_class < record.window_class)
                if ahead:
                    found += 1
                    if found <= limit:
                        self.error(f"cycle {cycle}: request {record.index} (class "
                                   f"{record.window_class}, close {record.close}) presented "
                                   f"while request {head.index} (class {other_class}, close "
                                   f"{head.close}) was an eligible head since cycle {start}")
        if found > limit:
            self.error(f"{found} arbitration errors in all")

    def _head(self, records, cycle):
        for record in records:
            resolved = self.resolved_at(record)
            if resolved is not None and resolved < cycle:
                continue
            return record
        return None

    def check_opening(self):
        """A lone head rises on TVALID exactly when now equals its open time."""
        registers = self.registers
        self.openings = []
        for record in self.accepted():
            opening, stretch = self.time.first_cycle_at(record.open, record.cycle)
            if opening is None or opening > record.epoch_last or record.reached != opening:
                continue
            first = opening - OPENING_QUIET
            if first < record.cycle or first < stretch or first < 0 or opening > self.end:
                continue
            if self.req_ready is not None and self.stalled(record) and \
                    self.queued_by(record) > first:
                continue
            if record.flush is not None and record.flush < opening:
                continue

            # A request already late at its opening is never presented when
            # its class drops late requests
            if record.passed is not None and record.passed <= opening and not \
                    registers.value("late_send", opening, record.window_class):
                continue
            if not (self.enable[first:opening + 1].all() and
                    registers.timeline("enable").always(first, opening)):
                continue
            if self.tvalid[first:opening].any():
                continue
            if not self._class_clear(record, first):
                continue
            if any(self.maybe_eligible(other, first, opening) for other in self.accepted(
                    record.epoch) if other is not record and (
                        other.window_class != record.window_class or other.index < record.index)):
                continue
            self.openings.append((record, opening))
            beat = record.beat
            seen = None if beat is None else beat.first
            if seen != opening:
                self.error(f"request {record.index} (class {record.window_class}) should rise "
                           f"on TVALID in cycle {opening}, when now equals its open time "
                           f"{record.open}; seen in cycle {seen}")

    def _class_clear(self, record, cycle):
        for earlier in self.accepted(record.epoch, record.window_class):
            if earlier.index >= record.index:
                return True
            resolved = self.resolved_at(earlier)
            if resolved is None or resolved > cycle:
                return False
        return True

    def check_late_entry(self):
        """Late entry: a request whose window is already open is presented
        within LATE_ENTRY cycles of its transfer when nothing else waits."""
        self.late_entries = []
        for record in self.accepted():
            transfer = record.cycle
            last = transfer + LATE_ENTRY
            if last > min(self.end, record.epoch_last):
                continue
            if record.reached is None or record.reached > transfer:
                continue
            if self.req_ready is not None and self.stalled(record):
                continue
            if record.passed is not None and record.passed <= last:
                continue
            if not (self.enable[transfer:last + 1].all() and self.locked[transfer:last + 1].all()):
                continue
            if self.time.flushes_in(transfer + 1, last):
                continue
            if not self._class_clear(record, transfer - 1):
                continue
            own = record.beat
            stream = self.tvalid[transfer:last + 1].copy()
            if own is not None:
                low = max(own.first, transfer) - transfer
                high = (own.taken if own.taken is not None else last) - transfer
                stream[low:high + 1] = False
            if stream.any():
                continue
            if any(self.maybe_eligible(other, transfer, last) for other in
                   self.accepted(record.epoch) if other.window_class != record.window_class):
                continue
            self.late_entries.append(record)
            seen = None if own is None else own.first
            if seen is None or seen > last:
                self.error(f"request {record.index} (class {record.window_class}) entered "
                           f"with its window open in cycle {transfer}; presented in cycle "
                           f"{seen}, expected by cycle {last}")

    # =========================================================================
    # Run and counters
    # =========================================================================

    def run(self):
        """Runs every check and returns the error list."""
        self.classify()
        self.match()
        self.settle()
        self.check_beats()
        self.check_class_order()
        self.check_fates()
        self.check_idle()
        self.check_arbitration()
        self.check_opening()
        self.check_late_entry()
        return self.errors

    def expected_counters(self, epoch=None, since=None):
        """Counter values for one epoch (the last by default), counting from
        the cycle since (the last STATS_CLEAR in the epoch by default).
        Class counters are (low, high) pairs, and dropped_late plus flushed
        must equal "removed"."""
        epochs = self.registers.epochs(self.end)
        if epoch is None:
            epoch = len(epochs) - 1
        first, last = epochs[epoch]
        if since is None:
            clears = self.registers.pulses("stats_clear", first, last)
            since = clears[-1] if clears else first
        counts = {name: 0 for name in GLOBAL_COUNTERS}
        classes = []
        for _ in range(self.cfg.num_classes):
            classes.append({"released": 0, "released_late": 0, "dropped_late": 0,
                            "flushed": 0, "either": 0})
        for record in self.records:
            if record.epoch != epoch:
                continue
            if record.verdict in GLOBAL_COUNTERS:
                if record.cycle >= since:
                    counts[record.verdict] += 1
                continue
            if record.verdict != "accepted":
                continue
            entry = classes[record.window_class]
            fate = record.fate
            if fate in ("released", "released_late"):
                if record.beat.taken >= since:
                    entry[fate] += 1
            elif fate == "flushed":
                if record.flush >= since:
                    entry[fate] += 1
            elif fate == "dropped_late":
                if record.passed >= since:
                    entry[fate] += 1
            elif fate == "either":
                if record.flush >= since:
                    entry[fate] += 1
        expected = {name: (value, value) for name, value in counts.items()}
        for n, entry in enumerate(classes):
            either = entry["either"]
            expected[f"released{n}"] = (entry["released"], entry["released"])
            expected[f"released_late{n}"] = (entry["released_late"], entry["released_late"])
            expected[f"dropped_late{n}"] = (entry["dropped_late"], entry["dropped_late"] + either)
            expected[f"flushed{n}"] = (entry["flushed"], entry["flushed"] + either)
            removed = entry["dropped_late"] + entry["flushed"] + either
            expected[f"removed{n}"] = (removed, removed)
        return expected

    def check_counters(self, read, epoch=None, since=None):
        """Compares counters read from the block (names as in
        expected_counters, without "removed") with the model."""
        expected = self.expected_counters(epoch, since)
        errors = []
        for n in range(self.cfg.num_classes):
            read[f"removed{n}"] = read[f"dropped_late{n}"] + read[f"flushed{n}"]
        for name, (low, high) in expected.items():
            value = read.get(name)
            if value is None or not low <= value <= high:
                want = str(low) if low == high else f"{low} to {high}"
                errors.append(f"counter {name} reads {value}, expected {want}")
        return errors

    def sticky_events(self, epoch=None):
        """Sticky STATUS events of one epoch that came after the last W1C of
        their bit: (certain, possible) name sets. An event within
        INTAKE_BOUND cycles of a clear, or whose cycle is only bounded, is
        possible only."""
        epochs = self.registers.epochs(self.end)
        if epoch is None:
            epoch = len(epochs) - 1
        first, last = epochs[epoch]
        clears = {name: first for name in STICKY_BITS}
        for cycle, mask in self.registers.status_clears:
            if first <= cycle <= last:
                for name, bit in STICKY_BITS.items():
                    if mask & bit:
                        clears[name] = cycle
        certain = set()
        possible = set()

        def event(name, cycle, exact=True):
            if cycle is None:
                return
            if cycle >= clears[name] + (INTAKE_BOUND if exact else 0) and exact:
                certain.add(name)
            if cycle + INTAKE_BOUND >= clears[name]:
                possible.add(name)

        for record in self.records:
            if record.epoch != epoch:
                continue
            if record.verdict in GLOBAL_COUNTERS:
                event(record.verdict, record.cycle)
            elif record.fate == "released_late":
                event("late", record.beat.first)
            elif record.fate == "dropped_late":
                event("late", record.passed, exact=False)
                if record.passed >= clears["late"]:
                    certain.add("late")
            elif record.fate == "either":
                possible.add("late")
        for cycle in self.time.time_jumps:
            if first <= cycle <= last:
                event("time_jump", cycle)
        for entry, _ in self.time.holdovers:
            if first <= entry <= last:
                event("missing_pps", entry)
        return certain, possible | certain

    def summary(self):
        tally = {}
        for record in self.records:
            key = record.fate if record.verdict == "accepted" else record.verdict
            tally[key] = tally.get(key, 0) + 1
        return tally
