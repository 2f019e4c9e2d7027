# =============================================================================
# test_registers.py : register map, access types and APB timing
# =============================================================================

import cocotb
import numpy as np

from model import fhc_model, traffic
from tb import SectionMaker
from tb import apb
from tb.signals import read_bit

from regs_common import (CTRL_MASK, CTRL_RESET, IRQ_ENABLE_MASK, STATS_CLEAR,
                         STATUS_IDLE, STATUS_STICKY, STREAM_CFG_MASK,
                         STREAM_CFG_RESET, STREAMS, compare_snapshot, error_delta,
                         fail_on, model_errors, register_name, reset_and_queue,
                         reset_values, snapshot, start_env, stat_addresses,
                         unmarked_beats)

TIMEOUT_US = 60

UNMAPPED_LOW = [0x014, 0x018, 0x01C, 0x03C, 0x080, 0x084, 0x0C0, 0x0F8, 0x0FC]
UNMAPPED_STAT = [0x100 + 32 * n + offset for n in STREAMS for offset in (0x14, 0x18, 0x1C)]
UNMAPPED_HIGH = [0x300, 0x304, 0x3FC, 0x400, 0x800, 0xA5C, 0xF00, 0xFFC]


# =============================================================================
# Helpers
# =============================================================================

def counter_addresses():
    return list(apb.ERROR_COUNTERS.values()) + stat_addresses()


def mapped_addresses():
    return list(reset_values())


async def make_counters(env, rng):
    """Puts non-zero values into ERR_UNMARKED, STATUS.UNMARKED and a few
    statistics counters."""
    maker = SectionMaker()
    env.iq.extend(unmarked_beats(rng, 3))
    env.send(maker.make(6, [traffic.low_level_prb(rng, 10)], mask=0x00))
    env.send(maker.make(9, [traffic.low_level_prb(rng, 7) for _ in range(2)], mask=0x02))
    env.send(maker.make(15, [traffic.qam_prb(rng, 2, 500)], mask=0x01, qam_bits=2, step=500))
    await env.drain()
    expected = {apb.ERROR_COUNTERS["unmarked"]: 3,
                apb.stat_addr(6, 3): 1, apb.stat_addr(9, 1): 2, apb.stat_addr(15, 0): 1}
    values = await snapshot(env, expected)
    fail_on([f"{register_name(a)}: expected {v}, got {values[a].data}"
             for a, v in expected.items() if values[a].data != v],
            "counter setup traffic")


# =============================================================================
# Tests
# =============================================================================

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_values(dut):
    """Every mapped register reads its reset value, with one wait state on
    statistics reads, none elsewhere and no error."""
    env, _ = await start_env(dut)
    if read_bit(dut.irq) != 0:
        raise AssertionError("irq is not low after reset")
    results = await snapshot(env, mapped_addresses())
    fail_on(compare_snapshot(results, reset_values()), "reset values")
    env.assert_clean()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_access_types(dut):
    """Read-only registers ignore writes without an error, read-write fields
    keep what is written and unlisted bits read zero."""
    env, _ = await start_env(dut)
    rng = np.random.default_rng(101)
    await make_counters(env, rng)
    cases = []

    # read-only registers
    read_only = [apb.ID, apb.VERSION] + counter_addresses()
    before = await snapshot(env, read_only)
    for pattern in (0xFFFF_FFFF, 0x0000_0000, 0x5A5A_A5A5):
        for address in read_only:
            result = await env.apb.write(address, pattern)
            if result.slverr or result.waits:
                cases.append(f"write {pattern:#010x} to {register_name(address)}: slverr "
                             f"{result.slverr}, {result.waits} wait states")
    after = await snapshot(env, read_only)
    cases += [f"{register_name(a)} changed by writes: {before[a].data:#x} -> {after[a].data:#x}"
              for a in read_only if before[a].data != after[a].data]

    # STATUS: IDLE is read-only and W1C acts only on sticky bits
    status = (await env.apb.read(apb.STATUS)).data
    if status != STATUS_IDLE | (1 << apb.STATUS_BITS["unmarked"]):
        cases.append(f"STATUS after unmarked beats: {status:#x}")
    await env.apb.write(apb.STATUS, 0xFFFF_FFFF & ~STATUS_STICKY)
    status = (await env.apb.read(apb.STATUS)).data
    if status != STATUS_IDLE | (1 << apb.STATUS_BITS["unmarked"]):
        cases.append(f"STATUS after writing ones outside the sticky bits: {status:#x}")
    await env.apb.write(apb.STATUS, 0xFFFF_FFFF)
    status = (await env.apb.read(apb.STATUS)).data
    if status != STATUS_IDLE:
        cases.append(f"STATUS after writing all ones: {status:#x}, expected {STATUS_IDLE:#x}")

    # IRQ_ENABLE
    for pattern in (0xFFFF_FFFF, 0x0000_5500, 0x0000_00FF, 0x0000_0000):
        await env.apb.write(apb.IRQ_ENABLE, pattern)
        value = (await env.apb.read(apb.IRQ_ENABLE)).data
        if value != pattern & IRQ_ENABLE_MASK:
            cases.append(f"IRQ_ENABLE after writing {pattern:#010x}: {value:#x}")

    # STREAM_CFG, a different value in every stream
    for stream in STREAMS:
        await env.apb.write(apb.stream_cfg(stream), 0xFFFF_E0FE | (stream & 1) | (stream + 3) << 8)
    for stream in STREAMS:
        want = ((stream & 1) | ((stream + 3) << 8)) & STREAM_CFG_MASK
        value = (await env.apb.read(apb.stream_cfg(stream))).data
        if value != want:
            cases.append(f"STREAM_CFG[{stream}]: expected {want:#x}, got {value:#x}")
    for stream in STREAMS:
        await env.apb.write(apb.stream_cfg(stream), STREAM_CFG_RESET)

    # CTRL, last because STATS_CLEAR empties the counters
    for pattern in (0x0000_2A00, 0xFFFF_00FC, 0x0000_0801):
        await env.apb.write(apb.CTRL, pattern)
        value = (await env.apb.read(apb.CTRL)).data
        if value != pattern & CTRL_MASK:
            cases.append(f"CTRL after writing {pattern:#010x}: {value:#x}")
    counters = await snapshot(env, counter_addresses())
    cases += [f"{register_name(a)} cleared by a CTRL write with STATS_CLEAR 0"
              for a in (apb.ERROR_COUNTERS["unmarked"], apb.stat_addr(6, 3))
              if counters[a].data == 0]
    await env.apb.write(apb.CTRL, 0xFFFF_FFFF)
    value = (await env.apb.read(apb.CTRL)).data
    if value != 0xFFFF_FFFF & CTRL_MASK:
        cases.append(f"CTRL after writing all ones: {value:#x}, expected "
                     f"{0xFFFF_FFFF & CTRL_MASK:#x}")
    await env.apb.write(apb.CTRL, CTRL_RESET)

    fail_on(cases, "access types")
    env.assert_clean()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_byte_strobes(dut):
    """A write changes only the bytes whose PSTRB bit is set."""
    env, _ = await start_env(dut)
    rng = np.random.default_rng(102)
    await make_counters(env, rng)
    cases = []

    async def check(address, data, strb, want, what):
        write = await env.apb.write(address, data, strb=strb)
        if write.slverr or write.waits:
            cases.append(f"{register_name(address)} {what}: write slverr {write.slverr}, "
                         f"{write.waits} wait states")
        value = (await env.apb.read(address)).data
        if value != want:
            cases.append(f"{register_name(address)} {what}: write {data:#010x} strobe "
                         f"{strb:#03x}, expected {want:#x}, got {value:#x}")

    # CTRL: byte 0 holds ENABLE and STATS_CLEAR, byte 1 FLUSH_TIMEOUT
    await check(apb.CTRL, 0x0000_2000, 0x2, 0x2001, "timeout byte only")
    await check(apb.CTRL, 0x0000_FF00, 0x1, 0x2000, "enable byte only")
    await check(apb.CTRL, 0x0000_0003, 0x2, 0x0000, "stats clear byte not strobed")
    await check(apb.CTRL, 0xFFFF_FFFF, 0x0, 0x0000, "no strobe")
    await check(apb.CTRL, 0xFFFF_FFFF, 0xC, 0x0000, "upper bytes only")
    await check(apb.CTRL, 0x0000_0801, 0x3, 0x0801, "both bytes")
    counters = await snapshot(env, [apb.ERROR_COUNTERS["unmarked"], apb.stat_addr(9, 1)])
    cases += [f"{register_name(a)} cleared by a write whose STATS_CLEAR byte was not strobed"
              for a, r in counters.items() if r.data == 0]

    # STREAM_CFG: byte 0 holds ENABLE, byte 1 BUDGET
    for stream in (0, 7, 15):
        address = apb.stream_cfg(stream)
        await check(address, 0x0000_1F00, 0x1, 0x0C00, "enable byte only")
        await check(address, 0x0000_1F01, 0x2, 0x1F00, "budget byte only")
        await check(address, 0xFFFF_0501, 0xC, 0x1F00, "upper bytes only")
        await check(address, 0xFFFF_FFFF, 0x0, 0x1F00, "no strobe")
        await check(address, 0x0000_0501, 0x1, 0x1F01, "enable byte again")
        await check(address, 0x0000_0C01, 0xF, STREAM_CFG_RESET, "all bytes")

    # IRQ_ENABLE lies in byte 1
    await check(apb.IRQ_ENABLE, 0x0000_7F00, 0x1, 0x0000, "byte 0 only")
    await check(apb.IRQ_ENABLE, 0x0000_7F00, 0x2, 0x7F00, "byte 1 only")
    await check(apb.IRQ_ENABLE, 0x0000_0000, 0xD, 0x7F00, "byte 1 not strobed")
    await check(apb.IRQ_ENABLE, 0x0000_0000, 0x2, 0x0000, "byte 1 cleared")

    # STATUS: a W1C write with the sticky byte not strobed clears nothing
    await check(apb.STATUS, 0x0000_7F00, 0xD, STATUS_IDLE | 1 << apb.STATUS_BITS["unmarked"],
                "sticky byte not strobed")
    await check(apb.STATUS, 0x0000_7F00, 0x2, STATUS_IDLE, "sticky byte strobed")

    fail_on(cases, "byte strobes")
    env.assert_clean()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_unmapped(dut):
    """Unmapped addresses give PSLVERR and zero and change nothing; address
    bits 1:0 are ignored."""
    env, _ = await start_env(dut)
    rng = np.random.default_rng(103)
    await make_counters(env, rng)
    await env.apb.write(apb.IRQ_ENABLE, 1 << (8 + 4))
    cases = []
    before = await snapshot(env, mapped_addresses())

    for address in UNMAPPED_LOW + UNMAPPED_STAT + UNMAPPED_HIGH:
        read = await env.apb.read(address)
        if not read.slverr or read.data != 0:
            cases.append(f"read {address:#05x}: slverr {read.slverr}, data {read.data:#x}")
        if address < apb.STAT_BASE and read.waits != 0:
            cases.append(f"read {address:#05x}: {read.waits} wait states, expected 0")
        if address >= apb.STAT_BASE and read.waits > 1:
            cases.append(f"read {address:#05x}: {read.waits} wait states, expected at most 1")
        for pattern in (0xFFFF_FFFF, 0x0000_0000):
            write = await env.apb.write(address, pattern)
            if not write.slverr or write.waits:
                cases.append(f"write {pattern:#010x} to {address:#05x}: slverr "
                             f"{write.slverr}, {write.waits} wait states")

    after = await snapshot(env, mapped_addresses())
    cases += [f"{register_name(a)} changed by unmapped accesses: {before[a].data:#x} -> "
              f"{after[a].data:#x}" for a in before if before[a].data != after[a].data]
    if read_bit(dut.irq) != 1:
        cases.append("irq dropped after unmapped writes with UNMARKED set and enabled")

    # low address bits are ignored
    for offset in (1, 2, 3):
        read = await env.apb.read(apb.ID + offset)
        if read.slverr or read.data != apb.ID_VALUE:
            cases.append(f"read {apb.ID + offset:#05x}: slverr {read.slverr}, "
                         f"data {read.data:#x}, expected ID")
        read = await env.apb.read(apb.stat_addr(9, 1) + offset)
        if read.slverr or read.data != 2:
            cases.append(f"read {apb.stat_addr(9, 1) + offset:#05x}: slverr {read.slverr}, "
                         f"data {read.data}, expected STAT_BFP[9] = 2")
    write = await env.apb.write(apb.stream_cfg(4) + 3, 0x0000_1500)
    value = (await env.apb.read(apb.stream_cfg(4))).data
    if write.slverr or value != 0x1500:
        cases.append(f"write 0x1500 to {apb.stream_cfg(4) + 3:#05x}: slverr {write.slverr}, "
                     f"STREAM_CFG[4] reads {value:#x}")

    fail_on(cases, "unmapped and unaligned addresses")
    env.assert_clean()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_access_after_reset(dut):
    """An APB access can start in the first cycle after the reset ends."""
    env, _ = await start_env(dut)
    results = {}
    cases = []

    async def access(name, coroutine):
        results[name] = await coroutine

    await env.apb.write(apb.CTRL, 0x0000_3301)
    release = await reset_and_queue(
        env, lambda: cocotb.start_soon(access("id", env.apb.read(apb.ID))))
    await env.wait_for(lambda: "id" in results, 20, "first read after reset")
    read = results["id"]
    if read.cycle != release + 2 or read.data != apb.ID_VALUE or read.slverr:
        cases.append(f"read ID queued during reset: completed at cycle {read.cycle} "
                     f"(release edge {release}, expected {release + 2}), data "
                     f"{read.data:#x}, slverr {read.slverr}")

    ctrl = (await env.apb.read(apb.CTRL)).data
    if ctrl != CTRL_RESET:
        cases.append(f"CTRL after reset: {ctrl:#x}, expected {CTRL_RESET:#x}")

    release = await reset_and_queue(
        env, lambda: cocotb.start_soon(access("ctrl", env.apb.write(apb.CTRL, 0x0000_1401))))
    await env.wait_for(lambda: "ctrl" in results, 20, "first write after reset")
    write = results["ctrl"]
    value = (await env.apb.read(apb.CTRL)).data
    if write.cycle != release + 2 or write.slverr or value != 0x1401:
        cases.append(f"write CTRL 0x1401 queued during reset: completed at cycle "
                     f"{write.cycle} (expected {release + 2}), slverr {write.slverr}, "
                     f"CTRL reads {value:#x}")

    fail_on(cases, "APB access in the first cycle after reset")
    env.assert_clean()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_stats_clear(dut):
    """STATS_CLEAR reads 0, zeroes every counter and leaves sticky bits."""
    env, checker = await start_env(dut)
    rng = np.random.default_rng(104)
    maker = SectionMaker()
    cases = []

    # counters in every category and a few error counters
    env.iq.extend(unmarked_beats(rng, 2))
    for stream in (1, 4, 11):
        env.send(maker.make(stream, [traffic.qam_prb(rng, 3, 300) for _ in range(2)],
                            mask=0x7F, qam_bits=3, step=300))
        env.send(maker.make(stream, [traffic.low_level_prb(rng, 8) for _ in range(3)],
                            mask=0x02))
        env.send(maker.make(stream, [traffic.gaussian_prb(rng, 3000)], mask=0x00))
        env.send(maker.make(stream, [traffic.gaussian_prb(rng, 3000) for _ in range(2)],
                            mask=0x04))
    env.send(maker.make(2, [traffic.gaussian_prb(rng, 3000)], mask=0x02, prb_count=2))
    await env.set_stream(13, True, 31)
    env.send(maker.make(13, [traffic.gaussian_prb(rng, 8000)], mask=0x02))
    await env.drain()
    cases += await checker.compare_registers()
    counters = await snapshot(env, counter_addresses())
    if sum(1 for r in counters.values() if r.data) < 10:
        cases.append("setup traffic left fewer than ten non-zero counters")
    status_before = (await env.apb.read(apb.STATUS)).data

    await env.apb.write(apb.CTRL, CTRL_RESET | STATS_CLEAR)
    ctrl = (await env.apb.read(apb.CTRL)).data
    if ctrl != CTRL_RESET:
        cases.append(f"CTRL after a STATS_CLEAR write: {ctrl:#x}, expected {CTRL_RESET:#x}")
    counters = await snapshot(env, counter_addresses())
    cases += [f"{register_name(a)} is {r.data} after STATS_CLEAR"
              for a, r in counters.items() if r.data]
    status = (await env.apb.read(apb.STATUS)).data
    if status != status_before or status & STATUS_STICKY == 0:
        cases.append(f"STATUS {status_before:#x} before STATS_CLEAR, {status:#x} after")

    # counting starts again from zero
    checker.replay()
    at_clear = checker.final
    env.send(maker.make(4, [traffic.low_level_prb(rng, 8)], mask=0x02))
    env.iq.extend(unmarked_beats(rng, 1))
    await env.drain()
    checker.epochs = []
    final = checker.final
    for name, address in apb.ERROR_COUNTERS.items():
        want = final.errors[name] - at_clear.errors[name]
        value = (await env.apb.read(address)).data
        if value != want:
            cases.append(f"ERR_{name.upper()} after clear and more traffic: expected "
                         f"{want}, got {value}")
    for stream in (1, 4, 11):
        for category in range(5):
            want = final.stats[stream][category] - at_clear.stats[stream][category]
            value = (await env.apb.read(apb.stat_addr(stream, category))).data
            if value != want:
                cases.append(f"STAT_{apb.STAT_NAMES[category].upper()}[{stream}] after "
                             f"clear and more traffic: expected {want}, got {value}")

    checker.assert_ok()
    fail_on(cases, "statistics clear")
    env.assert_clean()


class _FixedProt:
    """Stands in for the master's PPROT driver and holds one value."""

    def __init__(self, signal, value):
        self.signal = signal
        self.value = value

    def set(self, _):
        self.signal.value = self.value


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_pprot_ignored(dut):
    """Accesses with every PPROT value behave as with PPROT 0."""
    env, _ = await start_env(dut)
    cases = []
    for prot in range(8):
        env.apb.pprot = _FixedProt(dut.apb_pprot, prot)
        budget = (prot * 3 + 1) & 0x1F
        write = await env.apb.write(apb.stream_cfg(prot), budget << 8)
        read = await env.apb.read(apb.stream_cfg(prot))
        ident = await env.apb.read(apb.ID)
        unmapped = await env.apb.read(0x014)
        if write.slverr or read.slverr or read.data != budget << 8:
            cases.append(f"PPROT {prot}: STREAM_CFG[{prot}] write slverr {write.slverr}, "
                         f"reads {read.data:#x} slverr {read.slverr}")
        if ident.data != apb.ID_VALUE or ident.slverr:
            cases.append(f"PPROT {prot}: ID reads {ident.data:#x}, slverr {ident.slverr}")
        if not unmapped.slverr:
            cases.append(f"PPROT {prot}: no PSLVERR at 0x014")
    fail_on(cases, "PPROT")
    env.assert_clean()


# =============================================================================
# Counter read timing
# =============================================================================

# Reads run back to back from EARLY cycles before the port transfer of the
# event to LATE cycles after the first cycle that includes it. The beat waits
# BEAT_LEAD idle cycles, so the first read can be placed ahead of it.
EARLY = 4
LATE = 4
BEAT_LEAD = 8

# First cycle that includes the event: an error from an unmarked beat outside
# a section, counted from its transfer, and a statistics event, counted from
# its check result
ERROR_INCLUDED = 3
STAT_INCLUDED = 3

TIMING_STREAM = 5


def model_stats(checker):
    checker.epochs = []
    return [list(row) for row in checker.replay()[-1].stats]


def stat_delta(before, after):
    return {(stream, category): after[stream][category] - before[stream][category]
            for stream in STREAMS for category in range(len(apb.STAT_NAMES))
            if after[stream][category] != before[stream][category]}


def accepted_cycle(env, item):
    return next((a.cycle for a in env.iq.accepted if a.item is item), None)


async def poll(env, address, first, done):
    """Reads address back to back, the first access phase starting in cycle
    first, until done(start) holds for the start of the last read. Returns
    (first access cycle, data, slverr) of every read."""
    reads = []
    setup = first - 1
    while True:
        result = await env.apb.read_at(address, setup)
        setup = None
        start = result.cycle - result.waits
        reads.append((start, result.data, result.slverr))
        if done(start):
            return reads


def judge(reads, old, new, earliest, latest, what):
    """Reads starting before earliest must return old, and reads from latest
    on new. Between the two either value is allowed, but never old after new.
    latest None leaves the window open to the last read."""
    cases = []
    new_at = None
    for start, data, slverr in reads:
        label = f"{what}: read starting in cycle {start}"
        if slverr:
            cases.append(f"{label}: PSLVERR set")
        if data not in (old, new):
            cases.append(f"{label}: {data}, expected {old} (old) or {new} (new)")
        elif start < earliest and data != old:
            cases.append(f"{label}: {data}, expected {old}, since the count includes the "
                         f"event only from cycle {earliest}")
        elif latest is not None and start >= latest and data != new:
            cases.append(f"{label}: {data}, expected {new}, since the count includes the "
                         f"event from cycle {latest}")
        elif data == old and new_at is not None:
            cases.append(f"{label}: old value {old} after the new value {new} was read "
                         f"in cycle {new_at}")
        if data == new and new_at is None:
            new_at = start
    return cases


def first_new(reads, new, origin):
    return next((start - origin for start, data, _ in reads if data == new), None)


def missing_offsets(offsets, low, high, what):
    missing = sorted(set(range(low, high + 1)) - set(offsets))
    if missing:
        return [f"{what}: no read started at offsets {missing} from the transfer "
                f"(range {low} to {high})"]
    return []


async def unmarked_event(env, checker, rng, phase):
    """One unmarked beat outside a section, with reads of ERR_UNMARKED every
    second cycle around it. Returns the cases and the read offsets from the
    transfer."""
    await env.drain()
    before = model_errors(checker)
    beat = unmarked_beats(rng, 1)[0]
    beat.gap = BEAT_LEAD
    env.iq.push(beat)
    planned = env.cycle + 1 + BEAT_LEAD

    def done(start):
        cycle = accepted_cycle(env, beat)
        return cycle is not None and start >= cycle + ERROR_INCLUDED + LATE

    address = apb.ERROR_COUNTERS["unmarked"]
    reads = await poll(env, address, planned - EARLY + phase, done)
    await env.drain()
    delta = error_delta(before, model_errors(checker))
    if delta != {"unmarked": 1}:
        raise AssertionError(f"stimulus gives model error counts {delta}")
    old = before["unmarked"]
    new = old + 1
    transfer = accepted_cycle(env, beat)
    included = transfer + ERROR_INCLUDED
    what = f"ERR_UNMARKED, beat taken in cycle {transfer}"
    env.dut._log.info(f"{what}: first new value read at offset "
                      f"{first_new(reads, new, transfer)}")
    cases = judge(reads, old, new, included, included, what)
    last = await env.apb.read(address)
    cases += judge([(last.cycle, last.data, last.slverr)], old, new, included, included,
                   what + ", read after drain")
    return cases, [start - transfer for start, _, _ in reads]


async def orphan_event(env, checker, rng, maker, phase):
    """A marked beat whose descriptor was lost meets the next section's
    descriptor. The error is not counted before the third cycle after the
    transfer, and later reads may return either count until the new one is
    read."""
    await env.drain()
    before = model_errors(checker)
    lost = maker.make(TIMING_STREAM, [traffic.low_level_prb(rng, 7)], mask=0x02)
    kept = maker.make(TIMING_STREAM, [traffic.low_level_prb(rng, 7)], mask=0x02)
    env.desc.push(kept.desc_item())
    lost.beats[0].gap = BEAT_LEAD
    env.iq.extend(lost.beats)
    env.iq.extend(kept.beats)
    planned = env.cycle + 1 + BEAT_LEAD
    marked = lost.beats[0]

    def done(start):
        cycle = accepted_cycle(env, marked)
        return cycle is not None and start >= cycle + ERROR_INCLUDED + 2 * LATE

    address = apb.ERROR_COUNTERS["orphan_sec"]
    reads = await poll(env, address, planned - EARLY + phase, done)
    await env.drain()
    delta = error_delta(before, model_errors(checker))
    if delta != {"orphan_sec": 1}:
        raise AssertionError(f"stimulus gives model error counts {delta}")
    old = before["orphan_sec"]
    new = old + 1
    transfer = accepted_cycle(env, marked)
    earliest = transfer + ERROR_INCLUDED
    what = f"ERR_ORPHAN_SEC, marked beat taken in cycle {transfer}"
    env.dut._log.info(f"{what}: first new value read at offset "
                      f"{first_new(reads, new, transfer)}")
    last = await env.apb.read(address)
    offsets = [start - transfer for start, _, _ in reads]
    reads.append((last.cycle, last.data, last.slverr))
    return judge(reads, old, new, earliest, last.cycle, what), offsets


async def stat_event(env, checker, rng, maker, phase):
    """A one-PRB BFP section, with reads of its statistics counter every third
    cycle from before its last beat to after the count includes it."""
    await env.drain()
    before = model_stats(checker)
    section = maker.make(TIMING_STREAM, [traffic.low_level_prb(rng, 7)], mask=0x02)
    section.beats[0].gap = BEAT_LEAD
    results = len(env.checks.results)
    env.send(section)
    planned = env.cycle + 2 + BEAT_LEAD
    last_beat = section.beats[-1]

    def check_cycle():
        return env.checks.results[results].cycle if len(env.checks.results) > results else None

    def done(start):
        cycle = check_cycle()
        return cycle is not None and start >= cycle + STAT_INCLUDED + LATE

    address = apb.stat_addr(TIMING_STREAM, fhc_model.CAT_BFP)
    reads = await poll(env, address, planned - EARLY + phase, done)
    await env.drain()
    delta = stat_delta(before, model_stats(checker))
    if delta != {(TIMING_STREAM, fhc_model.CAT_BFP): 1}:
        raise AssertionError(f"stimulus gives model statistics changes {delta}")
    old = before[TIMING_STREAM][fhc_model.CAT_BFP]
    new = old + 1
    transfer = accepted_cycle(env, last_beat)
    included = check_cycle() + STAT_INCLUDED
    what = (f"STAT_BFP[{TIMING_STREAM}], last beat taken in cycle {transfer}, check "
            f"result in cycle {check_cycle()}")
    env.dut._log.info(f"{what}: first new value read at offset "
                      f"{first_new(reads, new, transfer)}")
    cases = judge(reads, old, new, included, included, what)
    last = await env.apb.read(address)
    cases += judge([(last.cycle - last.waits, last.data, last.slverr)], old, new, included,
                   included, what + ", read after drain")
    return cases, [start - transfer for start, _, _ in reads], included - transfer


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_counter_read_timing(dut):
    """Reads of an error counter and a statistics counter placed at every
    cycle around their event return the count that the counter rules give for
    the first cycle of their access phase."""
    env, checker = await start_env(dut)
    rng = np.random.default_rng(105)
    maker = SectionMaker()
    cases = []

    # ERR_UNMARKED, exact from the third cycle after the transfer
    offsets = []
    for phase in range(2):
        found, placed = await unmarked_event(env, checker, rng, phase)
        cases += found
        offsets += placed
    cases += missing_offsets(offsets, -EARLY, ERROR_INCLUDED + LATE, "ERR_UNMARKED")

    # ERR_ORPHAN_SEC, old before the third cycle and at most one change after
    offsets = []
    for phase in range(2):
        found, placed = await orphan_event(env, checker, rng, maker, phase)
        cases += found
        offsets += placed
    cases += missing_offsets(offsets, -EARLY, ERROR_INCLUDED + LATE, "ERR_ORPHAN_SEC")

    # STAT_BFP, exact from the third cycle after the check result
    offsets = []
    bounds = []
    for phase in range(3):
        found, placed, included = await stat_event(env, checker, rng, maker, phase)
        cases += found
        offsets += placed
        bounds.append(included)
    cases += missing_offsets(offsets, -EARLY, min(bounds) + LATE, f"STAT_BFP[{TIMING_STREAM}]")

    cases += checker.compare()
    cases += await checker.compare_registers()
    fail_on(cases, "counter reads around their events")
    env.assert_clean()
