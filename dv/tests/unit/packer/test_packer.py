"""Packer core and egress FIFO tests against a byte-stream model."""

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

BUS_BYTES = 32
FIFO_DEPTH = 64
MAX_RECORD = 55
SEC_HDR = 6
FLUSH_MARGIN = 4
# Cycles a flushed header may take beyond the timeout: one cycle into the
# output buffer, one postponed by a record in the flush cycle and two while
# the output buffer empties to one beat.
FLUSH_SLACK = 4
# PRB bytes per candidate: modulation k = 1 to 5, BFP and mu-law widths,
# passthrough
BODY_LENGTHS = [4, 7, 10, 13, 16, 25, 28, 31, 37, 43, 49]


def reserve_beats(first, last):
    if first and not last:
        return 1
    if last and not first:
        return 3
    return 2


def value_of(signal):
    value = signal.value
    try:
        return value.to_unsigned()
    except AttributeError:
        return int(value)


class Record:
    def __init__(self, index, data, hdr_off, first, last):
        self.index = index
        self.data = data
        self.hdr_off = hdr_off
        self.first = first
        self.last = last
        self.credit = reserve_beats(first, last)
        self.start = 0
        self.in_cycle = None
        self.hdr_cycle = None
        self.credit_cycle = None
        self.completed = []


def make_sections(rng, count, max_prbs, lengths, weights=None):
    """Records of `count` sections, each a list of PRB records."""
    records = []
    for _ in range(count):
        prbs = int(rng.integers(1, max_prbs + 1))
        for p in range(prbs):
            first = p == 0
            last = p == prbs - 1
            body = int(rng.choice(lengths, p=weights))
            size = body + (SEC_HDR if first else 0)
            data = rng.integers(0, 256, size, dtype=np.uint8).tobytes()
            records.append(Record(len(records), data, SEC_HDR if first else 0, first, last))
    return records


class Harness:
    def __init__(self, dut, rng, records, timeout, ready_prob, gap_max, delay,
                 max_cycles, stall_bursts=False):
        self.dut = dut
        self.rng = rng
        self.records = records
        self.timeout = timeout
        self.ready_prob = ready_prob
        self.gap_max = gap_max
        self.delay = delay
        self.max_cycles = max_cycles
        self.stall_bursts = stall_bursts

        pos = 0
        self.stream = bytearray()
        self.owner = []
        for rec in records:
            rec.start = pos
            pos += len(rec.data)
            self.stream += rec.data
            self.owner += [rec.index] * len(rec.data)
        self.header_pos = {rec.start + rec.hdr_off: rec for rec in records}
        self.record_end = {rec.start + len(rec.data): rec for rec in records}
        self.packet_ends = {rec.start + len(rec.data) for rec in records if rec.last}

        self.expected_packets = []
        packet = bytearray()
        for rec in records:
            packet += rec.data
            if rec.last:
                self.expected_packets.append(bytes(packet))
                packet = bytearray()

        self.cycle = 0
        self.allow = []
        self.reserved = 0
        self.next_admit = 0
        self.admit_at = 0
        self.in_flight = []
        self.core_pos = 0
        self.egress_bytes = 0
        self.packet = bytearray()
        self.packets = []
        self.credit_index = 0
        self.prev_stall = None
        self.stall_left = 0
        self.flush_beats = 0
        self.partial_beats = 0
        self.admit_blocked = 0
        self.max_level = 0

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.rec_valid.value = 0
        dut.rec_data.value = 0
        dut.rec_len.value = 0
        dut.rec_hdr_off.value = 0
        dut.rec_last.value = 0
        dut.rec_credit.value = 0
        dut.flush_timeout.value = self.timeout
        dut.reserved_beats.value = 0
        dut.m_axis_tready.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        assert value_of(dut.m_axis_tvalid) == 0, "TVALID high in reset"
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def drive_ready(self):
        if self.stall_bursts:
            if self.stall_left > 0:
                self.stall_left -= 1
                return 0
            if self.rng.random() < 0.02:
                self.stall_left = int(self.rng.integers(20, 120))
                return 0
        return int(self.rng.random() < self.ready_prob)

    def check_core_beat(self, data, count, last, flush):
        p0 = self.core_pos
        p1 = p0 + count
        assert 0 < count <= BUS_BYTES, f"core beat of {count} bytes"
        assert p1 <= len(self.stream), "core wrote more bytes than it was given"
        got = data.to_bytes(BUS_BYTES, "little")[:count]
        assert got == bytes(self.stream[p0:p1]), f"core bytes wrong at stream byte {p0}"
        assert last == (p1 in self.packet_ends), f"TLAST wrong on beat ending at {p1}"
        if flush:
            assert self.timeout != 0, "flush beat with the timeout disabled"
            assert not last, "flush beat marked last"
            assert p1 in self.record_end, "flush beat not ending at a record boundary"
            assert any(p in self.header_pos for p in range(p0, p1)), \
                "flush beat holds no PRB header byte"
            assert self.allow[self.cycle - 2], "flush beat made without FIFO room"
            self.flush_beats += 1
        if count < BUS_BYTES:
            assert last or flush, "partial beat without packet end or flush"
            self.partial_beats += 1
        for p in range(p0, p1):
            rec = self.header_pos.get(p)
            if rec is not None:
                rec.hdr_cycle = self.cycle
        if not flush:
            self.records[self.owner[p1 - 1]].completed.append(self.cycle)
        self.core_pos = p1

    def check_egress(self, tvalid, tready, tdata, tkeep, tlast):
        dut_beat = (tvalid, tdata, tkeep, tlast)
        if self.prev_stall is not None:
            assert tvalid, "TVALID dropped under backpressure"
            assert dut_beat == self.prev_stall, "egress beat changed under backpressure"
        self.prev_stall = dut_beat if (tvalid and not tready) else None
        if not (tvalid and tready):
            return
        count = bin(tkeep).count("1")
        assert count > 0 and tkeep == (1 << count) - 1, f"TKEEP {tkeep:#x} not contiguous"
        assert count == BUS_BYTES or tlast or self.timeout != 0, \
            "partial egress beat inside a packet with the flush disabled"
        self.packet += tdata.to_bytes(BUS_BYTES, "little")[:count]
        self.egress_bytes += count
        if tlast:
            index = len(self.packets)
            assert index < len(self.expected_packets), "more packets than sections"
            assert bytes(self.packet) == self.expected_packets[index], \
                f"packet {index} bytes differ from its records"
            self.packets.append(bytes(self.packet))
            self.packet = bytearray()

    async def run(self):
        dut = self.dut
        await self.reset()
        gap = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < self.max_cycles, "watchdog: test did not finish"

            level = value_of(dut.fifo_level)
            credit = value_of(dut.credit_return)
            busy = value_of(dut.busy)
            self.max_level = max(self.max_level, level)
            assert level <= FIFO_DEPTH, "FIFO level over its depth"
            self.allow.append(level + self.reserved + FLUSH_MARGIN <= FIFO_DEPTH)

            # Packer output, written to the FIFO at the end of this cycle
            if value_of(dut.beat_valid):
                self.check_core_beat(value_of(dut.beat_data), value_of(dut.beat_count),
                                     value_of(dut.beat_last), value_of(dut.beat_flush))

            # Credits arrive in record order
            if credit:
                assert self.credit_index < len(self.records), "credit with no record"
                rec = self.records[self.credit_index]
                assert rec.in_cycle is not None and self.cycle > rec.in_cycle, \
                    "credit before its record"
                assert credit == rec.credit, \
                    f"record {rec.index} returned {credit}, reserved {rec.credit}"
                rec.credit_cycle = self.cycle
                self.credit_index += 1

            # Egress
            tready = self.drive_ready()
            dut.m_axis_tready.value = tready
            tvalid = value_of(dut.m_axis_tvalid)
            if tvalid:
                self.check_egress(tvalid, tready, value_of(dut.m_axis_tdata),
                                  value_of(dut.m_axis_tkeep), value_of(dut.m_axis_tlast))
            else:
                self.check_egress(0, tready, 0, 0, 0)

            outstanding = sum(len(r.data) for r in self.records
                              if r.in_cycle is not None) - self.egress_bytes
            if outstanding > 0:
                assert busy, "busy low with bytes still in the packer or FIFO"

            # Admission, as the ingress does it, then a fixed pipeline delay
            admitted = 0
            if self.next_admit < len(self.records) and self.cycle >= self.admit_at:
                rec = self.records[self.next_admit]
                if level + self.reserved + rec.credit <= FIFO_DEPTH:
                    admitted = rec.credit
                    self.in_flight.append((self.cycle + self.delay, rec))
                    self.next_admit += 1
                    gap = 2 + int(self.rng.integers(0, self.gap_max - 1)) if self.gap_max > 2 else 2
                    self.admit_at = self.cycle + gap
                else:
                    self.admit_blocked += 1
            dut.reserved_beats.value = self.reserved
            self.reserved += admitted - credit

            if self.in_flight and self.in_flight[0][0] == self.cycle:
                _, rec = self.in_flight.pop(0)
                rec.in_cycle = self.cycle
                dut.rec_valid.value = 1
                dut.rec_data.value = int.from_bytes(rec.data, "little")
                dut.rec_len.value = len(rec.data)
                dut.rec_hdr_off.value = rec.hdr_off
                dut.rec_last.value = int(rec.last)
                dut.rec_credit.value = rec.credit
            else:
                dut.rec_valid.value = 0

            done = (self.next_admit == len(self.records) and not self.in_flight
                    and len(self.packets) == len(self.expected_packets)
                    and self.credit_index == len(self.records) and not busy)
            if done:
                break

        self.final_checks()

    def final_checks(self):
        assert self.core_pos == len(self.stream), "core lost bytes"
        assert self.reserved == 0, f"{self.reserved} reserved beats never returned"
        worst = 0
        for rec in self.records:
            assert rec.hdr_cycle is not None, f"record {rec.index} header never written"
            assert len(rec.completed) <= rec.credit, \
                f"record {rec.index} completed {len(rec.completed)} beats, reserved {rec.credit}"
            for written in rec.completed:
                assert written < rec.credit_cycle, \
                    f"record {rec.index} credit returned before its beat reached the FIFO"
            wait = rec.hdr_cycle - rec.in_cycle
            room = all(self.allow[rec.in_cycle - 1:rec.hdr_cycle])
            if self.timeout and room:
                worst = max(worst, wait - self.timeout)
                assert wait <= self.timeout + FLUSH_SLACK, \
                    f"record {rec.index} header waited {wait} cycles, timeout {self.timeout}"
        self.dut._log.info(
            "records %d packets %d cycles %d flush beats %d partial beats %d "
            "admission stalls %d max level %d worst wait over timeout %d",
            len(self.records), len(self.packets), self.cycle, self.flush_beats,
            self.partial_beats, self.admit_blocked, self.max_level, worst)


async def start(dut):
    # Reset is applied before the first clock edge, since the assertions
    # see a random state until then
    dut.rst_n.value = 0
    dut.clk.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())


@cocotb.test()
async def test_random_mix(dut):
    """Random records, gaps, packet ends and 25% backpressure."""
    await start(dut)
    rng = np.random.default_rng(1101)
    records = make_sections(rng, 120, 12, BODY_LENGTHS)
    harness = Harness(dut, rng, records, timeout=8, ready_prob=0.75, gap_max=6,
                      delay=20, max_cycles=40000)
    await harness.run()


@cocotb.test()
async def test_timeouts(dut):
    """Sparse small records at several timeouts, including 0 (disabled)."""
    await start(dut)
    for seed, timeout in [(2201, 0), (2202, 1), (2203, 2), (2204, 5), (2205, 8), (2206, 40),
                          (2207, 255)]:
        rng = np.random.default_rng(seed)
        records = make_sections(rng, 25, 20, [4, 7, 10, 13, 16, 25])
        harness = Harness(dut, rng, records, timeout=timeout, ready_prob=0.9, gap_max=12,
                          delay=16, max_cycles=40000)
        await harness.run()
        if timeout == 0:
            assert harness.flush_beats == 0


@cocotb.test()
async def test_alternating_worst_case(dut):
    """55-byte and 4-byte records alternating at one record every two cycles."""
    await start(dut)
    for seed, ready in [(3301, 1.0), (3302, 0.5)]:
        rng = np.random.default_rng(seed)
        records = []
        for s in range(40):
            prbs = 9
            for p in range(prbs):
                first = p == 0
                last = p == prbs - 1
                size = (55 if first else 49) if p % 2 == 0 else 4
                data = rng.integers(0, 256, size, dtype=np.uint8).tobytes()
                records.append(Record(len(records), data, SEC_HDR if first else 0, first, last))
        harness = Harness(dut, rng, records, timeout=8, ready_prob=ready, gap_max=2,
                          delay=20, max_cycles=40000)
        await harness.run()
        if ready == 1.0:
            assert harness.admit_blocked == 0, "admission throttled with egress ready"


@cocotb.test()
async def test_one_prb_sections(dut):
    """One-PRB passthrough sections at full rate: never throttled with egress ready."""
    await start(dut)
    rng = np.random.default_rng(4401)
    records = make_sections(rng, 200, 1, [49])
    harness = Harness(dut, rng, records, timeout=8, ready_prob=1.0, gap_max=2,
                      delay=36, max_cycles=20000)
    await harness.run()
    assert harness.admit_blocked == 0, "admission throttled with egress ready"


@cocotb.test()
async def test_heavy_backpressure(dut):
    """Long stalls and 70% backpressure fill the FIFO and stall admission."""
    await start(dut)
    rng = np.random.default_rng(5501)
    records = make_sections(rng, 80, 30, BODY_LENGTHS)
    harness = Harness(dut, rng, records, timeout=3, ready_prob=0.3, gap_max=4,
                      delay=24, max_cycles=80000, stall_bursts=True)
    await harness.run()
    assert harness.admit_blocked > 0, "backpressure never reached the admission check"
    assert harness.max_level >= FIFO_DEPTH - 8, "FIFO never filled"
