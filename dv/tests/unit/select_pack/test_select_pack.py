"""Selector, record assembly and egress of fhc_select_pack."""

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CHECK_LATENCY = 9
FIFO_DEPTH = 64
# Method code, parameter source and field width by candidate, mask order
CANDIDATES = [
    ("mod", 7, None),
    ("bfp8", 1, 8),
    ("mu8", 5, 8),
    ("bfp9", 2, 9),
    ("mu10", 6, 10),
    ("bfp12", 3, 12),
    ("bfp14", 4, 14),
]
BFP_SLOT = {8: 0, 9: 1, 12: 2, 14: 3}
STAT_MOD, STAT_BFP, STAT_MULAW, STAT_PASS, STAT_FALLBACK = range(5)


def value_of(signal):
    value = signal.value
    try:
        return value.to_unsigned()
    except AttributeError:
        return int(value)


def pack(fields):
    """Concatenate (value, width) pairs, first pair most significant."""
    value = 0
    for field, width in fields:
        value = (value << width) | (int(field) & ((1 << width) - 1))
    return value


def array(values, width):
    """Packed array [N-1:0]: element N-1 most significant."""
    return [(v, width) for v in reversed(list(values))]


def reserve_beats(first, last):
    if first and not last:
        return 1
    if last and not first:
        return 3
    return 2


class Prb:
    def __init__(self, rng, sec, first, last):
        self.sec = sec
        self.first = first
        self.last = last
        k = sec["qam_bits"]
        self.comps = rng.integers(-32768, 32768, 24)
        self.mant = {w: rng.integers(0, 1 << w, 24) for w in (8, 9, 12, 14)}
        self.code = {w: rng.integers(0, 1 << w, 24) for w in (8, 10)}
        self.index = rng.integers(0, 1 << k, 24) if 1 <= k <= 5 else rng.integers(0, 32, 24)
        self.exp = rng.integers(0, 10, 4)
        self.mu_shift = int(rng.integers(0, 16))
        self.pass_bits = int(rng.integers(0, 128))
        if not sec["mask"] & 1:
            self.pass_bits &= ~1
        if rng.random() < 0.3:
            self.pass_bits = 0

    def sec_fields(self):
        s = self.sec
        return [(s["stream"], 4), (s["start_prb"], 9), (s["prb_count"], 9), (s["mask"], 7),
                (s["qam_bits"], 3), (s["step"], 16), (s["recip"], 17), (s["budget"], 5),
                (s["seq"], 10)]

    def exp_beat(self, half, beat_b):
        comps = [c & 0xFFFF for c in self.comps[12 * half:12 * half + 12]]
        return (self.sec_fields() + [(int(self.first), 1), (int(self.last), 1), (beat_b, 1)]
                + array(comps, 16) + array(self.exp, 4) + [(self.mu_shift, 4)])

    def bfp_value(self, half):
        part = slice(12 * half, 12 * half + 12)
        fields = self.exp_beat(half, half)
        for w in (14, 12, 9, 8):
            fields += array(self.mant[w][part], w)
        return pack(fields)

    def mulaw_value(self, half):
        part = slice(12 * half, 12 * half + 12)
        return pack(array(self.code[10][part], 10) + array(self.code[8][part], 8))

    def mod_value(self, half):
        part = slice(12 * half, 12 * half + 12)
        return pack(array(self.index[part], 5) + [(1, 1)])

    def res_value(self, rng):
        fields = self.exp_beat(1, 1) + [(self.pass_bits, 7),
                                        (int(rng.integers(0, 1 << 35)), 35)]
        fields += [(int(rng.integers(0, 1 << 36)), 36) for _ in range(6)]
        return pack(fields)

    def expected(self):
        """Record bytes and statistics category, from the specification."""
        mask = self.sec["mask"]
        k = self.sec["qam_bits"]
        choice = None
        for bit, cand in enumerate(CANDIDATES):
            if mask >> bit & 1 and self.pass_bits >> bit & 1:
                choice = cand
                break
        if choice is None:
            header = 0x00
            fields = [c & 0xFFFF for c in self.comps]
            width = 16
            category = STAT_PASS if mask == 0 else STAT_FALLBACK
        else:
            name, method, width = choice
            if name == "mod":
                width = k
                fields = self.index
                param = k
                category = STAT_MOD
            elif name.startswith("bfp"):
                fields = self.mant[width]
                param = self.exp[BFP_SLOT[width]]
                category = STAT_BFP
            else:
                fields = self.code[width]
                param = self.mu_shift
                category = STAT_MULAW
            header = method << 4 | int(param)
        bits = pack((f, width) for f in fields)
        payload = bits.to_bytes(3 * width, "big")
        record = bytes([header]) + payload
        if self.first:
            s = self.sec
            sec_hdr = pack([(s["stream"], 4), (s["start_prb"], 9), (s["prb_count"], 9),
                            (s["seq"], 10), (s["step"], 16)])
            record = sec_hdr.to_bytes(6, "big") + record
        return record, category


def make_prbs(rng, sections):
    prbs = []
    for seq in range(sections):
        count = int(rng.integers(1, 7))
        k = int(rng.choice([1, 2, 3, 4, 5, 1, 2, 0, 6]))
        sec = {
            "stream": int(rng.integers(0, 16)),
            "start_prb": int(rng.integers(0, 273 - count)),
            "prb_count": count,
            "mask": int(rng.choice([0, 127, 1, 2, 4, 96, int(rng.integers(0, 128))])),
            "qam_bits": k,
            "step": int(rng.integers(0, 1 << 16)),
            "recip": int(rng.integers(0, 1 << 17)),
            "budget": int(rng.integers(0, 32)),
            "seq": seq % 1024,
        }
        if not 1 <= k <= 5:
            sec["mask"] &= ~1
        for p in range(count):
            prbs.append(Prb(rng, sec, p == 0, p == count - 1))
    return prbs


@cocotb.test()
async def test_selection_and_records(dut):
    """Random PRBs at full rate and with gaps; packets, statistics and credits."""
    rng = np.random.default_rng(6601)
    prbs = make_prbs(rng, 150)

    dut.rst_n.value = 0
    dut.clk.value = 0
    dut.enc_valid.value = 0
    dut.res_valid.value = 0
    dut.bfp_beat.value = 0
    dut.mulaw_beat.value = 0
    dut.mod_beat.value = 0
    dut.res.value = 0
    dut.flush_timeout.value = 8
    dut.reserved_beats.value = 0
    dut.m_axis_egress_tready.value = 1
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    expected_packets = []
    expected_stats = []
    packet = b""
    for prb in prbs:
        record, category = prb.expected()
        packet += record
        expected_stats.append((prb.sec["stream"], category))
        if prb.last:
            expected_packets.append(packet)
            packet = b""

    # Drive schedule: beat A, beat B, result CHECK_LATENCY after beat B
    events = {}
    cycle = 10
    for prb in prbs:
        events.setdefault(cycle, []).append(("a", prb))
        events.setdefault(cycle + 1, []).append(("b", prb))
        events.setdefault(cycle + 1 + CHECK_LATENCY, []).append(("res", prb))
        cycle += 2 + (int(rng.integers(0, 5)) if rng.random() < 0.3 else 0)
    last_event = max(events)

    reserved = 0
    stats = []
    packets = []
    current = b""
    credit_total = 0
    reserve_total = sum(reserve_beats(p.first, p.last) for p in prbs)
    n = 0
    while True:
        await FallingEdge(dut.clk)
        n += 1
        assert n < last_event + 2000, "watchdog: test did not finish"

        if value_of(dut.stat_evt) >> 7 & 1:
            evt = value_of(dut.stat_evt)
            stats.append((evt >> 3 & 0xF, evt & 0x7))
        credit = value_of(dut.credit_return)
        credit_total += credit
        level = value_of(dut.fifo_level)
        assert level <= FIFO_DEPTH

        ready = int(rng.random() < 0.8)
        if value_of(dut.m_axis_egress_tvalid) and ready:
            keep = value_of(dut.m_axis_egress_tkeep)
            count = bin(keep).count("1")
            assert keep == (1 << count) - 1, "TKEEP not contiguous"
            current += value_of(dut.m_axis_egress_tdata).to_bytes(32, "little")[:count]
            if value_of(dut.m_axis_egress_tlast):
                index = len(packets)
                assert current == expected_packets[index], f"packet {index} differs"
                packets.append(current)
                current = b""
        dut.m_axis_egress_tready.value = ready

        admitted = 0
        enc = {"a": None, "b": None}
        res = None
        for kind, prb in events.get(n, []):
            if kind == "res":
                res = prb
            else:
                enc[kind] = prb
                if kind == "a":
                    admitted = reserve_beats(prb.first, prb.last)
        beat = enc["a"] or enc["b"]
        half = 0 if enc["a"] else 1
        dut.enc_valid.value = int(beat is not None)
        if beat is not None:
            dut.bfp_beat.value = beat.bfp_value(half)
            dut.mulaw_beat.value = beat.mulaw_value(half)
            dut.mod_beat.value = beat.mod_value(half)
        dut.res_valid.value = int(res is not None)
        if res is not None:
            dut.res.value = res.res_value(rng)
        dut.reserved_beats.value = reserved
        reserved += admitted - credit

        if n > last_event and len(packets) == len(expected_packets) and reserved == 0 \
                and not value_of(dut.busy):
            break

    assert stats == expected_stats, "statistics events differ"
    assert credit_total == reserve_total, "credits returned differ from reserved"
    dut._log.info("PRBs %d packets %d cycles %d", len(prbs), len(packets), n)
