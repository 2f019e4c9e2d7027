# =============================================================================
# ru_ul_model.py : RU uplink combiner reference model
# =============================================================================

from dataclasses import dataclass, field
from fractions import Fraction

# =============================================================================
# Sizes
# =============================================================================

IQ_W            = 16
BEAT_COMPS      = 12
SAMPLE_MIN      = -32768
SAMPLE_MAX      = 32767
ID_MODULO       = 1 << 16
LOST_LIMIT      = 32767
COUNT_LIMIT     = 131071
MAX_SOURCES     = 4
MAX_SHIFT       = 2

# Uplink counters, global and per source, by register name
UL_NAMES        = ("ul_sections", "ul_beats", "ul_invalid", "ul_zero_sections",
                   "ul_saturated")
SOURCE_NAMES    = ("lost", "stale", "unmarked", "late", "short", "long")

# Sticky STATUS bits fed by each counter
STICKY_OF = {
    "ul_invalid":       "ul_invalid",
    "ul_zero_sections": "zero_section",
    "ul_saturated":     "ul_saturated",
    "lost":             "lost",
    "stale":            "stale",
    "unmarked":         "unmarked",
    "late":             "late",
    "short":            "ul_short",
    "long":             "ul_long",
}


@dataclass(frozen=True)
class RuConfig:
    sources: int = 4
    src_fifo_depth: int = 128
    desc_depth: int = 8
    prb_limit: int = 273
    counter_w: int = 32
    dl_enable_reset: int = 1
    ul_enable_reset: int = 1
    window_reset: int = 512

    @property
    def counter_mask(self):
        return (1 << self.counter_w) - 1

    def counter_names(self):
        names = list(UL_NAMES)
        names += [source_key(name, s) for s in range(self.sources) for name in SOURCE_NAMES]
        return names


RuConfig.DEFAULT = RuConfig()
RuConfig.SMALL = RuConfig(sources=2, src_fifo_depth=16, desc_depth=4, counter_w=4,
                          window_reset=64)
RuConfig.MEDIUM = RuConfig(sources=3, src_fifo_depth=64, desc_depth=6, counter_w=16,
                           dl_enable_reset=0, ul_enable_reset=0, window_reset=300)


def source_key(name, source):
    return f"{name}[{source}]"


# =============================================================================
# Packing
# =============================================================================

def pack_components(values) -> int:
    """Beat data of 12 signed components, component j in bits 16j+15:16j."""
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & 0xFFFF) << (IQ_W * index)
    return word


def unpack_components(word) -> list:
    values = []
    for index in range(BEAT_COMPS):
        value = (int(word) >> (IQ_W * index)) & 0xFFFF
        values.append(value - 0x10000 if value & 0x8000 else value)
    return values


def src_user(mark, section_id=0) -> int:
    return (int(mark) & 1) | (int(section_id) & 0xFFFF) << 1


def ul_user(mark, tag, section_id, fill) -> int:
    return ((int(mark) & 1) | (int(tag) & 0xF) << 1 | (int(section_id) & 0xFFFF) << 5
            | (int(fill) & 1) << 21)


def unpack_ul_user(value) -> dict:
    value = int(value)
    return {"mark": value & 1, "tag": (value >> 1) & 0xF,
            "section_id": (value >> 5) & 0xFFFF, "fill": (value >> 21) & 1}


@dataclass
class UlDescriptor:
    section_id: int
    tag: int
    start_prb: int
    prb_count: int
    mask: int
    shift: int = 0
    reserved: int = 0

    FIELDS = (("section_id", 0, 16), ("tag", 16, 4), ("start_prb", 20, 9),
              ("prb_count", 29, 9), ("mask", 38, 4), ("shift", 42, 2),
              ("reserved", 44, 20))

    def pack(self) -> int:
        word = 0
        for name, low, width in self.FIELDS:
            value = int(getattr(self, name))
            if not 0 <= value < (1 << width):
                raise ValueError(f"descriptor {name} {value} does not fit {width} bits")
            word |= value << low
        return word

    @classmethod
    def unpack(cls, word) -> "UlDescriptor":
        word = int(word)
        return cls(**{name: (word >> low) & ((1 << width) - 1)
                      for name, low, width in cls.FIELDS})

    def problem(self, cfg) -> str:
        """Why the descriptor is not valid, or an empty string."""
        if self.mask == 0:
            return "mask 0"
        if self.mask >> cfg.sources:
            return "mask names a source above the configured count"
        if self.prb_count == 0:
            return "prb_count 0"
        if self.start_prb + self.prb_count > cfg.prb_limit:
            return "start_prb + prb_count over the limit"
        if self.shift > MAX_SHIFT:
            return "shift above 2"
        return ""


# =============================================================================
# Arithmetic
# =============================================================================

def round_half_even(value, shift) -> int:
    """RNE(value / 2^shift) for an integer value."""
    if shift == 0:
        return int(value)
    quotient = int(value) >> shift
    remainder = int(value) - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def combine(beats, shift):
    """Components of an output beat from the contributing beats (lists of 12
    components): the exact sum, shifted with ties to even and saturated.
    Returns the components and whether any of them saturated."""
    out = []
    saturated = False
    for index in range(BEAT_COMPS):
        total = sum(beat[index] for beat in beats)
        value = round_half_even(total, shift)
        if value > SAMPLE_MAX or value < SAMPLE_MIN:
            saturated = True
            value = min(max(value, SAMPLE_MIN), SAMPLE_MAX)
        out.append(value)
    return out, saturated


def combine_reference(beats, shift):
    """The same result through exact fractions, for self-tests."""
    out = []
    saturated = False
    for index in range(BEAT_COMPS):
        exact = Fraction(sum(beat[index] for beat in beats), 1 << shift)
        low = exact.numerator // exact.denominator
        rest = exact - low
        value = low + 1 if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and low % 2) else low
        clipped = min(max(value, SAMPLE_MIN), SAMPLE_MAX)
        saturated |= clipped != value
        out.append(clipped)
    return out, saturated


# =============================================================================
# Timing corners
# =============================================================================

@dataclass(frozen=True)
class Corner:
    """Cycle assumptions the specification leaves free. A beat reaches an
    empty FIFO's head 1 to 4 cycles after acceptance (head), a descriptor is
    seen at the queue head some cycles after acceptance (desc), a section
    becomes active some cycles after the last beat of the one before
    (activate, at most 1 because the rate target of one beat every cycle
    holds across section boundaries), the output holds slots beats between issue and transfer and
    presents an issued beat after out cycles, and each expiry of the window
    comes late counts after its threshold."""
    name: str
    head: int
    desc: int
    activate: int
    out: int
    slots: int
    credit: int
    late: int


CORNERS = (
    Corner("fast", head=1, desc=1, activate=0, out=1, slots=8, credit=0, late=0),
    Corner("slow", head=4, desc=3, activate=1, out=3, slots=8, credit=1, late=2),
    Corner("slow-head", head=4, desc=1, activate=0, out=1, slots=4, credit=0, late=0),
    Corner("slow-issue", head=1, desc=3, activate=1, out=3, slots=4, credit=1, late=2),
)


# =============================================================================
# Results
# =============================================================================

@dataclass
class UlBeat:
    """An expected output beat. inputs holds (source, beat number) of the
    contributing source beats; issue is the corner's issue cycle."""
    tdata: int
    tuser: int
    tlast: int
    section: int
    index: int
    fill: int
    saturated: bool
    inputs: tuple
    issue: int = 0
    taken: int = 0

    def key(self):
        return (self.tdata, self.tuser, self.tlast)


@dataclass
class UlSection:
    number: int
    desc: UlDescriptor
    absent: dict = field(default_factory=dict)
    zero: bool = False


@dataclass
class CornerRun:
    corner: Corner
    beats: list
    sections: list
    events: list
    invalid: list
    pending: bool


@dataclass
class UplinkResult:
    """beats and sections are those every corner agrees on (all of them when
    exact is true); counters map each counter name to its (low, high) range
    over the corners; ambiguous describes any disagreement on the output."""
    beats: list
    sections: list
    counters: dict
    events: dict
    exact: bool
    ambiguous: list
    runs: list
    pending: bool


# =============================================================================
# Model
# =============================================================================

WAIT, PAIRED, ABSENT, ENDED = "wait", "paired", "absent", "ended"


class _SourceQueue:
    def __init__(self, beats):
        self.beats = beats
        self.next = 0
        self.last_pop = -1 << 40
        self.discard = None
        self.persistent = False

    def head(self, cycle, latency):
        if self.next >= len(self.beats):
            return None
        beat = self.beats[self.next]
        if beat[4] + latency <= cycle and self.last_pop < cycle:
            return beat
        return None

    def pop(self, cycle):
        self.next += 1
        self.last_pop = cycle


class _Active:
    def __init__(self, number, desc, cycle):
        self.number = number
        self.desc = desc
        self.start = cycle
        self.index = 0
        self.count = 0
        self.state = {}
        self.own = set()
        self.record = UlSection(number, desc)

    @property
    def length(self):
        return 2 * self.desc.prb_count


class RuUplink:
    """Transaction-level model of the uplink combiner.

    Feed it every transfer as accepted on the ports, each with the cycle of
    the clock edge that took it: descriptor(), beat() for source beats,
    window() for the access cycle of a CTRL.WINDOW write, stats_clear() for a
    STATS_CLEAR write and output_ready() for the TREADY pattern that the
    testbench drives on the output (default always high). run() returns the
    expected output beats in order and the counters.

    The pairing, discard and arithmetic rules need only the order of the
    beats. The window, the persistence of absence and the split of a late
    section between discard and the next section's rules depend on cycles,
    which the specification bounds but does not fix. run() therefore replays
    the transfers under each timing corner of CORNERS and reports the output
    that all corners agree on, the range of every counter, and every
    disagreement. A stimulus that keeps each late source far from the window
    boundary gives one answer."""

    def __init__(self, cfg=RuConfig.DEFAULT, corners=CORNERS):
        self.cfg = cfg
        self.corners = corners
        self.descriptors = []
        self.sources = [[] for _ in range(cfg.sources)]
        self.windows = [(-1, cfg.window_reset)]
        self.clears = []
        self.ready = None

    # =========================================================================
    # Input
    # =========================================================================

    def descriptor(self, tdata, cycle=0):
        self.descriptors.append((int(tdata), int(cycle)))

    def beat(self, source, tdata, tuser, tlast, cycle=0):
        tuser = int(tuser)
        self.sources[source].append((int(tdata), tuser & 1, (tuser >> 1) & 0xFFFF,
                                     int(tlast) & 1, int(cycle)))

    def window(self, value, cycle):
        self.windows.append((int(cycle), int(value) & 0xFFFF))

    def stats_clear(self, cycle):
        self.clears.append(int(cycle))

    def output_ready(self, trace, start=0):
        """TREADY of the output per cycle from cycle start; high after it."""
        self.ready = (int(start), [int(bool(v)) for v in trace])

    # =========================================================================
    # Run
    # =========================================================================

    def run(self, end=None) -> UplinkResult:
        """Replays the transfers. end stops every corner at a cycle (a
        reset); without it each corner runs until nothing can change."""
        runs = [_CornerSim(self, corner, end).run() for corner in self.corners]
        return self._merge(runs)

    def _merge(self, runs):
        first = runs[0]
        agreed = len(first.beats)
        ambiguous = []
        for other in runs[1:]:
            common = min(len(first.beats), len(other.beats))
            same = next((i for i in range(common)
                         if first.beats[i].key() != other.beats[i].key()), common)
            if same < agreed:
                agreed = same
            if same < max(len(first.beats), len(other.beats)):
                where = describe_beat(first.beats, same) if same < len(first.beats) \
                    else describe_beat(other.beats, same)
                ambiguous.append(f"corners {first.corner.name} and {other.corner.name} "
                                 f"differ from output beat {same} ({where}): "
                                 f"{len(first.beats)} and {len(other.beats)} beats")
        counters = {}
        names = {name for run in runs for _, name in run.events}
        events = {name: [] for name in names}
        for run in runs:
            values = self._count(run)
            for name, value in values.items():
                low, high = counters.get(name, (value, value))
                counters[name] = (min(low, value), max(high, value))
            cycles = _event_cycles(run)
            for name in names:
                events[name].append(cycles.get(name, []))
        limit = first.beats[agreed].section if agreed < len(first.beats) else None
        sections = [s for s in first.sections if limit is None or s.number < limit]
        return UplinkResult(beats=first.beats[:agreed], sections=sections, counters=counters,
                            events=events, exact=not ambiguous, ambiguous=ambiguous,
                            runs=runs, pending=any(run.pending for run in runs))

    def _count(self, run):
        after = max(self.clears) if self.clears else None
        values = {name: 0 for name in self.cfg.counter_names()}
        for cycle, name in run.events:
            if after is None or cycle > after:
                values[name] += 1
        return values


def _event_cycles(run):
    cycles = {}
    for cycle, name in run.events:
        cycles.setdefault(name, []).append(cycle)
    return cycles


def describe_beat(beats, index):
    beat = beats[index]
    return f"section {beat.section} beat {beat.index}"


# =============================================================================
# One corner
# =============================================================================

class _CornerSim:
    def __init__(self, model, corner, end):
        self.cfg = model.cfg
        self.corner = corner
        self.end = end
        self.descs = sorted(model.descriptors, key=lambda item: item[1])
        self.queues = [_SourceQueue(beats) for beats in model.sources]
        self.windows = sorted(model.windows)
        self.ready = model.ready
        self.beats = []
        self.sections = []
        self.events = []
        self.invalid = []
        self.queue = []
        self.desc_next = 0
        self.active = None
        self.number = 0
        self.next_activation = -1 << 40
        self.in_flight = []
        self.last_taken = -1 << 40
        self.count = 0
        self.lost_now = []

    # =========================================================================
    # Helpers
    # =========================================================================

    def event(self, cycle, name, source=None):
        key = name if source is None else source_key(name, source)
        self.events.append((cycle, key))

    def ready_at(self, cycle):
        if self.ready is None:
            return True
        start, trace = self.ready
        index = cycle - start
        if 0 <= index < len(trace):
            return bool(trace[index])
        return True

    def window_at(self, cycle):
        """Count of the first expiry in a cycle."""
        value = self.windows[0][1]
        for written, new in self.windows:
            if written < cycle:
                value = new
        return max(value, 1) + self.corner.late

    def second_at(self, cycle):
        """Count of the second expiry, W + 4 * prb_limit + 2."""
        return self.window_at(cycle) + 4 * self.cfg.prb_limit + 2

    def head(self, source, cycle):
        return self.queues[source].head(cycle, self.corner.head)

    def room(self, cycle):
        return len(self.in_flight) < self.corner.slots

    def _return_credits(self, cycle):
        while self.in_flight and self.in_flight[0] + self.corner.credit <= cycle:
            self.in_flight.pop(0)

    def _take(self, beat, cycle):
        """Cycle in which the output takes a beat issued in cycle."""
        taken = max(cycle + self.corner.out, self.last_taken + 1)
        while not self.ready_at(taken):
            taken += 1
        self.last_taken = taken
        beat.taken = taken
        self.in_flight.append(taken)
        self.event(taken, "ul_beats")
        if beat.tlast:
            self.event(taken, "ul_sections")

    def _next_input(self, cycle):
        """First cycle after cycle in which a new input arrives."""
        times = []
        if self.desc_next < len(self.descs):
            times.append(self.descs[self.desc_next][1] + self.corner.desc)
        for queue in self.queues:
            if queue.next < len(queue.beats):
                times.append(queue.beats[queue.next][4] + self.corner.head)
        future = [time for time in times if time > cycle]
        return min(future) if future else None

    # =========================================================================
    # Cycle loop
    # =========================================================================

    def run(self):
        cycle = min([c for _, c in self.descs] + [b[4] for q in self.queues for b in q.beats]
                    + [0])
        idle_since = cycle
        while self.end is None or cycle < self.end:
            changed = self.step(cycle)
            if changed:
                idle_since = cycle
            upcoming = self._next_input(cycle)
            quiet = (self.active is None and not self.queue
                     and all(q.discard is None for q in self.queues))
            if not changed and quiet:
                if upcoming is None:
                    break
                cycle = max(cycle + 1, upcoming)
                continue
            if upcoming is None and cycle - idle_since > 4 * (self.second_at(cycle) + 64):
                break
            cycle += 1
        return CornerRun(self.corner, self.beats, self.sections, self.events, self.invalid,
                         self.active is not None or bool(self.queue))

    def step(self, cycle):
        changed = False
        self._return_credits(cycle)

        # Persistence ends at a beat at the head
        seen = set()
        for source, queue in enumerate(self.queues):
            if self.head(source, cycle) is not None:
                seen.add(source)
                queue.persistent = False

        # Descriptor queue
        while (self.desc_next < len(self.descs)
               and self.descs[self.desc_next][1] + self.corner.desc <= cycle):
            self.queue.append(self.descs[self.desc_next])
            self.desc_next += 1
        if self.active is None and self.queue and cycle >= self.next_activation:
            tdata, accepted = self.queue.pop(0)
            desc = UlDescriptor.unpack(tdata)
            changed = True
            if desc.problem(self.cfg):
                self.event(cycle, "ul_invalid")
                self.invalid.append(desc)
                self.next_activation = cycle + 1
            else:
                self._activate(desc, cycle)

        # Source heads
        self.lost_now = []
        for source in range(len(self.queues)):
            changed |= self._head_step(source, cycle)

        if self.active is None:
            return changed

        # Blocking and issue. A source that finds a later section's marked
        # beat at its head still blocks in that cycle, because the beat is
        # not the one the section needs, so a second expiry in the same
        # cycle also makes it absent and counts it late.
        blocking = self._blocking(cycle) + self.lost_now
        if not blocking and self.room(cycle):
            self._issue(cycle)
            return True

        # Window, first expiry for an empty head and second for any head
        active = self.active
        if blocking and self.room(cycle) and seen:
            active.count = min(active.count + 1, COUNT_LIMIT)
            changed = True
            first = active.count >= self.window_at(cycle)
            second = active.count >= self.second_at(cycle)
            for source in blocking:
                if second or (first and source not in seen):
                    self._expire(source, cycle)
        return changed

    def _expire(self, source, cycle):
        active = self.active
        if active.state[source] == PAIRED:
            active.own.add(source)
        active.state[source] = ABSENT
        active.record.absent[source] = "lost, late" if source in self.lost_now else "late"
        self.queues[source].persistent = True
        self.event(cycle, "late", source)

    def _activate(self, desc, cycle):
        active = _Active(self.number, desc, cycle)
        self.number += 1
        for source in range(self.cfg.sources):
            if not (desc.mask >> source) & 1:
                continue
            queue = self.queues[source]
            if queue.persistent and self.head(source, cycle) is None:
                active.state[source] = ABSENT
                active.record.absent[source] = "late"
                self.event(cycle, "late", source)
            else:
                active.state[source] = WAIT
        self.active = active
        self.sections.append(active.record)

    def _head_step(self, source, cycle):
        queue = self.queues[source]
        beat = self.head(source, cycle)
        if beat is None:
            return False
        _, mark, section_id, last, _ = beat

        # A discard goes on whatever the section and mask
        if queue.discard is not None:
            if mark and queue.discard == "through":
                queue.discard = None
                return True
            queue.pop(cycle)
            if last:
                queue.discard = None
            else:
                queue.discard = "through"
            return True

        active = self.active
        if active is None or source not in active.state:
            return False
        state = active.state[source]
        if state == WAIT:
            if not mark:
                queue.pop(cycle)
                self.event(cycle, "unmarked", source)
                return True
            distance = (section_id - active.desc.section_id) % ID_MODULO
            if distance == 0:
                active.state[source] = PAIRED
                return True
            if distance <= LOST_LIMIT:
                active.state[source] = ABSENT
                active.record.absent[source] = "lost"
                self.event(cycle, "lost", source)
                self.lost_now.append(source)
                return True
            self.event(cycle, "stale", source)
            queue.pop(cycle)
            if not last:
                queue.discard = "through"
            return True
        if state == ABSENT:
            if mark and section_id != active.desc.section_id:
                return False
            queue.pop(cycle)
            if mark:
                active.own.add(source)
            elif source not in active.own:
                self.event(cycle, "unmarked", source)
            if last:
                active.own.discard(source)
            return True
        return False

    def _blocking(self, cycle):
        """Masked sources that block the next output beat. A paired source
        whose head is a marked beat in the middle of the section ends there
        as short."""
        active = self.active
        blocking = []
        for source, state in active.state.items():
            if state in (ABSENT, ENDED):
                continue
            queue = self.queues[source]
            if state == WAIT:
                blocking.append(source)
                continue
            beat = queue.head(cycle, self.corner.head)
            if beat is None:
                blocking.append(source)
            elif beat[1] and active.index > 0:
                active.state[source] = ENDED
                self.event(cycle, "short", source)
        return blocking

    def _issue(self, cycle):
        active = self.active
        desc = active.desc
        index = active.index
        last_index = active.length - 1
        parts = []
        inputs = []
        for source in sorted(active.state):
            if active.state[source] != PAIRED:
                continue
            queue = self.queues[source]
            beat = self.head(source, cycle)
            inputs.append((source, queue.next))
            parts.append(unpack_components(beat[0]))
            queue.pop(cycle)
            if index < last_index and beat[3]:
                active.state[source] = ENDED
                self.event(cycle, "short", source)
            elif index == last_index and not beat[3]:
                self.event(cycle, "long", source)
                queue.discard = "through"
        values, saturated = combine(parts, desc.shift)
        fill = int(not parts)
        if index == 0 and fill:
            active.record.zero = True
            self.event(cycle, "ul_zero_sections")
        if saturated:
            self.event(cycle, "ul_saturated")
        beat = UlBeat(tdata=pack_components(values),
                      tuser=ul_user(index == 0, desc.tag, desc.section_id, fill),
                      tlast=int(index == last_index), section=active.number, index=index,
                      fill=fill, saturated=saturated, inputs=tuple(inputs), issue=cycle)
        self.beats.append(beat)
        self._take(beat, cycle)
        active.index += 1
        active.count = 0
        if active.index == active.length:
            self.active = None
            self.next_activation = cycle + 1 + self.corner.activate


# =============================================================================
# Comparison
# =============================================================================

def compare_beats(expected, observed, complete=True, limit=40) -> list:
    """Differences between the expected beats (UlBeat) and the observed
    (tdata, tuser, tlast) in order. With complete false the observed beats
    may stop early (a reset)."""
    errors = []
    for number, (want, got) in enumerate(zip(expected, observed)):
        if len(errors) >= limit:
            break
        if want.key() == tuple(got):
            continue
        problems = []
        if want.tdata != got[0]:
            wanted = unpack_components(want.tdata)
            seen = unpack_components(got[0])
            diff = [j for j in range(BEAT_COMPS) if wanted[j] != seen[j]]
            problems.append(f"components {diff}: expected {[wanted[j] for j in diff]}, got "
                            f"{[seen[j] for j in diff]}")
        if want.tuser != got[1]:
            problems.append(f"TUSER expected {unpack_ul_user(want.tuser)}, got "
                            f"{unpack_ul_user(got[1])}")
        if want.tlast != got[2]:
            problems.append(f"TLAST expected {want.tlast}, got {got[2]}")
        errors.append(f"output beat {number} (section {want.section} beat {want.index}): "
                      + "; ".join(problems))
    if len(observed) > len(expected):
        errors.append(f"{len(observed) - len(expected)} output beats beyond the "
                      f"{len(expected)} expected")
    elif complete and len(observed) < len(expected):
        errors.append(f"{len(observed)} output beats, expected {len(expected)}")
    return errors


def check_counters(cfg, ranges, read) -> list:
    """Counter values read against the expected ranges, modulo the counter
    width."""
    errors = []
    modulo = 1 << cfg.counter_w
    for name, (low, high) in ranges.items():
        value = read[name]
        if high - low + 1 >= modulo:
            errors.append(f"counter {name} cannot be checked: the model allows {low} to "
                          f"{high}, a range as wide as the counter")
            continue
        if not any((value - expected) % modulo == 0 for expected in range(low, high + 1)):
            shown = f"{low}" if low == high else f"{low} to {high}"
            errors.append(f"counter {name} reads {value}, expected {shown} modulo "
                          f"2^{cfg.counter_w}")
    return errors


# =============================================================================
# Stimulus helpers
# =============================================================================

def source_section(section_id, data, last=True, mark=True):
    """Beats (tdata, tuser, tlast) of one source section from rows of 12
    components, one a beat, marked on the first and TLAST on the last."""
    beats = []
    for index, row in enumerate(data):
        first = index == 0 and mark
        beats.append((pack_components(row), src_user(first, section_id if first else 0),
                      int(last and index == len(data) - 1)))
    return beats
