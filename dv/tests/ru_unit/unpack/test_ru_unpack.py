# =============================================================================
# test_ru_unpack.py : downlink unpack unit against its own cut model
# =============================================================================

from collections import Counter, deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_NS = 4
BEAT_BYTES = 32
HEADER_BYTES = 6
PAYLOAD_BYTES = 48
PRB_LIMIT = 273
STREAMS = 16
SEQ_MOD = 1024
CREDIT_SLOTS = 8
WINDOW_ROOM = 96
INPUT_BUFFER_BEATS = 2
ITEM_LATENCY = 14
PROMPT_CREDIT_DELAY = 12
IDLE_WITHIN = 16
WATCHDOG_CYCLES = 400_000

MODES = ("header", "record", "tail", "discard")

# Mode changes of the cutter that the error tests must reach
MODE_CHANGES = {
    ("header", "record"), ("header", "tail"), ("header", "discard"),
    ("record", "tail"), ("record", "header"), ("record", "discard"),
    ("tail", "header"), ("tail", "discard"), ("discard", "header"),
}

ERRORS = ("bad_header", "bad_record", "short_packet", "long_packet", "tkeep", "seq_gap")

# Field width W of each method code; modulation takes W = k from the parameter
WIDTHS = {0: 16, 1: 8, 2: 9, 3: 12, 4: 14, 5: 8, 6: 10}


# =============================================================================
# Reference model
# =============================================================================


def field_width(code, step):
    """W of a record header byte, or None when the record is not defined."""
    method, param = code >> 4, code & 0xF
    if method == 0:
        return 16 if param == 0 else None
    if 1 <= method <= 4:
        return WIDTHS[method] if param <= 9 else None
    if method in (5, 6):
        return WIDTHS[method]
    if method == 7:
        return param if 1 <= param <= 5 and step != 0 else None
    return None


def parse_header(data):
    value = int.from_bytes(bytes(data[:HEADER_BYTES]), "big")
    return dict(
        stream=value >> 44,
        start=(value >> 35) & 0x1FF,
        count=(value >> 26) & 0x1FF,
        seq=(value >> 16) & 0x3FF,
        step=value & 0xFFFF,
    )


@dataclass
class Item:
    fill: int
    method: int
    param: int
    payload: bytes
    step: int
    stream: int
    prb: int
    seq: int
    first: int
    last: int
    cause: int = -1

    def key(self):
        return (self.fill, self.method, self.param, self.step, self.stream, self.prb,
                self.seq, self.first, self.last)


def contiguous(keep):
    return keep & (keep + 1) == 0


class UnpackModel:
    """The cut rules of the RU interface specification, Sections 3.1, 3.3 and 3.5,
    applied to the beats in the order the port takes them. Each item keeps
    the index of the beat that completes it or that causes its zero fill."""

    def __init__(self, expected, prb_limit=PRB_LIMIT):
        self.prb_limit = prb_limit
        self.expected = expected
        self.items = []
        self.events = Counter()
        self.record_offsets = set()
        self.end_offsets = set()

    def run(self, beats):
        """beats: (data bytes, keep, last) in the order taken. A packet that
        has not ended yields the items that its bytes already settle."""
        data, where, broken_at = [], [], None
        for index, (raw, keep, last) in enumerate(beats):
            if broken_at is None:
                if not contiguous(keep):
                    broken_at = index
                else:
                    count = bin(keep).count("1")
                    data.extend(raw[:count])
                    where.extend((index, offset) for offset in range(count))
            if last:
                end = broken_at if broken_at is not None else index
                self.packet(data, where, True, broken_at is not None, end)
                data, where, broken_at = [], [], None
        if data or broken_at is not None:
            self.packet(data, where, broken_at is not None, broken_at is not None, broken_at)
        return self.items, self.events

    def packet(self, data, where, closed, tkeep_end, end_beat):
        events = self.events
        if len(data) < HEADER_BYTES:
            if closed:
                events["tkeep" if tkeep_end else "bad_header"] += 1
            return
        header = parse_header(data)
        count, start, step = header["count"], header["start"], header["step"]
        if count == 0 or start + count > self.prb_limit:
            events["bad_header"] += 1
            return
        stream, seq = header["stream"], header["seq"]
        if stream in self.expected and self.expected[stream] != seq:
            events["seq_gap"] += 1
        self.expected[stream] = (seq + 1) % SEQ_MOD

        def sideband(index):
            return dict(step=step, stream=stream, prb=start + index, seq=seq,
                        first=int(index == 0), last=int(index == count - 1))

        def fill_from(index, cause):
            for rest in range(index, count):
                self.items.append(Item(fill=1, method=0, param=0, payload=bytes(PAYLOAD_BYTES),
                                       cause=cause, **sideband(rest)))

        position = HEADER_BYTES
        for index in range(count):
            if position < len(data):
                code = data[position]
                width = field_width(code, step)
                if width is None:
                    events["bad_record"] += 1
                    fill_from(index, where[position][0])
                    return
                size = 1 + 3 * width
                if position + size <= len(data):
                    self.record_offsets.add(where[position][1])
                    self.end_offsets.add(where[position + size - 1][1])
                    self.items.append(Item(
                        fill=0, method=code >> 4, param=code & 0xF,
                        payload=bytes(data[position + 1:position + size]),
                        cause=where[position + size - 1][0], **sideband(index)))
                    position += size
                    continue
            if not closed:
                return
            events["tkeep" if tkeep_end else "short_packet"] += 1
            fill_from(index, end_beat)
            return
        if position < len(data):
            events["long_packet"] += 1
        elif closed and tkeep_end:
            events["tkeep"] += 1


# =============================================================================
# Traffic
# =============================================================================


@dataclass
class Pause:
    cycles: int


@dataclass
class Beat:
    data: bytes
    keep: int
    last: bool

    @property
    def word(self):
        return int.from_bytes(self.data, "little")


class Traffic:
    """Engine packets, split into beats, with the errors of Section 3.5."""

    def __init__(self, rng):
        self.rng = rng
        self.next_seq = [0] * STREAMS

    def reset(self):
        self.next_seq = [0] * STREAMS

    def integer(self, low, high):
        return int(self.rng.integers(low, high + 1))

    def record(self, step, method=None, param=None):
        rng = self.rng
        if method is None:
            choices = [0, 1, 2, 3, 4, 5, 6] + ([7, 7] if step else [])
            method = int(rng.choice(choices))
        if param is not None:
            pass
        elif method == 0:
            param = 0
        elif method <= 4:
            param = self.integer(0, 9)
        elif method <= 6:
            param = self.integer(0, 15)
        else:
            param = self.integer(1, 5)
        width = field_width((method << 4) | param, step)
        return bytes([(method << 4) | param]) + rng.bytes(3 * width)

    def undefined_code(self, step):
        rng = self.rng
        kind = self.integer(0, 4)
        if kind == 0:
            return (self.integer(8, 15) << 4) | self.integer(0, 15)
        if kind == 1:
            return self.integer(1, 15)
        if kind == 2:
            return (self.integer(1, 4) << 4) | self.integer(10, 15)
        if kind == 3 or step != 0:
            return 0x70 | int(rng.choice([0, 6, 7, 8, 15]))
        return 0x70 | self.integer(1, 5)

    def section(self, count=None, method=None, stream=None, step=None, seq_skip=0,
                start=None, param=None):
        rng = self.rng
        count = self.integer(1, 12) if count is None else count
        start = self.integer(0, PRB_LIMIT - count) if start is None else start
        stream = self.integer(0, STREAMS - 1) if stream is None else stream
        if step is None:
            step = 0 if rng.random() < 0.05 and method != 7 else self.integer(1, 0xFFFF)
        seq = (self.next_seq[stream] + seq_skip) % SEQ_MOD
        self.next_seq[stream] = (seq + 1) % SEQ_MOD
        value = (stream << 44) | (start << 35) | (count << 26) | (seq << 16) | step
        records = [self.record(step, method, param) for _ in range(count)]
        return value.to_bytes(HEADER_BYTES, "big"), records, step

    def packet(self, **kwargs):
        header, records, _ = self.section(**kwargs)
        return header + b"".join(records)

    def small_records(self, count):
        """Modulation records of k = 1, four bytes each."""
        return self.packet(count=count, method=7, param=1, step=self.integer(1, 0xFFFF))

    def noise(self, count):
        return self.rng.bytes(count)

    def beats(self, data, flush=0.0, empty=0.0, empty_last=0.0, first=None, close=True):
        """Beats of one packet. A flush ends a beat early inside the packet,
        and empty beats hold no bytes. Without close the packet goes on."""
        rng = self.rng
        beats = []
        position = 0
        while position < len(data):
            take = min(BEAT_BYTES, len(data) - position)
            if first is not None and position == 0:
                take = min(first, take)
            elif flush and rng.random() < flush:
                take = self.integer(1, take)
            chunk = data[position:position + take]
            beats.append(Beat(chunk + self.noise(BEAT_BYTES - take), (1 << take) - 1, False))
            position += take
            if empty and rng.random() < empty:
                beats.append(Beat(self.noise(BEAT_BYTES), 0, False))
        if not close:
            return beats
        if not beats or (empty_last and rng.random() < empty_last):
            beats.append(Beat(self.noise(BEAT_BYTES), 0, True))
        beats[-1].last = True
        return beats

    def broken_keep(self):
        while True:
            keep = int(self.rng.integers(1, 1 << BEAT_BYTES, dtype=np.int64))
            if not contiguous(keep):
                return keep

    def break_beat(self, beats, index):
        """TKEEP not contiguous on one beat. The beats behind it up to TLAST
        stay, and the unit must drop them."""
        beat = beats[index]
        beats[index] = Beat(self.noise(BEAT_BYTES), self.broken_keep(), beat.last)
        return beats

    def error_packet(self, kind, flush=0.0):
        """One packet with the named error of Section 3.5."""
        rng = self.rng
        if kind == "count_zero":
            header, _, _ = self.section()
            value = int.from_bytes(header, "big") & ~(0x1FF << 26)
            return self.beats(value.to_bytes(HEADER_BYTES, "big") + self.noise(self.integer(0, 80)),
                              flush)
        if kind == "range":
            count = self.integer(1, 273)
            start = self.integer(PRB_LIMIT - count + 1, 511)
            stream = self.integer(0, STREAMS - 1)
            value = (stream << 44) | (start << 35) | (count << 26) | self.integer(0, 0x3FFFFFF)
            return self.beats(value.to_bytes(HEADER_BYTES, "big") + self.noise(self.integer(0, 80)),
                              flush)
        if kind == "header_cut":
            return self.beats(self.packet()[:self.integer(0, HEADER_BYTES - 1)], flush)
        if kind == "bad_record":
            header, records, step = self.section(count=self.integer(1, 20))
            index = self.integer(0, len(records) - 1)
            records[index] = bytes([self.undefined_code(step)]) + records[index][1:]
            data = header + b"".join(records)
            if rng.random() < 0.3:
                data = data[:HEADER_BYTES + sum(map(len, records[:index])) + 1]
            return self.beats(data, flush)
        if kind == "short":
            data = self.packet(count=self.integer(1, 20))
            return self.beats(data[:self.integer(HEADER_BYTES, len(data) - 1)], flush,
                              empty_last=0.3)
        if kind == "long":
            return self.beats(self.packet() + self.noise(self.integer(1, 100)), flush,
                              empty_last=0.2)
        if kind == "tkeep":
            beats = self.beats(self.packet(count=self.integer(1, 12)), flush)
            if rng.random() < 0.3:
                beats.append(Beat(self.noise(BEAT_BYTES), 0, True))
                beats[-2].last = False
            index = self.integer(0, len(beats) - 1)
            beats = self.break_beat(beats, index)
            if rng.random() < 0.5:
                # bytes of the broken packet behind the broken beat
                for beat in beats[index + 1:]:
                    beat.keep = (1 << BEAT_BYTES) - 1 if not beat.last else beat.keep
            return beats
        if kind == "seq_gap":
            return self.beats(self.packet(seq_skip=self.integer(1, SEQ_MOD - 1)), flush)
        if kind == "mod_step_zero":
            # a modulation record is not defined in a section with step 0
            header, records, _ = self.section(count=self.integer(1, 8), step=0)
            index = self.integer(0, len(records) - 1)
            k = self.integer(1, 5)
            records[index] = bytes([0x70 | k]) + self.noise(3 * k)
            return self.beats(header + b"".join(records), flush)

        # The packet's bytes so far end on a record boundary and the rest
        # comes after a pause, so the unit decides before it sees the end.
        pause = Pause(self.integer(3, 12))
        if kind == "tail_long":
            beats = self.beats(self.packet(count=self.integer(1, 6)), flush, close=False)
            return beats + [pause] + self.beats(self.noise(self.integer(1, 70)), empty_last=0.3)
        if kind == "tail_tkeep":
            beats = self.beats(self.packet(count=self.integer(1, 6)), flush, close=False)
            rest = self.break_beat(self.beats(self.noise(self.integer(0, 70))), 0)
            return beats + [pause] + rest
        if kind == "tail_end":
            beats = self.beats(self.packet(count=self.integer(1, 6)), flush, close=False)
            return beats + [pause, Beat(self.noise(BEAT_BYTES), 0, True)]
        if kind == "boundary_short":
            header, records, _ = self.section(count=self.integer(2, 10))
            data = header + b"".join(records[:self.integer(0, len(records) - 1)])
            beats = self.beats(data, flush, close=False)
            return beats + [pause, Beat(self.noise(BEAT_BYTES), 0, True)]
        if kind == "empty_start":
            beats = self.beats(self.packet(count=self.integer(1, 4)), flush)
            return [Beat(self.noise(BEAT_BYTES), 0, False), pause] + beats
        if kind == "header_pause":
            beats = self.beats(self.packet(count=self.integer(1, 6)), flush,
                               first=self.integer(1, HEADER_BYTES + 2))
            return beats[:1] + [pause] + beats[1:]
        raise ValueError(kind)


ERROR_KINDS = ("count_zero", "range", "header_cut", "bad_record", "short", "long", "tkeep",
               "seq_gap", "mod_step_zero", "tail_long", "tail_tkeep", "tail_end",
               "boundary_short", "empty_start", "header_pause")


# =============================================================================
# Testbench environment
# =============================================================================


@dataclass
class Seen:
    cycle: int
    item: Item


@dataclass
class Phase:
    accepted: list = field(default_factory=list)
    accept_cycles: list = field(default_factory=list)
    items: list = field(default_factory=list)
    events: Counter = field(default_factory=Counter)
    event_cycles: dict = field(default_factory=dict)


class UnpackEnv:
    """Drives the packet port, returns credits and checks every item."""

    def __init__(self, dut):
        self.dut = dut
        self.rng = np.random.default_rng(cocotb.RANDOM_SEED)
        self.traffic = Traffic(self.rng)
        self.cycle = 0
        self.queue = deque()
        self.sent = []
        self.presented = None
        self.pause_until = 0
        self.valid_rate = 1.0
        self.credit_delay = (1, 1)
        self.credit_hold = 0.0
        self.hold_length = (50, 300)
        self.hold_until = 0
        self.enable_toggle = 0.0
        self.enable = 1
        self.returns = deque()
        self.last_return = 0
        self.outstanding = 0
        self.packet_open = False
        self.phase = Phase()
        self.offsets = (set(), set())
        self.latencies = []
        self.worst = (0, None)
        self.gaps = []
        self.totals = Counter()
        self.seq_expected = {}
        self.mode = "header"
        self.mode_changes = Counter()
        self.fill_with_discard = 0

    # -- reset -----------------------------------------------------------------

    def drive_idle(self):
        dut = self.dut
        dut.s_axis_pkt_tvalid.value = 0
        dut.s_axis_pkt_tdata.value = 0
        dut.s_axis_pkt_tkeep.value = 0
        dut.s_axis_pkt_tlast.value = 0
        dut.credit_return.value = 0
        dut.dl_enable.value = self.enable

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.clk.value = 0
        self.drive_idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk)
        assert int(dut.credit_slots.value) == CREDIT_SLOTS, "credit slots differ from the package"
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def reset(self, cycles=2):
        """Reset in the middle of traffic: what came out must be a prefix of
        what the taken beats make, and nothing may come out afterwards."""
        dut = self.dut
        self.check_prefix()
        dut.rst_n.value = 0
        self.drive_idle()
        self.presented = None
        self.mode = "header"
        for _ in range(cycles):
            self.cycle += 1
            await ReadOnly()
            assert int(dut.s_axis_pkt_tready.value) == 0, "TREADY high in reset"
            assert int(dut.item_valid.value) == 0, "item_valid high in reset"
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.returns.clear()
        self.outstanding = 0
        self.packet_open = False
        self.phase = Phase()
        self.seq_expected = {}
        self.traffic.reset()
        # the packet cut off by the reset is not sent again
        while self.queue and not self.queue[0][0]:
            self.queue.popleft()
        self.sent = []

    # -- traffic ----------------------------------------------------------------

    def send(self, entries):
        first = True
        for entry in entries:
            if isinstance(entry, Pause):
                self.queue.append((None, entry))
            else:
                self.queue.append((first, entry))
                first = False

    def send_packets(self, packets, flush=0.0, empty=0.0, **kwargs):
        for _ in range(packets):
            self.send(self.traffic.beats(self.traffic.packet(**kwargs), flush, empty))

    # -- one cycle --------------------------------------------------------------

    async def tick(self):
        dut = self.dut
        rng = self.rng
        self.cycle += 1
        cycle = self.cycle
        assert cycle < WATCHDOG_CYCLES, "watchdog: simulation ran too long"

        # a beat once shown is held until taken
        if self.presented is None and self.queue and self.queue[0][0] is None:
            self.pause_until = cycle + self.queue.popleft()[1].cycles
        if (self.presented is None and self.queue and cycle >= self.pause_until
                and rng.random() < self.valid_rate):
            self.presented = self.queue.popleft()
            beat = self.presented[1]
            dut.s_axis_pkt_tvalid.value = 1
            dut.s_axis_pkt_tdata.value = beat.word
            dut.s_axis_pkt_tkeep.value = beat.keep
            dut.s_axis_pkt_tlast.value = int(beat.last)
        elif self.presented is None:
            dut.s_axis_pkt_tvalid.value = 0

        if self.enable_toggle and rng.random() < self.enable_toggle:
            self.enable ^= 1
            dut.dl_enable.value = self.enable

        credit = 0
        if self.returns and self.returns[0] <= cycle and cycle >= self.hold_until:
            self.returns.popleft()
            credit = 1
        dut.credit_return.value = credit

        await ReadOnly()
        self.observe(cycle, credit)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    def read(self, name):
        return int(getattr(self.dut, name).value)

    def observe(self, cycle, credit):
        read = self.read
        at = f"cycle {cycle}"
        phase = self.phase

        # packet port
        ready = read("s_axis_pkt_tready")
        if not self.packet_open and not self.enable:
            assert not ready, f"{at}: TREADY high between packets with DL_ENABLE clear"
        if self.presented is not None and ready:
            first, beat = self.presented
            assert first == (not self.packet_open), f"{at}: testbench lost a packet start"
            phase.accepted.append((beat.data, beat.keep, beat.last))
            phase.accept_cycles.append(cycle)
            self.sent.append(beat)
            self.packet_open = not beat.last
            self.presented = None

        # items and credits
        valid = read("item_valid")
        if valid:
            assert self.outstanding < CREDIT_SLOTS, f"{at}: item without a credit"
            self.outstanding += 1
            payload = int(self.dut.item_payload.value).to_bytes(PAYLOAD_BYTES, "little")
            item = Item(
                fill=read("item_fill"), method=read("item_method"), param=read("item_param"),
                payload=payload, step=read("item_step"), stream=read("item_stream"),
                prb=read("item_prb"), seq=read("item_seq"), first=read("item_first"),
                last=read("item_last"),
            )
            phase.items.append(Seen(cycle, item))
            delay = int(self.rng.integers(self.credit_delay[0], self.credit_delay[1] + 1))
            when = max(cycle + delay, self.last_return + 1)
            self.last_return = when
            self.returns.append(when)
            if self.credit_hold and self.rng.random() < self.credit_hold:
                low, high = self.hold_length
                self.hold_until = cycle + int(self.rng.integers(low, high + 1))
        if credit:
            self.outstanding -= 1

        # events
        if read("evt_any"):
            prb = read("evt_prb")
            assert prb == valid, f"{at}: PRB event {prb} with item_valid {valid}"
            for name in ("section", "saturated"):
                assert not read("evt_" + name), f"{at}: unpack drove the {name} event"
            if prb:
                method, fill = read("evt_method"), read("evt_fill")
                last = phase.items[-1].item
                assert fill == last.fill, f"{at}: fill event {fill} on item fill {last.fill}"
                assert method == (0 if last.fill else last.method), f"{at}: method event {method}"
            for name in ERRORS:
                if read("evt_" + name):
                    phase.events[name] += 1
                    phase.event_cycles.setdefault(name, []).append(cycle)
        else:
            assert not valid, f"{at}: item without its PRB event"

        # cases reached, read from the cutter's state for coverage only
        mode = MODES[read("probe_mode")]
        if mode != self.mode:
            self.mode_changes[(self.mode, mode)] += 1
            self.mode = mode
        if mode == "discard" and read("probe_filling"):
            self.fill_with_discard += 1

        # busy while a packet is open or an item is on its way
        busy = read("busy")
        if self.packet_open and phase.accept_cycles and phase.accept_cycles[-1] < cycle:
            assert busy, f"{at}: busy low inside a packet"
        if valid:
            assert busy, f"{at}: busy low with item_valid"

    # -- runs -------------------------------------------------------------------

    async def drain(self, limit=200_000):
        """Sends every queued beat, waits for the last item and for busy to
        fall, then checks the phase."""
        for _ in range(limit):
            if not self.queue and self.presented is None and not self.packet_open:
                break
            await self.tick()
        assert not self.queue and self.presented is None, "beats left unsent"
        model = UnpackModel(self.seq_expected)
        items, events = model.run(self.phase.accepted)
        waited = 0
        while len(self.phase.items) < len(items) or self.read_busy():
            await self.tick()
            waited += 1
            assert waited < limit, (
                f"{len(self.phase.items)} of {len(items)} items after {waited} cycles, "
                f"busy {self.read_busy()}"
            )
        # every credit back, so that the next phase starts with all of them
        while self.outstanding:
            await self.tick()
            waited += 1
            assert waited < limit, f"{self.outstanding} credits not returned"
        idle_at = self.cycle
        for _ in range(IDLE_WITHIN):
            await self.tick()
            assert not self.read_busy(), f"cycle {self.cycle}: busy rose with nothing to do"
        self.check_phase(model, items, events, idle_at)

    def set_enable(self, value):
        self.enable = value
        self.dut.dl_enable.value = value

    def read_busy(self):
        return int(self.dut.busy.value)

    def compare(self, index, seen, expect):
        at = f"item {index} (cycle {seen.cycle})"
        got = seen.item
        assert got.key() == expect.key(), f"{at}: got {got}, expected {expect}"
        if expect.fill:
            assert got.payload == bytes(PAYLOAD_BYTES), f"{at}: fill item with a payload"
        else:
            # bytes past the record's own length are free
            size = len(expect.payload)
            assert got.payload[:size] == expect.payload, f"{at}: payload differs"

    def check_phase(self, model, items, events, idle_at):
        phase = self.phase
        assert len(phase.items) == len(items), (
            f"{len(phase.items)} items out, {len(items)} expected"
        )
        for index, (seen, expect) in enumerate(zip(phase.items, items)):
            self.compare(index, seen, expect)
        for name in ERRORS:
            assert phase.events[name] == events[name], (
                f"{name}: {phase.events[name]} counted, {events[name]} expected"
            )
        self.offsets[0].update(model.record_offsets)
        self.offsets[1].update(model.end_offsets)
        for name in ERRORS:
            self.totals[name] += events[name]
        self.totals["items"] += len(items)
        self.totals["fill"] += sum(item.fill for item in items)
        self.totals["packets"] += sum(1 for beat in phase.accepted if beat[2])
        self.timing(items)
        self.phase = Phase()

    def timing(self, items):
        """Latency from the beat that completes an item, or from the item
        before it, and the spacing of items."""
        phase = self.phase
        previous = None
        for seen, expect in zip(phase.items, items):
            accepted = phase.accept_cycles[expect.cause]
            start = accepted if previous is None else max(accepted, previous)
            prompt = self.credit_delay[1] <= PROMPT_CREDIT_DELAY and not self.credit_hold
            self.latencies.append((seen.cycle - start, seen.cycle - accepted, prompt))
            if prompt and seen.cycle - start > self.worst[0]:
                self.worst = (seen.cycle - start, seen.cycle, accepted, previous, expect)
            if previous is not None:
                self.gaps.append(seen.cycle - previous)
            previous = seen.cycle

    def check_prefix(self):
        """Items out before a reset are the first items of the model."""
        model = UnpackModel(dict(self.seq_expected))
        items, events = model.run(self.phase.accepted)
        seen = self.phase.items
        assert len(seen) <= len(items), f"{len(seen)} items out before reset, {len(items)} made"
        for index, (got, expect) in enumerate(zip(seen, items)):
            self.compare(index, got, expect)
        for name in ERRORS:
            assert self.phase.events[name] <= events[name], (
                f"{name}: {self.phase.events[name]} counted before reset, {events[name]} made"
            )
        self.totals["reset_items"] += len(seen)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    def latency_report(self):
        bounded = [bound for bound, _, prompt in self.latencies if prompt]
        raw = [plain for _, plain, prompt in self.latencies if prompt]
        return (max(bounded) if bounded else None, max(raw) if raw else None, len(bounded))


async def start_env(dut):
    env = UnpackEnv(dut)
    await env.start()
    return env


def check_latency(env):
    worst, plain, count = env.latency_report()
    assert count > 0, "no item was timed"
    env.dut._log.info("item latency: %d cycles after the later of its beat and the item "
                      "before, %d after its beat alone, over %d items", worst, plain, count)
    assert worst <= ITEM_LATENCY, (
        f"item {worst} cycles after its beat or the item before: {env.worst}"
    )


# =============================================================================
# Tests
# =============================================================================


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_random_traffic(dut):
    """Random sections of every method, flushes, empty beats, input gaps and
    credits returned late or held."""
    env = await start_env(dut)
    phases = [
        # valid rate, flush, empty beats, credit delay, credit hold
        (1.0, 0.0, 0.0, (1, 1), 0.0),
        (0.6, 0.2, 0.05, (1, 12), 0.0),
        (0.9, 0.5, 0.1, (1, 40), 0.0),
        (1.0, 0.1, 0.0, (5, 60), 0.02),
        (0.3, 0.3, 0.2, (1, 3), 0.0),
        (1.0, 0.05, 0.02, (1, 10), 0.01),
    ]
    for valid, flush, empty, delay, hold in phases:
        env.valid_rate = valid
        env.credit_delay = delay
        env.credit_hold = hold
        env.send_packets(60, flush=flush, empty=empty)
        await env.drain()
    offsets = env.offsets
    dut._log.info("%s", dict(env.totals))
    assert offsets[0] == set(range(BEAT_BYTES)), f"record starts at {sorted(offsets[0])}"
    assert offsets[1] == set(range(BEAT_BYTES)), f"record ends at {sorted(offsets[1])}"
    check_latency(env)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_section_lengths(dut):
    """Sections of 1 to 273 PRBs, each method alone and mixed."""
    env = await start_env(dut)
    env.valid_rate = 0.8
    env.credit_delay = (1, 12)
    for count in (1, 2, 3, 7, 8, 9, 31, 64, 100, 200, 272, 273):
        for method in (None, 0, 1, 7):
            env.send(env.traffic.beats(env.traffic.packet(count=count, method=method), 0.05))
        await env.drain()
    for method in range(8):
        env.send(env.traffic.beats(env.traffic.packet(count=273, method=method, step=3)))
    await env.drain()
    check_latency(env)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_packet_errors(dut):
    """Every packet error of Section 3.5 between good packets."""
    env = await start_env(dut)
    traffic = env.traffic
    phases = [(1.0, 0.0, (1, 1)), (0.5, 0.3, (1, 12)), (1.0, 0.1, (1, 50))]
    for valid, flush, delay in phases:
        env.valid_rate = valid
        env.credit_delay = delay
        for _ in range(4):
            for kind in ERROR_KINDS:
                env.send(traffic.error_packet(kind, flush))
                env.send_packets(int(env.rng.integers(1, 3)), flush=flush)
        await env.drain()
    # a packet with a broken first beat, a zero-byte packet and an empty TLAST
    env.send([Beat(traffic.noise(BEAT_BYTES), traffic.broken_keep(), True)])
    env.send([Beat(traffic.noise(BEAT_BYTES), 0, True)])
    env.send(traffic.beats(traffic.packet(count=3), empty_last=1.0))
    env.send_packets(2)
    await env.drain()
    dut._log.info("%s", dict(env.totals))
    dut._log.info("mode changes %s, fill cycles during a discard %d",
                  dict(env.mode_changes), env.fill_with_discard)
    for name in ERRORS:
        assert env.totals[name] >= 8, f"only {env.totals[name]} cases of {name}"
    missed = MODE_CHANGES - set(env.mode_changes)
    assert not missed, f"mode changes not reached: {sorted(missed)}"
    assert env.fill_with_discard > 0, "no zero fill during a discard"
    check_latency(env)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_error_mix(dut):
    """Errors at random among random traffic, with flushes and held credits."""
    env = await start_env(dut)
    traffic = env.traffic
    env.valid_rate = 0.8
    env.credit_delay = (1, 30)
    env.credit_hold = 0.01
    for _ in range(300):
        if env.rng.random() < 0.3:
            env.send(traffic.error_packet(str(env.rng.choice(ERROR_KINDS)), 0.2))
        else:
            env.send(traffic.beats(traffic.packet(count=int(env.rng.integers(1, 30))), 0.2, 0.05))
    await env.drain()
    dut._log.info("%s", dict(env.totals))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_rate(dut):
    """With credits returned at once and the input always valid, one item
    every two cycles for every mix, including eight 4-byte records a beat
    and a header in every packet."""
    env = await start_env(dut)
    traffic = env.traffic
    env.valid_rate = 1.0
    env.credit_delay = (1, 1)
    mixes = {
        "random 1-16": lambda: traffic.packet(count=int(env.rng.integers(1, 17))),
        "passthrough 1": lambda: traffic.packet(count=1, method=0),
        "passthrough 2": lambda: traffic.packet(count=2, method=0),
        "passthrough 3": lambda: traffic.packet(count=3, method=0),
        "k=1, 1 PRB": lambda: traffic.packet(count=1, method=7, param=1, step=1),
        "4-byte records": lambda: traffic.small_records(int(env.rng.integers(1, 40))),
        "BFP 8 and mu-law 10": lambda: traffic.packet(count=int(env.rng.integers(1, 9)),
                                                      method=int(env.rng.choice([1, 6]))),
        "long mixed": lambda: traffic.packet(count=int(env.rng.integers(200, 274)), start=0),
    }
    rates = {}
    for name, make in mixes.items():
        count = 6 if name == "long mixed" else 80
        env.gaps = []
        first = len(env.latencies)
        for _ in range(count):
            env.send(traffic.beats(make()))
        if name == "4-byte records":
            # a flush after two records puts eight whole records in each beat
            for _ in range(20):
                env.send(traffic.beats(traffic.small_records(int(env.rng.integers(9, 60))),
                                       first=HEADER_BYTES + 8))
        await env.drain()
        gaps = env.gaps
        items = len(gaps) + 1
        span = sum(gaps)
        rates[name] = items / (span + 2)
        dut._log.info("%s: %d items, gaps %d to %d, %.4f items a cycle", name, items,
                      min(gaps), max(gaps), rates[name])
        assert max(gaps) == 2, f"{name}: an item gap of {max(gaps)} cycles"
        assert len(env.latencies) > first
    check_latency(env)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_enable(dut):
    """DL_ENABLE toggles at random and stops the port only between packets."""
    env = await start_env(dut)
    env.valid_rate = 0.9
    env.credit_delay = (1, 20)
    env.enable_toggle = 0.05
    for _ in range(3):
        for _ in range(40):
            if env.rng.random() < 0.2:
                env.send(env.traffic.error_packet(str(env.rng.choice(ERROR_KINDS)), 0.1))
            else:
                env.send_packets(1, flush=0.1)
        await env.drain()
    env.enable_toggle = 0.0
    env.set_enable(1)

    # DL_ENABLE cleared inside a packet: that packet completes, the next waits
    for kind in (None, "bad_record", "range", "tkeep", "long"):
        if kind is None:
            env.send(env.traffic.beats(env.traffic.packet(count=60, method=0)))
        else:
            env.send(env.traffic.error_packet(kind))
        env.send_packets(2)
        while not env.packet_open:
            await env.tick()
        env.set_enable(0)
        for _ in range(3000):
            if not env.packet_open:
                break
            await env.tick()
        assert not env.packet_open, f"{kind}: packet did not complete with DL_ENABLE clear"
        taken = len(env.phase.accepted)
        await env.idle(60)
        assert len(env.phase.accepted) == taken, f"{kind}: next packet taken with DL_ENABLE clear"
        assert not env.read_busy(), f"{kind}: busy high while the port waits for DL_ENABLE"
        env.set_enable(1)
        await env.drain()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_credits_held(dut):
    """Credits withheld for long stretches: nothing is cut without a credit
    and the window fills and stops the port."""
    env = await start_env(dut)
    env.valid_rate = 1.0
    env.credit_delay = (100, 400)
    env.send_packets(30, flush=0.1)
    for _ in range(10):
        env.send(env.traffic.error_packet(str(env.rng.choice(ERROR_KINDS))))
    await env.drain()
    env.credit_delay = (1, 1)
    env.credit_hold = 0.05
    env.hold_length = (200, 1000)
    env.send_packets(40)
    await env.drain()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_credit_count(dut):
    """Exactly DL_PRB_SLOTS items go out on the credits of the reset, and
    then one item for each credit returned."""
    env = await start_env(dut)
    env.credit_delay = (1, 1)
    for kind in (None, "short"):
        env.hold_until = 10**9
        if kind is None:
            env.send_packets(4, count=20)
        else:
            env.send(env.traffic.error_packet(kind))
            env.send_packets(4, count=20)
        before = len(env.phase.items)
        await env.idle(300)
        assert env.outstanding == CREDIT_SLOTS, f"{env.outstanding} items out on held credits"
        for step in range(1, 6):
            env.hold_until = env.cycle + 1
            await env.tick()
            env.hold_until = 10**9
            await env.idle(40)
            assert env.outstanding == CREDIT_SLOTS, (
                f"{env.outstanding} items held after {step} single credits"
            )
        out = len(env.phase.items) - before
        assert out == CREDIT_SLOTS + 5, f"{out} items for {CREDIT_SLOTS} + 5 credits"
        env.hold_until = 0
        await env.drain()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    """Resets inside packets, fills and discards, then clean traffic."""
    env = await start_env(dut)
    env.valid_rate = 0.9
    env.credit_delay = (1, 20)
    for cut in (1, 3, 7, 20, 45, 90, 150, 260, 400):
        for _ in range(8):
            if env.rng.random() < 0.3:
                env.send(env.traffic.error_packet(str(env.rng.choice(ERROR_KINDS)), 0.1))
            else:
                env.send(env.traffic.beats(env.traffic.packet(count=int(env.rng.integers(1, 40))),
                                           0.1))
        await env.idle(cut)
        await env.reset(cycles=int(env.rng.integers(1, 4)))
        env.queue.clear()
        await env.idle(3)
        assert not env.read_busy(), "busy high after reset with no packet"
        env.send_packets(5)
        await env.drain()
    dut._log.info("%s", dict(env.totals))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_window_capacity(dut):
    """With every credit held, the window fills until more than 96 uncut
    bytes wait, and the input buffer takes two beats more."""
    env = await start_env(dut)
    env.hold_until = 10**9

    # The eight records cut on the reset's credits end on a beat boundary
    header, records, step = env.traffic.section(count=30, method=1, param=0)
    records[7] = env.traffic.record(step, 4, 0)
    cut_bytes = HEADER_BYTES + sum(len(record) for record in records[:CREDIT_SLOTS])
    assert cut_bytes % BEAT_BYTES == 0
    env.send(env.traffic.beats(header + b"".join(records)))
    await env.idle(400)

    held = BEAT_BYTES
    while held <= WINDOW_ROOM:
        held += BEAT_BYTES
    expected = (cut_bytes + held) // BEAT_BYTES + INPUT_BUFFER_BEATS
    taken = len(env.phase.accepted)
    assert env.outstanding == CREDIT_SLOTS, f"{env.outstanding} items out on held credits"
    assert taken == expected, f"{taken} beats taken with the output stalled, expected {expected}"

    env.hold_until = 0
    await env.drain()
