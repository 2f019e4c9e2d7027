# =============================================================================
# ru_dl_model.py : RU block downlink and register reference model
# =============================================================================

from dataclasses import dataclass, field

# =============================================================================
# Sizes
# =============================================================================

PKT_BYTES       = 32
SEC_HDR_BYTES   = 6
PRB_COMPS       = 24
BEAT_COMPS      = 12
COMP_MIN        = -32768
COMP_MAX        = 32767
STREAMS         = 16
SEQ_MODULO      = 1024
METHODS         = 8
BFP_MAX_EXP     = 9
MOD_MAX_BITS    = 5

METHOD_PASS, METHOD_BFP8, METHOD_BFP9, METHOD_BFP12, METHOD_BFP14, \
    METHOD_MULAW8, METHOD_MULAW10, METHOD_MOD = range(METHODS)

# kind and field width of every method code; modulation takes its width from k
METHOD_TABLE = {
    METHOD_PASS:    ("pass", 16),
    METHOD_BFP8:    ("bfp", 8),
    METHOD_BFP9:    ("bfp", 9),
    METHOD_BFP12:   ("bfp", 12),
    METHOD_BFP14:   ("bfp", 14),
    METHOD_MULAW8:  ("mu", 8),
    METHOD_MULAW10: ("mu", 10),
    METHOD_MOD:     ("mod", None),
}

MU_MANTISSA = {8: 4, 10: 6}


# =============================================================================
# Configuration
# =============================================================================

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


RuConfig.DEFAULT = RuConfig()
RuConfig.SMALL = RuConfig(sources=2, src_fifo_depth=16, desc_depth=4, counter_w=4,
                          window_reset=64)
RuConfig.MEDIUM = RuConfig(sources=3, src_fifo_depth=64, desc_depth=6, counter_w=16,
                           dl_enable_reset=0, ul_enable_reset=0, window_reset=300)


# =============================================================================
# Registers
# =============================================================================

ID              = 0x000
VERSION         = 0x004
CTRL            = 0x008
STATUS          = 0x00C
IRQ_ENABLE      = 0x010
CONFIG          = 0x014

ID_VALUE        = 0x52554331
VERSION_VALUE   = 0x00010000

CTRL_DL_ENABLE  = 1 << 0
CTRL_UL_ENABLE  = 1 << 1
CTRL_STATS_CLR  = 1 << 2
CTRL_WINDOW_LSB = 16
CTRL_RW_MASK    = 0xFFFF_0003

STATUS_DL_IDLE  = 1 << 0
STATUS_UL_IDLE  = 1 << 1
STATUS_STICKY   = 0x01FF_7F00
IRQ_ENABLE_MASK = 0x01FF_FF00

DL_COUNTERS = {
    "dl_sections":   0x100,
    "dl_fill":       0x104,
    "dl_bad_header": 0x108,
    "dl_bad_record": 0x10C,
    "dl_short":      0x110,
    "dl_long":       0x114,
    "dl_tkeep":      0x118,
    "dl_seq_gap":    0x11C,
    "dl_saturated":  0x120,
}
DL_METHOD_BASE = 0x140

UL_COUNTERS = {
    "ul_sections":      0x200,
    "ul_beats":         0x204,
    "ul_invalid":       0x208,
    "ul_zero_sections": 0x20C,
    "ul_saturated":     0x210,
}
SOURCE_BASE     = 0x240
SOURCE_STRIDE   = 0x20
SOURCE_COUNTERS = ("lost", "stale", "unmarked", "late", "short", "long")

# sticky STATUS bit of every downlink counter that has one
DL_STICKY = {
    "dl_bad_header": 8,
    "dl_bad_record": 9,
    "dl_short":      10,
    "dl_long":       11,
    "dl_tkeep":      12,
    "dl_seq_gap":    13,
    "dl_saturated":  14,
}

# the packet errors of one packet, at most one of which counts
PACKET_ERRORS = ("dl_bad_header", "dl_bad_record", "dl_short", "dl_long", "dl_tkeep")


def method_counter(method):
    return f"dl_method{method}"


def counter_addresses(cfg):
    """Name and address of every mapped counter of a build."""
    addresses = dict(DL_COUNTERS)
    for method in range(METHODS):
        addresses[method_counter(method)] = DL_METHOD_BASE + 4 * method
    addresses.update(UL_COUNTERS)
    for source in range(cfg.sources):
        for index, name in enumerate(SOURCE_COUNTERS):
            addresses[f"ul_{name}{source}"] = SOURCE_BASE + SOURCE_STRIDE * source + 4 * index
    return addresses


def ctrl_reset(cfg):
    return ((cfg.dl_enable_reset & 1) | (cfg.ul_enable_reset & 1) << 1
            | (cfg.window_reset & 0xFFFF) << CTRL_WINDOW_LSB)


def config_value(cfg):
    return (cfg.sources & 0xF) | (cfg.src_fifo_depth & 0xFFF) << 4 | (cfg.desc_depth & 0xFF) << 16


def reset_values(cfg):
    """Address and reset value of every mapped register."""
    values = {ID: ID_VALUE, VERSION: VERSION_VALUE, CTRL: ctrl_reset(cfg),
              STATUS: STATUS_DL_IDLE | STATUS_UL_IDLE, IRQ_ENABLE: 0,
              CONFIG: config_value(cfg)}
    values.update({address: 0 for address in counter_addresses(cfg).values()})
    return values


def is_mapped(cfg, address):
    address &= 0xFFC
    return address in reset_values(cfg)


def read_waits(address):
    """Wait states of a read of a mapped address."""
    return 1 if address & 0xFFC >= 0x100 else 0


def write_result(address, old, data, strb):
    """Value of a RW register after a write with byte strobes."""
    mask = {CTRL: CTRL_RW_MASK, IRQ_ENABLE: IRQ_ENABLE_MASK}[address]
    byte_mask = 0
    for byte in range(4):
        if (strb >> byte) & 1:
            byte_mask |= 0xFF << (8 * byte)
    update = mask & byte_mask
    return (old & ~update) | (data & update)


# =============================================================================
# Expansion
# =============================================================================

def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def _clip(value):
    return min(max(value, COMP_MIN), COMP_MAX)


def field_width(header, step):
    """Field width of a record header byte, or None for an undefined record."""
    method, param = header >> 4, header & 0xF
    if method >= METHODS:
        return None
    kind, width = METHOD_TABLE[method]
    if kind == "pass":
        return width if param == 0 else None
    if kind == "bfp":
        return width if param <= BFP_MAX_EXP else None
    if kind == "mu":
        return width
    if 1 <= param <= MOD_MAX_BITS and step != 0:
        return param
    return None


def record_size(header, step):
    width = field_width(header, step)
    return None if width is None else 1 + 3 * width


def payload_fields(payload, width):
    """The 24 unsigned W-bit fields, MSB first from bit 7 of byte 0."""
    bits = "".join(f"{byte:08b}" for byte in payload)
    return [int(bits[width * i:width * (i + 1)], 2) for i in range(PRB_COMPS)]


def mulaw_decode(code, width, shift):
    """Component of one mu-law code: decode, round back by the shift with
    ties away from zero, then apply the sign."""
    mantissa_bits = MU_MANTISSA[width]
    base = 1 << (8 - mantissa_bits)
    sign = (code >> (width - 1)) & 1
    segment = (code >> mantissa_bits) & 7
    mantissa = code & ((1 << mantissa_bits) - 1)
    if segment == 0:
        magnitude = mantissa * base
    else:
        magnitude = ((1 << mantissa_bits) + mantissa) * base * (1 << (segment - 1))
    if shift:
        magnitude = (magnitude + (1 << shift) // 2) // (1 << shift)
    return -magnitude if sign else magnitude


def expand_record(header, payload, step):
    """(24 components, saturated) of a defined record."""
    method, param = header >> 4, header & 0xF
    kind, width = METHOD_TABLE[method]
    if kind == "mod":
        width = param
    fields = payload_fields(payload, width)
    saturated = False
    if kind == "pass":
        comps = [_signed(f, 16) for f in fields]
    elif kind == "bfp":
        comps = [_clip(_signed(f, width) * (1 << param)) for f in fields]
    elif kind == "mu":
        comps = [mulaw_decode(f, width, param) for f in fields]
    else:
        raw = [(2 * f + 1 - (1 << param)) * step for f in fields]
        comps = [_clip(v) for v in raw]
        saturated = comps != raw
    return comps, saturated


# =============================================================================
# Output PRBs and beats
# =============================================================================

def pack_components(comps):
    value = 0
    for index, comp in enumerate(comps):
        value |= (int(comp) & 0xFFFF) << (16 * index)
    return value


def unpack_components(value, count=BEAT_COMPS):
    return [_signed(int(value) >> (16 * j), 16) for j in range(count)]


def pack_dl_user(mark, stream, prb, seq, fill):
    return (int(bool(mark)) | (stream & 0xF) << 1 | (prb & 0x1FF) << 5
            | (seq & 0x3FF) << 14 | int(bool(fill)) << 24)


def unpack_dl_user(value):
    value = int(value)
    return {"mark": value & 1, "stream": (value >> 1) & 0xF, "prb": (value >> 5) & 0x1FF,
            "seq": (value >> 14) & 0x3FF, "fill": (value >> 24) & 1}


@dataclass
class DlPrb:
    comps: list
    stream: int
    prb: int
    seq: int
    fill: bool
    first: bool
    last: bool
    ready_cycle: int
    section: int
    packet: int
    method: int = None
    param: int = None
    saturated: bool = False

    def beats(self):
        """(tdata, tuser, tlast) of beat A and beat B."""
        beat_a = (pack_components(self.comps[:BEAT_COMPS]),
                  pack_dl_user(self.first, self.stream, self.prb, self.seq, self.fill), 0)
        beat_b = (pack_components(self.comps[BEAT_COMPS:]),
                  pack_dl_user(0, self.stream, self.prb, self.seq, self.fill),
                  int(self.last))
        return [beat_a, beat_b]

    def describe(self):
        what = "fill" if self.fill else f"method {self.method} param {self.param}"
        return (f"stream {self.stream} seq {self.seq} PRB {self.prb} ({what}, packet "
                f"{self.packet})")


@dataclass
class PacketOutcome:
    """Summary of one packet: its header, its counted error and its PRBs."""
    number: int
    first_cycle: int
    header: dict = None
    error: str = None
    prbs: int = 0
    records: int = 0
    last_cycle: int = None


# =============================================================================
# Downlink
# =============================================================================

HEADER, RECORDS, COMPLETE, DISCARD = "header", "records", "complete", "discard"


def keep_count(tkeep):
    """Kept bytes of a contiguous TKEEP, or None when it is not contiguous."""
    tkeep = int(tkeep) & ((1 << PKT_BYTES) - 1)
    if tkeep & (tkeep + 1):
        return None
    return tkeep.bit_length()


def parse_header(data):
    value = int.from_bytes(bytes(data[:SEC_HDR_BYTES]), "big")
    return {"stream": (value >> 44) & 0xF, "start_prb": (value >> 35) & 0x1FF,
            "prb_count": (value >> 26) & 0x1FF, "seq": (value >> 16) & 0x3FF,
            "step": value & 0xFFFF}


class RuDownlink:
    """Downlink of one reset epoch. Feed it the packet-port beats as
    accepted, in order, each with its cycle; it keeps the expected output
    PRBs, the counter events (cycle, name) and one outcome per packet.

    The cycle of a record's PRB is that of the beat holding its last byte,
    and of a zero-filled PRB that of the beat causing the fill."""

    def __init__(self, cfg=RuConfig.DEFAULT):
        self.cfg = cfg
        self.expected_seq = [None] * STREAMS
        self.prbs = []
        self.events = []
        self.packets = []
        self.sections = 0
        self.in_packet = False
        self.state = HEADER
        self._bytes = bytearray()
        self._cycles = []
        self._header = None
        self._index = 0

    # =========================================================================
    # Input
    # =========================================================================

    def push_beat(self, tdata, tkeep, tlast, cycle=0):
        if not self.in_packet:
            self._open(cycle)
        count = keep_count(tkeep)
        if count is None:
            self._tkeep(cycle)
        elif self.state == DISCARD:
            pass
        else:
            raw = int(tdata).to_bytes(PKT_BYTES, "little")
            self._bytes += raw[:count]
            self._cycles += [cycle] * count
            self._advance()
        if tlast:
            self._close(cycle)

    def feed(self, beats):
        """Pushes (tdata, tkeep, tlast[, cycle]) beats."""
        for number, beat in enumerate(beats):
            cycle = beat[3] if len(beat) > 3 else number
            self.push_beat(beat[0], beat[1], beat[2], cycle)
        return self

    # =========================================================================
    # Packet framing
    # =========================================================================

    def _open(self, cycle):
        self.in_packet = True
        self.state = HEADER
        self._bytes = bytearray()
        self._cycles = []
        self._header = None
        self._index = 0
        self.packets.append(PacketOutcome(len(self.packets), cycle))

    def _close(self, cycle):
        if self.state == HEADER:
            self._error("dl_bad_header", cycle)
        elif self.state == RECORDS:
            self._error("dl_short", cycle)
            self._fill_rest(cycle)
        self.state = DISCARD
        self.in_packet = False
        self.packets[-1].last_cycle = cycle

    def _tkeep(self, cycle):
        if self.state == DISCARD:
            return
        self._error("dl_tkeep", cycle)
        if self.state == RECORDS:
            self._fill_rest(cycle)
        self._discard()

    def _discard(self):
        self.state = DISCARD
        self._bytes = bytearray()
        self._cycles = []

    def _consume(self, count):
        del self._bytes[:count]
        del self._cycles[:count]

    def _advance(self):
        while True:
            if self.state == HEADER:
                if len(self._bytes) < SEC_HDR_BYTES:
                    return
                cycle = self._cycles[SEC_HDR_BYTES - 1]
                header = parse_header(self._bytes)
                self._consume(SEC_HDR_BYTES)
                self.packets[-1].header = header
                if not self._header_valid(header):
                    self._error("dl_bad_header", cycle)
                    self._discard()
                    return
                self._start_section(header, cycle)
            elif self.state == RECORDS:
                if self._index == self._header["prb_count"]:
                    self.state = COMPLETE
                    continue
                if not self._bytes:
                    return
                head = self._bytes[0]
                size = record_size(head, self._header["step"])
                if size is None:
                    cycle = self._cycles[0]
                    self._error("dl_bad_record", cycle)
                    self._fill_rest(cycle)
                    self._discard()
                    return
                if len(self._bytes) < size:
                    return
                cycle = self._cycles[size - 1]
                self._record(head, bytes(self._bytes[1:size]), cycle)
                self._consume(size)
            elif self.state == COMPLETE:
                if self._bytes:
                    self._error("dl_long", self._cycles[0])
                    self._discard()
                return
            else:
                return

    def _header_valid(self, header):
        count = header["prb_count"]
        return count != 0 and header["start_prb"] + count <= self.cfg.prb_limit

    def _start_section(self, header, cycle):
        stream, seq = header["stream"], header["seq"]
        expected = self.expected_seq[stream]
        if expected is not None and seq != expected:
            self._count("dl_seq_gap", cycle)
        self.expected_seq[stream] = (seq + 1) % SEQ_MODULO
        self._header = header
        self._index = 0
        self.state = RECORDS
        self.sections += 1

    # =========================================================================
    # PRBs
    # =========================================================================

    def _emit(self, comps, cycle, fill, method=None, param=None, saturated=False):
        header = self._header
        index = self._index
        self.prbs.append(DlPrb(comps=comps, stream=header["stream"],
                               prb=header["start_prb"] + index, seq=header["seq"],
                               fill=fill, first=index == 0,
                               last=index == header["prb_count"] - 1, ready_cycle=cycle,
                               section=self.sections - 1, packet=len(self.packets) - 1,
                               method=method, param=param, saturated=saturated))
        self._index += 1
        self.packets[-1].prbs += 1

    def _record(self, head, payload, cycle):
        comps, saturated = expand_record(head, payload, self._header["step"])
        method = head >> 4
        self._count(method_counter(method), cycle)
        if saturated:
            self._count("dl_saturated", cycle)
        self.packets[-1].records += 1
        self._emit(comps, cycle, False, method, head & 0xF, saturated)

    def _fill_rest(self, cycle):
        while self._index < self._header["prb_count"]:
            self._count("dl_fill", cycle)
            self._emit([0] * PRB_COMPS, cycle, True)

    # =========================================================================
    # Events
    # =========================================================================

    def _count(self, name, cycle):
        self.events.append((cycle, name))

    def _error(self, name, cycle):
        packet = self.packets[-1]
        if packet.error is not None:
            raise AssertionError(f"packet {packet.number}: second error {name} after "
                                 f"{packet.error}")
        packet.error = name
        self._count(name, cycle)

    # =========================================================================
    # Results
    # =========================================================================

    @property
    def packet_open(self):
        return self.in_packet

    def expected_beats(self):
        beats = []
        for prb in self.prbs:
            beats.extend(prb.beats())
        return beats

    def counts(self, after=None, before=None):
        """Events of every downlink counter in (after, before], by name. The
        sections counter counts PRBs that end a section, as produced."""
        low = -1 if after is None else after
        high = None if before is None else before
        totals = {name: 0 for name in DL_COUNTERS}
        totals.update({method_counter(m): 0 for m in range(METHODS)})
        for cycle, name in self.events:
            if cycle > low and (high is None or cycle <= high):
                totals[name] += 1
        totals["dl_sections"] = sum(1 for prb in self.prbs if prb.last
                                    and prb.ready_cycle > low
                                    and (high is None or prb.ready_cycle <= high))
        return totals

    def sticky(self):
        """STATUS bits that the events of the epoch set."""
        value = 0
        for _, name in self.events:
            if name in DL_STICKY:
                value |= 1 << DL_STICKY[name]
        return value


# =============================================================================
# Comparison
# =============================================================================

@dataclass
class DlBeat:
    tdata: int
    tuser: int
    tlast: int
    valid_cycle: int = 0
    cycle: int = 0
    epoch: int = 0


@dataclass
class DlResult:
    errors: list = field(default_factory=list)
    latencies: list = field(default_factory=list)


def _describe_beat(number, prb, beat, want):
    tdata, tuser, tlast = want
    parts = []
    if beat.tuser != tuser:
        parts.append(f"tuser {unpack_dl_user(beat.tuser)} expected {unpack_dl_user(tuser)}")
    if beat.tlast != tlast:
        parts.append(f"tlast {beat.tlast} expected {tlast}")
    if beat.tdata != tdata:
        got, exp = unpack_components(beat.tdata), unpack_components(tdata)
        j = next(i for i in range(BEAT_COMPS) if got[i] != exp[i])
        parts.append(f"component {j} {got[j]} expected {exp[j]} (got {got}, expected {exp})")
    return (f"beat {number} ({'AB'[number % 2]} of {prb.describe()}, cycle {beat.cycle}): "
            + ", ".join(parts))


def compare_beats(prbs, beats, complete=True, max_errors=20):
    """Output beats against the model's PRBs. An epoch cut by a reset may
    stop early (complete False), but never send a wrong or extra beat."""
    errors = []
    total = 2 * len(prbs)
    if len(beats) > total or (complete and len(beats) < total):
        errors.append(f"{len(beats)} output beats, the model expects {total}")
    for number, beat in enumerate(beats[:total]):
        prb = prbs[number // 2]
        want = prb.beats()[number % 2]
        if (beat.tdata, beat.tuser, beat.tlast) != want:
            errors.append(_describe_beat(number, prb, beat, want))
            if len(errors) >= max_errors:
                errors.append("further beats not compared")
                break
    return errors


def latencies(prbs, beats):
    """Cycles from the later of the PRB's input event and the taking of the
    previous PRB's last beat to its first beat's valid cycle, per PRB."""
    out = []
    previous = None
    for number, prb in enumerate(prbs):
        if 2 * number + 1 >= len(beats):
            break
        first, second = beats[2 * number], beats[2 * number + 1]
        start = prb.ready_cycle if previous is None else max(prb.ready_cycle, previous)
        out.append(first.valid_cycle - start)
        previous = second.cycle
    return out


def check_counters(cfg, expected, read):
    """Counter values read against expected counts, modulo the counter width."""
    errors = []
    for name, value in expected.items():
        got = read.get(name)
        if got is None:
            errors.append(f"counter {name} was not read")
        elif got != value & cfg.counter_mask:
            errors.append(f"counter {name} reads {got}, expected {value & cfg.counter_mask}"
                          f" ({value} events)")
    return errors


# =============================================================================
# Packet building
# =============================================================================

def section_header_bytes(stream, start_prb, prb_count, seq, step):
    value = ((stream & 0xF) << 44 | (start_prb & 0x1FF) << 35 | (prb_count & 0x1FF) << 26
             | (seq & 0x3FF) << 16 | (step & 0xFFFF))
    return value.to_bytes(SEC_HDR_BYTES, "big")


def record_bytes(method, param, fields, width=None):
    """A record from a method, a parameter and 24 fields."""
    if width is None:
        width = param if method == METHOD_MOD else METHOD_TABLE[method][1]
    value = 0
    for item in fields:
        value = (value << width) | (int(item) & ((1 << width) - 1))
    return bytes([(method << 4) | (param & 0xF)]) + value.to_bytes(3 * width, "big")


def split_beats(data, cuts=None):
    """(tdata, tkeep, tlast) beats of a packet. cuts gives the byte count of
    each beat (0 to 32) in turn; the rest goes in full beats."""
    data = bytes(data)
    sizes = list(cuts or [])
    beats = []
    offset = 0
    while offset < len(data) or sizes or not beats:
        size = sizes.pop(0) if sizes else PKT_BYTES
        chunk = data[offset:offset + size]
        offset += len(chunk)
        beats.append([int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1, 0])
    beats[-1][2] = 1
    return [tuple(beat) for beat in beats]
