# =============================================================================
# bfw_model.py : beamforming weight applicator reference model
# =============================================================================

from bisect import bisect_right
from collections import deque
from dataclasses import dataclass, field

import numpy as np

# =============================================================================
# Sizes
# =============================================================================

IQ_W           = 16
CPLX_W         = 2 * IQ_W
HALF_RES       = 6
PRB_RES        = 2 * HALF_RES
WEIGHTS_BEAT   = 8
DESC_BEAMS     = 16
BEAM_DEPTH     = 256
TAG_MODULO     = 16
ROUND_BASE     = 15
SAMPLE_MIN     = -32768
SAMPLE_MAX     = 32767


@dataclass(frozen=True)
class BfwConfig:
    antennas: int = 64
    max_layers: int = 16
    beams: int = 256
    prb_limit: int = 273
    desc_depth: int = 7
    counter_w: int = 32
    enable_reset: int = 1

    @property
    def weight_beats(self):
        return self.antennas // WEIGHTS_BEAT

    @property
    def out_width(self):
        return self.antennas * CPLX_W

    @property
    def counter_mask(self):
        return (1 << self.counter_w) - 1


BfwConfig.DEFAULT = BfwConfig()
BfwConfig.SMALL = BfwConfig(antennas=8)


# =============================================================================
# Register map
# =============================================================================

ID                = 0x000
VERSION           = 0x004
CTRL              = 0x008
STATUS            = 0x00C
IRQ_ENABLE        = 0x010
CONFIG            = 0x014

ID_VALUE          = 0x42465731
VERSION_VALUE     = 0x00010000

CTRL_ENABLE       = 1 << 0
CTRL_CLEAR_BEAMS  = 1 << 1
CTRL_STATS_CLEAR  = 1 << 2

STATUS_IDLE       = 1 << 0
STICKY_MASK       = 0x3FF00
IRQ_ENABLE_MASK   = 0x3FF00

COUNTERS = {
    "sections":          0x020,
    "prbs":              0x024,
    "beats":             0x028,
    "saturated":         0x02C,
    "dropped":           0x030,
    "invalid":           0x034,
    "short":             0x038,
    "long":              0x03C,
    "orphan_desc":       0x040,
    "orphan_sec":        0x044,
    "unmarked":          0x048,
    "unloaded":          0x04C,
    "weights_written":   0x050,
    "weights_discarded": 0x054,
}

STATUS_BITS = {
    "dropped":           8,
    "invalid":           9,
    "short":             10,
    "long":              11,
    "unmarked":          12,
    "orphan_desc":       13,
    "orphan_sec":        14,
    "unloaded":          15,
    "weights_discarded": 16,
    "saturated":         17,
}


def config_value(cfg):
    return (cfg.antennas & 0xFF) | (cfg.max_layers & 0xFF) << 8 | (cfg.beams & 0xFFFF) << 16


def reset_values(cfg):
    """Register values after a reset."""
    values = {ID: ID_VALUE, VERSION: VERSION_VALUE, CTRL: cfg.enable_reset & 1,
              STATUS: STATUS_IDLE, IRQ_ENABLE: 0, CONFIG: config_value(cfg)}
    values.update({offset: 0 for offset in COUNTERS.values()})
    return values


# =============================================================================
# Packing
# =============================================================================

def pack_iq(values) -> int:
    """Integer of complex values (n, 2) with I of element i at bit 32i and Q
    at bit 32i + 16."""
    flat = np.asarray(values, dtype=np.int64).reshape(-1) & 0xFFFF
    return int.from_bytes(flat.astype("<u2").tobytes(), "little")


def unpack_iq(value: int, count: int) -> np.ndarray:
    raw = int(value).to_bytes(4 * count, "little")
    return np.frombuffer(raw, dtype="<i2").astype(np.int64).reshape(count, 2)


def pack_out_user(section_id, prb, re, saturated) -> int:
    return ((section_id & 0xFFFF) | (prb & 0x1FF) << 16 | (re & 0xF) << 25
            | (int(bool(saturated)) << 29))


def unpack_out_user(value: int) -> dict:
    return {"section_id": value & 0xFFFF, "prb": (value >> 16) & 0x1FF,
            "re": (value >> 25) & 0xF, "saturated": (value >> 29) & 1,
            "reserved": (value >> 30) & 3}


def sample_user(mark, tag=0) -> int:
    return int(bool(mark)) | (tag & 0xF) << 1


def weight_beats(row) -> list:
    """tdata of each beat of a transfer of one beam row (A, 2)."""
    row = np.asarray(row, dtype=np.int64)
    return [pack_iq(row[j:j + WEIGHTS_BEAT]) for j in range(0, len(row), WEIGHTS_BEAT)]


# =============================================================================
# Descriptors
# =============================================================================

@dataclass
class Descriptor:
    beams: tuple = (0,) * DESC_BEAMS
    section_id: int = 0
    tag: int = 0
    start_prb: int = 0
    prb_count: int = 1
    layers: int = 1
    shift: int = 0
    reserved: int = 0

    FIELDS = (("section_id", 128, 16), ("tag", 144, 4), ("start_prb", 148, 9),
              ("prb_count", 157, 9), ("layers", 166, 5), ("shift", 171, 4),
              ("reserved", 175, 17))

    def pack(self) -> int:
        beams = tuple(self.beams) + (0,) * (DESC_BEAMS - len(self.beams))
        value = 0
        for layer, beam in enumerate(beams):
            value |= (beam & 0xFF) << (8 * layer)
        for name, lsb, width in self.FIELDS:
            value |= (getattr(self, name) & ((1 << width) - 1)) << lsb
        return value

    @classmethod
    def unpack(cls, value: int) -> "Descriptor":
        value = int(value)
        beams = tuple((value >> (8 * layer)) & 0xFF for layer in range(DESC_BEAMS))
        fields = {name: (value >> lsb) & ((1 << width) - 1)
                  for name, lsb, width in cls.FIELDS}
        return cls(beams=beams, **fields)

    def check(self, cfg) -> str:
        """'dropped' for L or count 0, else 'invalid' or 'valid'."""
        if self.layers == 0 or self.prb_count == 0:
            return "dropped"
        if self.layers > cfg.max_layers:
            return "invalid"
        if self.start_prb + self.prb_count > cfg.prb_limit:
            return "invalid"
        if any(beam >= cfg.beams for beam in self.beams[:self.layers]):
            return "invalid"
        return "valid"


# =============================================================================
# Arithmetic
# =============================================================================

def round_shift(v, n):
    """v / 2^n rounded to nearest, ties to even, in exact integers. Works on
    Python integers and on int64 arrays."""
    q = v >> n
    r = v - (q << n)
    half = 1 << (n - 1)
    up = (r > half) | ((r == half) & ((q & 1) == 1))
    if isinstance(up, np.ndarray):
        return q + up.astype(np.int64)
    return q + int(up)


def saturate(v):
    """Clipped value and saturated flag."""
    if isinstance(v, np.ndarray):
        return np.clip(v, SAMPLE_MIN, SAMPLE_MAX), (v < SAMPLE_MIN) | (v > SAMPLE_MAX)
    return min(max(v, SAMPLE_MIN), SAMPLE_MAX), not SAMPLE_MIN <= v <= SAMPLE_MAX


def prb_sums(samples, weights):
    """Exact sums (12, A, 2) of a PRB: samples (L, 12, 2), weights (L, A, 2)."""
    x = np.asarray(samples, dtype=np.int64)
    w = np.asarray(weights, dtype=np.int64)
    xi, xq = x[..., 0], x[..., 1]
    wi, wq = w[..., 0], w[..., 1]
    real = xi.T @ wi - xq.T @ wq
    imag = xq.T @ wi + xi.T @ wq
    return np.stack((real, imag), axis=-1)


def prb_result(samples, weights, shift):
    """Rounded, saturated outputs (12, A, 2) and the saturated flag per RE."""
    rounded = round_shift(prb_sums(samples, weights), ROUND_BASE + shift)
    clipped, flags = saturate(rounded)
    return clipped, flags.reshape(PRB_RES, -1).any(axis=1)


def component_reference(samples, weights, shift):
    """One output component pair from plain Python integers, for cross-checks:
    samples and weights are lists of (I, Q) over the layers."""
    real = sum(wi * xi - wq * xq for (xi, xq), (wi, wq) in zip(samples, weights))
    imag = sum(wi * xq + wq * xi for (xi, xq), (wi, wq) in zip(samples, weights))
    n = ROUND_BASE + shift
    out = []
    flag = False
    for v in (real, imag):
        q, r = divmod(v, 1 << n)
        if r > 1 << (n - 1) or (r == 1 << (n - 1) and q % 2 == 1):
            q += 1
        value, sat = saturate(q)
        out.append(value)
        flag |= sat
    return tuple(out), flag


# =============================================================================
# PRB jobs and output beats
# =============================================================================

@dataclass
class PrbJob:
    section_id: int
    prb: int
    section_last: bool
    shift: int
    beams: tuple
    samples: np.ndarray
    ready_cycle: int
    section: int
    filled: bool = False

    @property
    def layers(self):
        return len(self.beams)


@dataclass
class OutBeat:
    tdata: int
    tuser: int
    tlast: int
    valid_cycle: int = 0
    cycle: int = 0
    epoch: int = 0


def expected_beats(cfg, job, weights):
    """The 12 (tdata, tuser, tlast) of a job under the weights (L, A, 2)."""
    out, flags = prb_result(job.samples, weights, job.shift)
    beats = []
    for re in range(PRB_RES):
        tuser = pack_out_user(job.section_id, job.prb, re, flags[re])
        beats.append((pack_iq(out[re]), tuser, int(job.section_last and re == PRB_RES - 1)))
    return beats


# =============================================================================
# Ingress: pairing and framing
# =============================================================================

SEEK, OPEN, DISCARD = "seek", "open", "discard"


class Ingress:
    """Sections and descriptors of one reset epoch, fed in acceptance order.
    A marked beat that finds no descriptor waits, with the beats behind it,
    until one is pushed, as the hardware holds TREADY low. The outcome does
    not depend on the interleaving of the two streams or on CTRL.ENABLE.

    counts holds the event counters, and events the (cycle, name) of each
    count, the cycle being that of the transfer that caused it."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.descriptors = deque()
        self.beats = deque()
        self.state = SEEK
        self.section = None
        self.sections = 0
        self.jobs = []
        self.events = []
        self.started = []
        self.counts = {name: 0 for name in ("dropped", "invalid", "short", "long",
                                            "orphan_desc", "orphan_sec", "unmarked")}

    def push_descriptor(self, tdata, cycle=0):
        self.descriptors.append((Descriptor.unpack(tdata), cycle))
        self._drop_heads()
        self._run()

    def push_beat(self, tdata, tuser, tlast, cycle=0):
        self.beats.append((int(tdata), int(tuser), bool(tlast), cycle))
        self._run()

    @property
    def waiting(self):
        return bool(self.beats)

    def _count(self, name, cycle):
        self.counts[name] += 1
        self.events.append((cycle, name))

    def _drop_heads(self):
        while self.descriptors and self.descriptors[0][0].check(self.cfg) == "dropped":
            _, cycle = self.descriptors.popleft()
            self._count("dropped", cycle)

    def _run(self):
        while self.beats:
            tdata, tuser, tlast, cycle = self.beats[0]
            if tuser & 1:
                if self.state == OPEN:
                    self._close_short(cycle)
                self.state = SEEK
                if not self._start(tdata, tuser, tlast, cycle):
                    return
            elif self.state == OPEN:
                self._section_beat(tdata, tlast, cycle)
            elif self.state == DISCARD:
                if tlast:
                    self.state = SEEK
            else:
                self._count("unmarked", cycle)
            self.beats.popleft()

    def _start(self, tdata, tuser, tlast, cycle):
        tag = (tuser >> 1) & 0xF
        while True:
            if not self.descriptors:
                return False
            desc, _ = self.descriptors[0]
            distance = (tag - desc.tag) % TAG_MODULO
            if distance == 0:
                break
            if distance < 8:
                self.descriptors.popleft()
                self._count("orphan_desc", cycle)
                self._drop_heads()
                continue
            self._count("orphan_sec", cycle)
            self.state = SEEK if tlast else DISCARD
            return True

        self.descriptors.popleft()
        self._drop_heads()
        if desc.check(self.cfg) != "valid":
            self._count("invalid", cycle)
            self.state = SEEK if tlast else DISCARD
            return True
        layers = desc.layers
        self.section = {"desc": desc, "index": self.sections, "done": 0,
                        "samples": np.zeros((layers, PRB_RES, 2), dtype=np.int64), "beat": 0}
        self.started.append((desc, cycle))
        self.sections += 1
        self.state = OPEN
        self._section_beat(tdata, tlast, cycle)
        return True

    def _section_beat(self, tdata, tlast, cycle):
        section = self.section
        desc = section["desc"]
        index = section["beat"]
        layer, half = divmod(index, 2)
        section["samples"][layer, HALF_RES * half:HALF_RES * (half + 1)] = \
            unpack_iq(tdata, HALF_RES)
        section["beat"] += 1
        if section["beat"] == 2 * desc.layers:
            self._complete_prb(cycle, False)
        if section["done"] == desc.prb_count:
            self.section = None
            if tlast:
                self.state = SEEK
            else:
                self._count("long", cycle)
                self.state = DISCARD
        elif tlast:
            self._close_short(cycle)

    def _close_short(self, cycle):
        section = self.section
        self._count("short", cycle)
        if section["beat"]:
            self._complete_prb(cycle, True)
        while section["done"] < section["desc"].prb_count:
            self._complete_prb(cycle, True)
        self.section = None
        self.state = SEEK

    def _complete_prb(self, cycle, filled):
        section = self.section
        desc = section["desc"]
        index = section["done"]
        self.jobs.append(PrbJob(section_id=desc.section_id, prb=desc.start_prb + index,
                                section_last=index == desc.prb_count - 1, shift=desc.shift,
                                beams=tuple(desc.beams[:desc.layers]),
                                samples=section["samples"], ready_cycle=cycle,
                                section=section["index"], filled=filled))
        section["samples"] = np.zeros((desc.layers, PRB_RES, 2), dtype=np.int64)
        section["beat"] = 0
        section["done"] += 1


# =============================================================================
# Weight port and beam table
# =============================================================================

# A write is made at the first PRB boundary after its transfer's last beat
# (Beamforming Weight Applicator Interface, Section 6.2), and a clear at the
# first one from the cycle after its CLEAR_BEAMS access phase (Section 6.3),
# so both apply after the cycle of the event. A PRB issues its first step only after its last sample beat is
# taken, and a boundary comes between any event and that step, so the PRB
# must see every event of an earlier cycle than that beat. An event in the
# same cycle may be seen or not.
#
# A pass's results reach a result slot D cycles after its last step
# (Section 5.2), so a PRB of L layers issues its first step at least
# L - 1 + D cycles before its first output beat is valid, and an event it
# sees came at least two cycles before that step. The upper bound keeps two
# cycles in hand.
RESULT_DELAY   = 7
UPPER_MARGIN   = 2


def latest_seen(first_valid, layers):
    """Last cycle of an event that a PRB of L layers whose first output beat
    is valid in first_valid can see."""
    return first_valid - layers - RESULT_DELAY - 1 + UPPER_MARGIN


def events_forced(cycles, ready_cycle):
    """Number of events, from their sorted cycles, that a PRB whose last
    sample beat came in ready_cycle must see."""
    return int(np.searchsorted(cycles, ready_cycle, side="left"))


def events_possible(cycles, first_valid, layers):
    """Number of events, from their sorted cycles, that a PRB may see."""
    return int(np.searchsorted(cycles, latest_seen(first_valid, layers), side="right"))


@dataclass
class TableEvent:
    kind: str
    cycle: int
    beam: int = -1
    row: np.ndarray = None
    racing: bool = False


class WeightPort:
    """Framing of weight transfers. A transfer is the run of beats up to the
    first TLAST, written when it has A/8 beats of one beam ID in range."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.current = []
        self.writes = []
        self.discards = []

    def push_beat(self, tdata, tuser, tlast, cycle=0):
        self.current.append((int(tdata), int(tuser)))
        if not tlast:
            return None
        beats, self.current = self.current, []
        beam = beats[0][1]
        good = (len(beats) == self.cfg.weight_beats
                and all(user == beam for _, user in beats)
                and beam < self.cfg.beams)
        if not good:
            self.discards.append(cycle)
            return None
        row = np.concatenate([unpack_iq(data, WEIGHTS_BEAT) for data, _ in beats])
        event = TableEvent("write", cycle, beam, row)
        self.writes.append(event)
        return event

    @property
    def partial(self):
        return bool(self.current)


class BeamTable:
    """Beam table states of one reset epoch. State 0 has every beam
    unloaded, and state j is the table after the first j events (writes at
    their last beat, clears at their access phase, a write first when both
    fall in one cycle).

    A write whose last beat came no later than a clear's access phase and
    that the weight port's TREADY does not show as written before it races
    the clear: it is written and cleared, or discarded. Its state stays in
    the sequence, and the counters allow both outcomes. A PRB that must see
    such a write sees it or the clear after it, because a discarded write
    ends at the boundary where the clear applies."""

    def __init__(self, cfg, writes, clears, ready_cycles=None):
        self.cfg = cfg
        merged = [(event.cycle, 0, event) for event in writes]
        merged += [(cycle, 1, TableEvent("clear", cycle)) for cycle in clears]
        merged.sort(key=lambda item: (item[0], item[1]))
        self.events = [item[2] for item in merged]
        ready = np.asarray(sorted(ready_cycles or []), dtype=np.int64)
        self.history = {}
        self.loaded = set()
        self.racing = 0
        last_write = None
        for index, event in enumerate(self.events, start=1):
            if event.kind == "write":
                self.history.setdefault(event.beam, [(0, None)]).append((index, event.row))
                self.loaded.add(event.beam)
                last_write = event
                continue
            if last_write is not None and not _seen_ready(ready, last_write.cycle,
                                                          event.cycle):
                last_write.racing = True
                self.racing += 1
            last_write = None
            for beam in self.loaded:
                self.history[beam].append((index, None))
            self.loaded = set()
        self.cycles = np.asarray([event.cycle for event in self.events], dtype=np.int64)

    @property
    def states(self):
        return len(self.events) + 1

    def version(self, beam, state):
        """Index of the beam's entry in force in a state (0: never written)."""
        entries = self.history.get(beam)
        if not entries:
            return 0
        return bisect_right(entries, state, key=lambda entry: entry[0]) - 1

    def row(self, beam, state):
        entries = self.history.get(beam)
        if not entries:
            return None
        return entries[self.version(beam, state)][1]

    def weights(self, beams, state):
        """Weights (L, A, 2) of the beams in a state, and the unloaded count."""
        rows = np.zeros((len(beams), self.cfg.antennas, 2), dtype=np.int64)
        unloaded = 0
        for layer, beam in enumerate(beams):
            row = self.row(beam, state)
            if row is None:
                unloaded += 1
            else:
                rows[layer] = row
        return rows, unloaded

    def forced(self, ready_cycle):
        """Lowest state a PRB whose last sample beat came in ready_cycle may use."""
        return events_forced(self.cycles, ready_cycle)

    def possible(self, first_valid, layers):
        """Highest state a PRB of L layers whose first output beat is valid
        in first_valid may use."""
        return events_possible(self.cycles, first_valid, layers)


def _spans(states):
    """Sorted states as runs, such as 3-5, 9."""
    runs = []
    for state in states:
        if runs and state == runs[-1][1] + 1:
            runs[-1][1] = state
        else:
            runs.append([state, state])
    text = ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in runs)
    return text or "none"


def _seen_ready(ready, start, end):
    """Whether a TREADY-high cycle lies in (start, end]."""
    if len(ready) == 0:
        return False
    position = int(np.searchsorted(ready, start, side="right"))
    return position < len(ready) and ready[position] <= end


# =============================================================================
# Scoreboard
# =============================================================================

@dataclass
class PrbMatch:
    job: PrbJob
    state: int
    beats: list
    unloaded: tuple = (0, 0)

    @property
    def first_valid(self):
        return self.beats[0].valid_cycle

    @property
    def latency(self):
        return self.first_valid - self.job.ready_cycle


@dataclass
class EpochResult:
    matches: list = field(default_factory=list)
    errors: list = field(default_factory=list)
    expected_prbs: int = 0


class Scoreboard:
    """Compares the output beats of one epoch with the jobs of the model.
    Each PRB must equal its job under one beam-table state, the states never
    go backwards from one PRB to the next, and a state holds every event
    before the PRB's last sample beat and none after the latest cycle that
    its first output beat allows."""

    def __init__(self, cfg, max_errors=40):
        self.cfg = cfg
        self.max_errors = max_errors

    def check(self, jobs, table, beats, complete=True) -> EpochResult:
        result = EpochResult(expected_prbs=len(jobs))
        errors = result.errors
        total = PRB_RES * len(jobs)
        if len(beats) > total:
            errors.append(f"{len(beats)} output beats, the model expects {total}")
        elif complete and len(beats) < total:
            errors.append(f"{len(beats)} output beats, the model expects {total}")
        groups = [beats[i:i + PRB_RES] for i in range(0, min(len(beats), total), PRB_RES)]

        previous = 0
        candidates = []
        for number, (job, observed) in enumerate(zip(jobs, groups)):
            low = max(previous, table.forced(job.ready_cycle))
            high = table.possible(observed[0].valid_cycle, job.layers)
            if low > high:
                errors.append(f"PRB {number} (section {job.section_id:#x} PRB {job.prb}, "
                              f"L {job.layers}, last sample beat {job.ready_cycle}, first "
                              f"output {observed[0].valid_cycle}): must use state {low} or "
                              f"later but its output allows state {high} at most")
                low = high = max(previous, min(low, high))
            found, matching = self._search(table, job, observed, low, high)
            if found is None:
                errors.append(self._describe(number, table, job, observed, low, high))
                found = low
                matching = [low]
            candidates.append((number, job, observed, matching))
            previous = found
            result.matches.append(PrbMatch(job, found, observed))
            if len(errors) >= self.max_errors:
                errors.append("further comparisons skipped")
                return result

        # Latest feasible state of each PRB, for the range of the unloaded count
        upper = None
        for match, (_, job, _, matching) in zip(reversed(result.matches), reversed(candidates)):
            fits = [state for state in matching if upper is None or state <= upper]
            top = max(fits) if fits else match.state
            counts = [table.weights(job.beams, state)[1] for state in matching
                      if match.state <= state <= top]
            counts = counts or [table.weights(job.beams, match.state)[1]]
            match.unloaded = (min(counts), max(counts))
            upper = top
        return result

    def _search(self, table, job, observed, low, high):
        """First state in [low, high] under which the PRB matches, and every
        matching state in the range."""
        cache = {}
        found = None
        matching = []
        for state in range(low, high + 1):
            key = tuple(table.version(beam, state) for beam in job.beams)
            if key not in cache:
                weights, _ = table.weights(job.beams, state)
                expected = expected_beats(self.cfg, job, weights)
                cache[key] = all(
                    (beat.tdata, beat.tuser, beat.tlast) == expect
                    for beat, expect in zip(observed, expected))
            if cache[key]:
                matching.append(state)
                if found is None:
                    found = state
        return found, matching

    def _describe(self, number, table, job, observed, state, high):
        weights, _ = table.weights(job.beams, state)
        expected = expected_beats(self.cfg, job, weights)
        _, elsewhere = self._search(table, job, observed, 0, table.states - 1)
        cycles = [int(cycle) for cycle in table.cycles[max(state - 2, 0):high + 2]]
        head = (f"PRB {number} (section {job.section_id:#x} PRB {job.prb}, L {job.layers}, "
                f"S {job.shift}, last sample beat {job.ready_cycle}, first output "
                f"{observed[0].valid_cycle}) matches no table state from {state} to {high} "
                f"(table events around them in cycles {cycles}), but matches states "
                f"{_spans(elsewhere)}; from state {state}:")
        for re, (beat, (data, user, last)) in enumerate(zip(observed, expected)):
            if (beat.tdata, beat.tuser, beat.tlast) == (data, user, last):
                continue
            parts = []
            if beat.tuser != user:
                parts.append(f"tuser {unpack_out_user(beat.tuser)} expected "
                             f"{unpack_out_user(user)}")
            if beat.tlast != last:
                parts.append(f"tlast {beat.tlast} expected {last}")
            if beat.tdata != data:
                got = unpack_iq(beat.tdata, self.cfg.antennas)
                want = unpack_iq(data, self.cfg.antennas)
                antenna = int(np.argmax((got != want).any(axis=1)))
                parts.append(f"antenna {antenna} {tuple(map(int, got[antenna]))} expected "
                             f"{tuple(map(int, want[antenna]))}")
            return f"{head} beat {re} (cycle {beat.cycle}): " + ", ".join(parts)
        return f"{head} beat count"


# =============================================================================
# Whole-epoch model and counters
# =============================================================================

@dataclass
class EpochLog:
    """Transfers accepted in one reset epoch, with their cycles."""
    descriptors: list = field(default_factory=list)
    samples: list = field(default_factory=list)
    weights: list = field(default_factory=list)
    clears: list = field(default_factory=list)
    stats_clears: list = field(default_factory=list)
    outputs: list = field(default_factory=list)
    weight_ready: list = field(default_factory=list)

    def to_record(self) -> dict:
        """Plain lists for a JSON file: data words in hex, the TREADY-high
        cycles of the weight port as inclusive runs."""
        runs = []
        for cycle in map(int, self.weight_ready):
            if runs and cycle == runs[-1][1] + 1:
                runs[-1][1] = cycle
            else:
                runs.append([cycle, cycle])

        def beat(tdata, *rest):
            return [f"{int(tdata):x}"] + [int(value) for value in rest]

        return {
            "descriptors": [beat(*item) for item in self.descriptors],
            "samples": [beat(*item) for item in self.samples],
            "weights": [beat(*item) for item in self.weights],
            "clears": [int(cycle) for cycle in self.clears],
            "stats_clears": [int(cycle) for cycle in self.stats_clears],
            "outputs": [beat(out.tdata, out.tuser, out.tlast, out.valid_cycle, out.cycle)
                        for out in self.outputs],
            "weight_ready": runs}

    @classmethod
    def from_record(cls, record: dict) -> "EpochLog":
        log = cls()
        log.descriptors = [(int(tdata, 16), cycle) for tdata, cycle in record["descriptors"]]
        log.samples = [(int(tdata, 16), tuser, tlast, cycle)
                       for tdata, tuser, tlast, cycle in record["samples"]]
        log.weights = [(int(tdata, 16), tuser, tlast, cycle)
                       for tdata, tuser, tlast, cycle in record["weights"]]
        log.clears = list(record["clears"])
        log.stats_clears = list(record["stats_clears"])
        log.outputs = [OutBeat(int(tdata, 16), tuser, tlast, valid, cycle)
                       for tdata, tuser, tlast, valid, cycle in record["outputs"]]
        log.weight_ready = [cycle for first, last in record["weight_ready"]
                            for cycle in range(first, last + 1)]
        return log


class EpochModel:
    """Model of one epoch built from its log: ingress jobs, beam table and
    the comparison of the output beats."""

    def __init__(self, cfg, log):
        self.cfg = cfg
        self.log = log
        self.ingress = Ingress(cfg)
        stream = [(cycle, 0, tdata, 0, 0) for tdata, cycle in log.descriptors]
        stream += [(cycle, 1, tdata, tuser, tlast) for tdata, tuser, tlast, cycle
                   in log.samples]
        stream.sort(key=lambda item: (item[0], item[1]))
        for cycle, kind, tdata, tuser, tlast in stream:
            if kind == 0:
                self.ingress.push_descriptor(tdata, cycle)
            else:
                self.ingress.push_beat(tdata, tuser, tlast, cycle)
        self.port = WeightPort(cfg)
        for tdata, tuser, tlast, cycle in log.weights:
            self.port.push_beat(tdata, tuser, tlast, cycle)
        self.table = BeamTable(cfg, self.port.writes, log.clears, log.weight_ready)
        self.board = Scoreboard(cfg)
        self.result = None

    @property
    def jobs(self):
        return self.ingress.jobs

    def compare(self, complete=True) -> EpochResult:
        self.result = self.board.check(self.jobs, self.table, self.log.outputs, complete)
        return self.result

    def counter_ranges(self, after=None):
        """Expected (low, high) of every counter, counting the events after
        cycle after (the last STATS_CLEAR access), or all of the epoch."""
        if self.result is None:
            self.compare()
        start = -1 if after is None else after
        ranges = {}
        taken = [beat for beat in self.log.outputs if beat.cycle > start]
        users = [unpack_out_user(beat.tuser) for beat in taken]
        ranges["sections"] = _point(sum(beat.tlast for beat in taken))
        ranges["prbs"] = _point(sum(user["re"] == PRB_RES - 1 for user in users))
        ranges["beats"] = _point(len(taken))
        ranges["saturated"] = _point(sum(user["saturated"] for user in users))
        for name in self.ingress.counts:
            ranges[name] = _point(sum(1 for cycle, kind in self.ingress.events
                                      if kind == name and cycle > start))
        low = high = 0
        for match in self.result.matches:
            if match.first_valid > start:
                low += match.unloaded[0]
                high += match.unloaded[1]
        ranges["unloaded"] = (low, high)
        writes = [event for event in self.port.writes if event.cycle > start]
        racing = sum(1 for event in writes if event.racing)
        discards = sum(1 for cycle in self.port.discards if cycle > start)
        ranges["weights_written"] = (len(writes) - racing, len(writes))
        ranges["weights_discarded"] = (discards, discards + racing)
        return ranges


def _point(value):
    return (value, value)


def check_counters(cfg, ranges, read) -> list:
    """Counter values read against the expected ranges, modulo the counter
    width. The written and discarded weight counts share their racing writes,
    so their sum must be exact."""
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
            errors.append(f"counter {name} reads {value}, expected {shown} "
                          f"modulo 2^{cfg.counter_w}")
    total = ranges["weights_written"][1] + ranges["weights_discarded"][0]
    pair = read["weights_written"] + read["weights_discarded"]
    if (pair - total) % modulo:
        errors.append(f"weights written plus discarded read {pair}, expected {total} "
                      f"modulo 2^{cfg.counter_w}")
    return errors
