# =============================================================================
# fhc_model.py : transaction-level reference model of the engine
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

# =============================================================================
# Sizes
# =============================================================================

PRB_COMPS       = 24
BEAT_COMPS      = 12
COMP_MIN        = -32768
COMP_MAX        = 32767
NUM_STREAMS     = 16
PRB_LIMIT       = 273
SEQ_MODULO      = 1024
TAG_MODULO      = 16
SEC_HDR_BYTES   = 6
BUDGET_RESET    = 12

ERROR_NAMES = ("invalid", "disabled", "short", "long", "unmarked",
               "orphan_desc", "orphan_sec")

# =============================================================================
# Candidate table
# =============================================================================

CAND_MOD, CAND_BFP8, CAND_MU8, CAND_BFP9, CAND_MU10, CAND_BFP12, CAND_BFP14, \
    CAND_PASS = range(8)

METHOD_PASS, METHOD_BFP8, METHOD_BFP9, METHOD_BFP12, METHOD_BFP14, \
    METHOD_MULAW8, METHOD_MULAW10, METHOD_MODCOMP = range(8)

CAT_MOD, CAT_BFP, CAT_MULAW, CAT_PASS, CAT_FALLBACK = range(5)

# name, kind, method and width per candidate (width k for modulation)
CANDIDATES = (
    ("mod",    "mod",  METHOD_MODCOMP, None),
    ("bfp8",   "bfp",  METHOD_BFP8,    8),
    ("mu8",    "mu",   METHOD_MULAW8,  8),
    ("bfp9",   "bfp",  METHOD_BFP9,    9),
    ("mu10",   "mu",   METHOD_MULAW10, 10),
    ("bfp12",  "bfp",  METHOD_BFP12,   12),
    ("bfp14",  "bfp",  METHOD_BFP14,   14),
    ("pass",   "pass", METHOD_PASS,    16),
)

# kind and width per method code
METHODS = {
    METHOD_PASS:    ("pass", 16),
    METHOD_BFP8:    ("bfp", 8),
    METHOD_BFP9:    ("bfp", 9),
    METHOD_BFP12:   ("bfp", 12),
    METHOD_BFP14:   ("bfp", 14),
    METHOD_MULAW8:  ("mu", 8),
    METHOD_MULAW10: ("mu", 10),
    METHOD_MODCOMP: ("mod", None),
}

# Mu-law helpers take the code width (8, 10) or the mantissa width (4, 6)
MU_MANTISSA_BITS = {8: 4, 10: 6, 4: 4, 6: 6}


def _ints(values):
    return [int(v) for v in values]


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def _saturate(value):
    return min(max(value, COMP_MIN), COMP_MAX)


# =============================================================================
# Block floating point
# =============================================================================

def rne_shift(v: int, e: int) -> int:
    """RNE(v / 2^e) for an integer v and e >= 0."""
    if e <= 0:
        return v
    quotient = v >> e
    remainder = v - (quotient << e)
    half = 1 << (e - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def bfp_exponent(x, width) -> int:
    # Rounding is monotonic, so the largest and smallest components decide
    values = _ints(x)
    top = (1 << (width - 1)) - 1
    bottom = -(1 << (width - 1))
    high, low = max(values), min(values)
    e = 0
    while rne_shift(high, e) > top or rne_shift(low, e) < bottom:
        e += 1
    return e


def bfp_encode(x, width) -> tuple:
    values = _ints(x)
    e = bfp_exponent(values, width)
    return e, [rne_shift(v, e) for v in values]


def bfp_expand(mant, e) -> list:
    return [_saturate(int(m) << e) for m in mant]


# =============================================================================
# Mu-law
# =============================================================================

def mulaw_shift(x) -> int:
    n = max((v if v >= 0 else -v - 1).bit_length() for v in _ints(x))
    return 15 - n


def _mulaw_magnitude(a, mantissa_bits):
    """Segment and mantissa of a magnitude 0..32768."""
    full = 1 << mantissa_bits
    if a >= 32768:
        return 7, full - 1
    if a < 256:
        segment, mantissa = 0, rne_shift(a, 8 - mantissa_bits)
        if mantissa == full:
            segment, mantissa = 1, 0
        return segment, mantissa
    segment = a.bit_length() - 8
    mantissa = rne_shift(a, (8 - mantissa_bits) + segment - 1) - full
    if mantissa == full:
        segment, mantissa = segment + 1, 0
    if segment > 7:
        segment, mantissa = 7, full - 1
    return segment, mantissa


def mulaw_encode(y, m_bits) -> list:
    """Codes (sign, segment, mantissa from the MSB) of already shifted values."""
    mantissa_bits = MU_MANTISSA_BITS[m_bits]
    codes = []
    for value in _ints(y):
        if not COMP_MIN <= value <= COMP_MAX:
            raise ValueError(f"shifted value {value} out of range")
        sign = 1 if value < 0 else 0
        segment, mantissa = _mulaw_magnitude(abs(value), mantissa_bits)
        codes.append((sign << (3 + mantissa_bits)) | (segment << mantissa_bits) | mantissa)
    return codes


def mulaw_code_value(code, m_bits) -> tuple:
    """(sign, magnitude) that a code stands for, before the shift."""
    mantissa_bits = MU_MANTISSA_BITS[m_bits]
    base = 1 << (8 - mantissa_bits)
    mantissa = code & ((1 << mantissa_bits) - 1)
    segment = (code >> mantissa_bits) & 7
    sign = (code >> (mantissa_bits + 3)) & 1
    if segment == 0:
        magnitude = mantissa * base
    else:
        magnitude = ((1 << mantissa_bits) + mantissa) * base << (segment - 1)
    return sign, magnitude


def mulaw_expand(codes, shift, m_bits) -> list:
    recon = []
    for code in _ints(codes):
        sign, magnitude = mulaw_code_value(code, m_bits)
        if shift >= 1:
            magnitude = (magnitude + (1 << (shift - 1))) >> shift
        recon.append(-magnitude if sign else magnitude)
    return recon


# =============================================================================
# Modulation compression
# =============================================================================

def modcomp_index(x: int, k: int, step: int, recip: int):
    """Index of one component, or None when the component is not accepted."""
    o = (x * recip + (1 << 15)) >> 16
    if o & 1 == 0 or abs(o) > (1 << k) - 1 or o * step != x:
        return None
    return (o + (1 << k) - 1) >> 1


def modcomp_encode(x, k, step, recip) -> tuple:
    """(all accepted, indices); a rejected component gets index 0."""
    values = _ints(x)
    if not 1 <= k <= 5 or step == 0:
        return False, [0] * len(values)
    indices = [modcomp_index(v, k, step, recip) for v in values]
    accepted = all(i is not None for i in indices)
    return accepted, [0 if i is None else i for i in indices]


def modcomp_expand(indices, k, step) -> list:
    return [(2 * int(i) + 1 - (1 << k)) * step for i in indices]


# =============================================================================
# Record packing
# =============================================================================

def pack_fields(fields, width) -> bytes:
    value = 0
    for item in fields:
        value = (value << width) | (int(item) & ((1 << width) - 1))
    total_bits = width * len(fields)
    return value.to_bytes((total_bits + 7) // 8, "big")


def unpack_fields(payload: bytes, width, count=PRB_COMPS) -> list:
    value = int.from_bytes(payload, "big")
    spare = len(payload) * 8 - width * count
    value >>= spare
    mask = (1 << width) - 1
    return [(value >> (width * (count - 1 - i))) & mask for i in range(count)]


def record_bytes(method: int, param: int) -> int:
    kind, width = METHODS[method]
    if kind == "mod":
        width = param
    return 1 + 3 * width


def expand_fields(method: int, param: int, fields, step: int) -> list:
    """The far end's expansion of 24 unsigned fields."""
    kind, width = METHODS[method]
    if kind == "pass":
        return [_signed(f, 16) for f in fields]
    if kind == "bfp":
        return bfp_expand([_signed(f, width) for f in fields], param)
    if kind == "mu":
        return mulaw_expand(fields, param, width)
    return modcomp_expand(fields, param, step)


def decode_record(data: bytes, offset: int, step: int) -> tuple:
    """(method, param, fields, recon, next offset) of the record at offset."""
    if offset >= len(data):
        raise ValueError(f"record expected at byte {offset}, packet ends")
    header = data[offset]
    method, param = header >> 4, header & 0xF
    if method not in METHODS:
        raise ValueError(f"unknown method {method} at byte {offset}")
    kind, width = METHODS[method]
    if kind == "mod":
        if not 1 <= param <= 5:
            raise ValueError(f"modulation k {param} at byte {offset}")
        width = param
    if kind == "pass" and param != 0:
        raise ValueError(f"passthrough parameter {param} at byte {offset}")
    if kind == "bfp" and param > 9:
        raise ValueError(f"exponent {param} at byte {offset}")
    end = offset + 1 + 3 * width
    if end > len(data):
        raise ValueError(f"record at byte {offset} runs past the packet end")
    fields = unpack_fields(data[offset + 1:end], width)
    return method, param, fields, expand_fields(method, param, fields, step), end


# =============================================================================
# PRB compression and selection
# =============================================================================

@dataclass
class PrbResult:
    cand: int
    method: int
    param: int
    fields: list
    width: int
    record: bytes
    recon: list
    pass_vec: int
    sig_energy: int
    err_energy: list
    category: int
    candidates: dict = field(default_factory=dict, repr=False)


def _energy(x, recon):
    return sum((a - b) ** 2 for a, b in zip(x, recon))


def compress_prb(x24, mask, k, step, recip, budget) -> PrbResult:
    x = _ints(x24)
    mask, k, step, recip, budget = _ints((mask, k, step, recip, budget))
    if len(x) != PRB_COMPS or not all(COMP_MIN <= v <= COMP_MAX for v in x):
        raise ValueError("a PRB is 24 signed 16-bit components")
    signal = sum(v * v for v in x)

    # every candidate: (param, width, unsigned fields, recon, passes)
    encoded = {}
    if mask & 1:
        accepted, indices = modcomp_encode(x, k, step, recip)
    else:
        accepted, indices = False, [0] * PRB_COMPS
    if accepted:
        recon = modcomp_expand(indices, k, step)
        encoded[CAND_MOD] = (k, k, indices, recon, recon == x)
    else:
        encoded[CAND_MOD] = (k, k, indices, None, False)

    shift = mulaw_shift(x)
    err_energy = []
    for cand in range(CAND_BFP8, CAND_PASS):
        _, kind, _, width = CANDIDATES[cand]
        if kind == "bfp":
            exponent, mantissas = bfp_encode(x, width)
            recon = bfp_expand(mantissas, exponent)
            fields = [m & ((1 << width) - 1) for m in mantissas]
            param = exponent
        else:
            fields = mulaw_encode([v << shift for v in x], width)
            recon = mulaw_expand(fields, shift, width)
            param = shift
        error = _energy(x, recon)
        err_energy.append(error)
        encoded[cand] = (param, width, fields, recon, (error << budget) <= signal)
    encoded[CAND_PASS] = (0, 16, [v & 0xFFFF for v in x], list(x), True)

    pass_vec = 0
    for cand in range(CAND_PASS):
        if encoded[cand][4]:
            pass_vec |= 1 << cand

    chosen = CAND_PASS
    for cand in range(CAND_PASS):
        if (mask >> cand) & 1 and (pass_vec >> cand) & 1:
            chosen = cand
            break

    if chosen == CAND_MOD:
        category = CAT_MOD
    elif chosen == CAND_PASS:
        category = CAT_PASS if (mask & 0x7F) == 0 else CAT_FALLBACK
    elif CANDIDATES[chosen][1] == "bfp":
        category = CAT_BFP
    else:
        category = CAT_MULAW

    param, width, fields, recon, _ = encoded[chosen]
    method = CANDIDATES[chosen][2]
    record = bytes([(method << 4) | param]) + pack_fields(fields, width)
    return PrbResult(cand=chosen, method=method, param=param, fields=list(fields),
                     width=width, record=record, recon=list(recon),
                     pass_vec=pass_vec, sig_energy=signal, err_energy=err_energy,
                     category=category, candidates=encoded)


# =============================================================================
# Descriptors and packets
# =============================================================================

# field: (low bit, width)
DESC_FIELDS = {
    "stream":    (0, 4),
    "start_prb": (4, 9),
    "prb_count": (13, 9),
    "mask":      (22, 7),
    "qam_bits":  (29, 3),
    "step":      (32, 16),
    "tag":       (48, 4),
    "recip":     (64, 17),
}


def default_recip(step: int) -> int:
    """round(65536 / h), the reciprocal software is told to write."""
    if step == 0:
        return 0
    return min((2 * 65536 + step) // (2 * step), (1 << 17) - 1)


@dataclass
class Descriptor:
    stream: int
    start_prb: int
    prb_count: int
    mask: int = 0
    qam_bits: int = 0
    step: int = 0
    recip: int = 0
    tag: int = 0

    def pack(self) -> int:
        value = 0
        for name, (low, width) in DESC_FIELDS.items():
            item = getattr(self, name)
            if not 0 <= item < (1 << width):
                raise ValueError(f"descriptor {name} {item} does not fit {width} bits")
            value |= item << low
        return value

    @staticmethod
    def unpack(v: int) -> "Descriptor":
        items = {name: (v >> low) & ((1 << width) - 1)
                 for name, (low, width) in DESC_FIELDS.items()}
        return Descriptor(**items)

    def is_valid(self) -> bool:
        if self.prb_count == 0 or self.start_prb + self.prb_count > PRB_LIMIT:
            return False
        if self.mask & 1 and (not 1 <= self.qam_bits <= 5 or self.step == 0):
            return False
        return True


def section_header(stream, start_prb, prb_count, seq, step) -> bytes:
    value = (stream << 44) | (start_prb << 35) | (prb_count << 26) | (seq << 16) | step
    return value.to_bytes(SEC_HDR_BYTES, "big")


def parse_section_header(data: bytes) -> dict:
    if len(data) < SEC_HDR_BYTES:
        raise ValueError(f"packet of {len(data)} bytes has no section header")
    value = int.from_bytes(data[:SEC_HDR_BYTES], "big")
    return {
        "stream":    (value >> 44) & 0xF,
        "start_prb": (value >> 35) & 0x1FF,
        "prb_count": (value >> 26) & 0x1FF,
        "seq":       (value >> 16) & 0x3FF,
        "step":      value & 0xFFFF,
    }


def decode_packet(data: bytes) -> tuple:
    """Section header fields and, per PRB, (method, param, recon24), from the
    egress bytes alone."""
    data = bytes(data)
    header = parse_section_header(data)
    offset = SEC_HDR_BYTES
    prbs = []
    for _ in range(header["prb_count"]):
        method, param, _, recon, offset = decode_record(data, offset, header["step"])
        prbs.append((method, param, recon))
    if offset != len(data):
        raise ValueError(f"{len(data) - offset} bytes after the last record")
    return header, prbs


@dataclass
class ExpectedPacket:
    stream: int
    seq: int
    start_prb: int
    prb_count: int
    step: int
    data: bytes
    prbs: list
    mask: int = 0
    qam_bits: int = 0
    budget: int = BUDGET_RESET
    short: bool = False
    epoch: int = 0


def build_packet(desc: Descriptor, seq: int, budget: int, prbs24) -> ExpectedPacket:
    """Packet of a valid section from its PRBs (zero fill already applied)."""
    results = [compress_prb(x, desc.mask, desc.qam_bits, desc.step, desc.recip, budget)
               for x in prbs24]
    data = section_header(desc.stream, desc.start_prb, desc.prb_count, seq, desc.step)
    data += b"".join(r.record for r in results)
    return ExpectedPacket(stream=desc.stream, seq=seq, start_prb=desc.start_prb,
                          prb_count=desc.prb_count, step=desc.step, data=data,
                          prbs=results, mask=desc.mask, qam_bits=desc.qam_bits,
                          budget=budget)


# =============================================================================
# Engine
# =============================================================================

SEEK, OPEN, DISCARD = "seek", "open", "discard"


class _Section:
    def __init__(self, desc, budget, seq):
        self.desc = desc
        self.budget = budget
        self.seq = seq
        self.beats = []
        self.prbs = []
        self.results = []
        self.short = False


class Engine:
    """Transaction-level model of the block. Feed it the transfers exactly as
    accepted on the ports, in acceptance order, and read the expected packets.

    A marked beat that cannot start a section yet (empty descriptor queue or
    global enable clear) is held, with everything pushed after it, until a
    descriptor or the enable arrives.

    reset() clears packets and prb_results in place, because packets completed
    before a reset and not yet sent are lost with the egress FIFO. Every packet
    ever completed stays in all_packets, tagged with its epoch (the number of
    resets before it).
    """

    def __init__(self):
        self.packets = []
        self.all_packets = []
        self.prb_results = []
        self.epoch = 0
        self._clear()

    # =========================================================================
    # Control
    # =========================================================================

    def reset(self):
        self.epoch += 1
        self._clear()

    def _clear(self):
        self.global_enable = True
        self.stream_enable = [True] * NUM_STREAMS
        self.stream_budget = [BUDGET_RESET] * NUM_STREAMS
        self.seq = [0] * NUM_STREAMS
        self.errors = {name: 0 for name in ERROR_NAMES}
        self.stats = [[0] * 5 for _ in range(NUM_STREAMS)]
        self.descriptors = deque()
        self.beats = deque()
        self.state = SEEK
        self.section = None
        self.packets.clear()
        self.prb_results.clear()

    def stats_clear(self):
        for name in ERROR_NAMES:
            self.errors[name] = 0
        self.stats = [[0] * 5 for _ in range(NUM_STREAMS)]

    def set_global_enable(self, enable: bool):
        self.global_enable = bool(enable)
        self._run()

    def set_stream(self, stream: int, enable: bool, budget: int):
        if not 0 <= budget <= 31:
            raise ValueError(f"budget {budget} out of range")
        self.stream_enable[stream] = bool(enable)
        self.stream_budget[stream] = budget

    def push_descriptor(self, tdata: int):
        self.descriptors.append(Descriptor.unpack(int(tdata)))
        self._run()

    def push_beat(self, tdata: int, tuser: int, tlast: int):
        self.beats.append((int(tdata), int(tuser), bool(tlast)))
        self._run()

    # =========================================================================
    # Queries
    # =========================================================================

    def pending_prbs(self) -> int:
        if self.section is None:
            return 0
        return self.section.desc.prb_count - len(self.section.prbs)

    def waiting_beats(self) -> int:
        return len(self.beats)

    def queued_descriptors(self) -> int:
        return len(self.descriptors)

    def idle(self) -> bool:
        return not self.descriptors and not self.beats and self.state == SEEK

    # =========================================================================
    # Beat processing
    # =========================================================================

    def _run(self):
        while self.beats:
            tdata, tuser, tlast = self.beats[0]
            marked = tuser & 1
            if marked:
                if self.state == OPEN:
                    self._close_short()
                self.state = SEEK
                if not self._start(tdata, tuser, tlast):
                    return
            elif self.state == OPEN:
                self._section_beat(tdata, tlast)
            elif self.state == DISCARD:
                if tlast:
                    self.state = SEEK
            else:
                self.errors["unmarked"] += 1
            self.beats.popleft()

    def _drop_empty_heads(self):
        while self.descriptors and self.descriptors[0].prb_count == 0:
            self.descriptors.popleft()
            self.errors["invalid"] += 1

    def _start(self, tdata, tuser, tlast) -> bool:
        """Pair a marked beat with the queue head; False when it must wait."""
        tag = (tuser >> 1) & 0xF
        while True:
            if not self.global_enable:
                return False
            self._drop_empty_heads()
            if not self.descriptors:
                return False
            head = self.descriptors[0]
            distance = (tag - head.tag) % TAG_MODULO
            if distance == 0:
                break
            if distance < 8:
                self.descriptors.popleft()
                self.errors["orphan_desc"] += 1
                continue
            self.errors["orphan_sec"] += 1
            self.state = SEEK if tlast else DISCARD
            return True

        desc = self.descriptors.popleft()
        if not desc.is_valid():
            self.errors["invalid"] += 1
            self.state = SEEK if tlast else DISCARD
            return True
        if not self.stream_enable[desc.stream]:
            self.errors["disabled"] += 1
            self.state = SEEK if tlast else DISCARD
            return True

        seq = self.seq[desc.stream]
        self.seq[desc.stream] = (seq + 1) % SEQ_MODULO
        self.section = _Section(desc, self.stream_budget[desc.stream], seq)
        self.state = OPEN
        self._section_beat(tdata, tlast)
        return True

    def _section_beat(self, tdata, tlast):
        section = self.section
        section.beats.append(beat_components(tdata))
        if len(section.beats) == 2:
            self._complete_prb(section.beats[0] + section.beats[1])
            section.beats = []
        if len(section.prbs) == section.desc.prb_count:
            if tlast:
                self._finish(SEEK)
            else:
                self.errors["long"] += 1
                self._finish(DISCARD)
        elif tlast:
            self._close_short()

    def _close_short(self):
        section = self.section
        self.errors["short"] += 1
        section.short = True
        if section.beats:
            self._complete_prb(section.beats[0] + [0] * BEAT_COMPS)
            section.beats = []
        while len(section.prbs) < section.desc.prb_count:
            self._complete_prb([0] * PRB_COMPS)
        self._finish(SEEK)

    def _complete_prb(self, x24):
        section = self.section
        desc = section.desc
        result = compress_prb(x24, desc.mask, desc.qam_bits, desc.step, desc.recip,
                              section.budget)
        section.prbs.append(list(x24))
        section.results.append(result)
        self.prb_results.append(result)
        self.stats[desc.stream][result.category] += 1

    def _finish(self, next_state):
        section = self.section
        desc = section.desc
        data = section_header(desc.stream, desc.start_prb, desc.prb_count,
                              section.seq, desc.step)
        data += b"".join(r.record for r in section.results)
        packet = ExpectedPacket(stream=desc.stream, seq=section.seq,
                                start_prb=desc.start_prb, prb_count=desc.prb_count,
                                step=desc.step, data=data, prbs=section.results,
                                mask=desc.mask, qam_bits=desc.qam_bits,
                                budget=section.budget, short=section.short,
                                epoch=self.epoch)
        self.packets.append(packet)
        self.all_packets.append(packet)
        self.section = None
        self.state = next_state


# =============================================================================
# Beat helpers
# =============================================================================

def beat_components(tdata: int) -> list:
    return [_signed(tdata >> (16 * j), 16) for j in range(BEAT_COMPS)]


def components_to_beat(comps) -> int:
    value = 0
    for j, item in enumerate(_ints(comps)):
        value |= (item & 0xFFFF) << (16 * j)
    return value
