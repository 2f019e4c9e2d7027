# =============================================================================
# test_bfw_regs.py : applicator register map, status, interrupt and enable
# =============================================================================

import cocotb
import numpy as np

from model import bfw_model
from model.bfw_model import (COUNTERS, CTRL, IRQ_ENABLE, STATUS, STATUS_BITS, STATUS_IDLE,
                             reset_values)
from tb.axis import IqBeat
from tb.bfw_checks import (IrqTrace, check_counts, check_section, cut_beats, irq, load_rows,
                           raise_errors, random_rows, unterminated)
from tb.bfw_env import BfwEnv, watchdog

CYCLES = 12_000
STICKY_ALL = 0x3FF00
LOADED = (0, 1, 2, 3)
UNLOADED = 200
FULL_SCALE = 250

# Port transfer to irq in cycles, as the specification bounds it
IRQ_LIMIT = 4

UNMAPPED = (0x018, 0x01C, 0x058, 0x05C, 0x100, 0x408, 0x40C, 0x410, 0x800, 0x80C,
            0xC00, 0xFFC)


async def start(dut, seed, cycles=CYCLES, backpressure=0.0):
    env = BfwEnv(dut, seed=seed, max_cycles=cycles, backpressure=backpressure)
    await env.start()
    return env


# =============================================================================
# Accesses with their timing
# =============================================================================


class Access:
    """APB accesses that check PREADY timing and PSLVERR on every access."""

    def __init__(self, env, errors):
        self.env = env
        self.errors = errors

    async def read(self, offset, slverr=0):
        result = await self.env.read(offset)
        if result.waits != 1:
            self.errors.append(f"read {offset:#05x}: {result.waits} wait states, expected 1")
        if result.slverr != slverr:
            self.errors.append(f"read {offset:#05x}: PSLVERR {result.slverr}, expected {slverr}")
        return result.data

    async def write(self, offset, data, strb=0xF, slverr=0):
        result = await self.env.write(offset, data, strb)
        if result.waits != 0:
            self.errors.append(f"write {offset:#05x}: {result.waits} wait states, expected 0")
        if result.slverr != slverr:
            self.errors.append(f"write {offset:#05x}: PSLVERR {result.slverr}, expected {slverr}")
        return result

    async def expect(self, offset, value, what):
        data = await self.read(offset)
        if data != value:
            self.errors.append(f"{what}: {offset:#05x} reads {data:#010x}, expected {value:#010x}")
        return data

    async def snapshot(self):
        return {offset: await self.read(offset) for offset in reset_values(self.env.cfg)}


# =============================================================================
# Map, reset values and decoding
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_map_and_reset(dut):
    """ID, VERSION, CONFIG and every reset value, one wait state on reads,
    none on writes, and address bits 1:0 ignored."""
    env = await start(dut, seed=51)
    errors = []
    bus = Access(env, errors)
    for offset, value in reset_values(env.cfg).items():
        await bus.expect(offset, value, "reset value")
    await bus.expect(bfw_model.ID, 0x42465731, "ID")
    await bus.expect(bfw_model.VERSION, 0x00010000, "VERSION")
    await bus.expect(bfw_model.CONFIG, 64 | 16 << 8 | 256 << 16, "CONFIG")
    for low in (1, 2, 3):
        await bus.expect(bfw_model.ID + low, 0x42465731, f"ID at byte offset {low}")
        await bus.expect(bfw_model.CONFIG + low, bfw_model.config_value(env.cfg),
                         f"CONFIG at byte offset {low}")
    raise_errors(errors)
    await env.finish(log=dut._log)


@cocotb.test(**watchdog(CYCLES))
async def test_unmapped_and_read_only(dut):
    """Unmapped addresses complete with PSLVERR, read 0 and change nothing,
    including offsets that alias mapped ones in their low bits; writes to
    read-only registers are ignored without an error."""
    env = await start(dut, seed=52)
    errors = []
    bus = Access(env, errors)

    # some sticky bits and counts, so that a stray write would show
    env.send_beats([IqBeat(0x1234, 0, 1)])
    env.send_descriptor(env.section(0, 1, beams=[0] * 16).desc)
    await env.drain(quiet=16)
    await bus.write(IRQ_ENABLE, 0x0000_A500)
    before = await bus.snapshot()
    if before[STATUS] & STICKY_ALL == 0:
        errors.append("no sticky bit set before the unmapped accesses")

    for offset in UNMAPPED:
        data = await bus.read(offset, slverr=1)
        if data:
            errors.append(f"unmapped {offset:#05x} reads {data:#010x}")
        await bus.write(offset, 0, slverr=1)
        await bus.write(offset, 0xFFFF_FFFF, slverr=1)
    for offset in [bfw_model.ID, bfw_model.VERSION, bfw_model.CONFIG, *COUNTERS.values()]:
        await bus.write(offset, 0xFFFF_FFFF)
        await bus.write(offset, 0)
    after = await bus.snapshot()
    for offset, value in before.items():
        if after[offset] != value:
            errors.append(f"{offset:#05x} changed from {value:#010x} to {after[offset]:#010x}")
    raise_errors(errors)
    await env.finish(log=dut._log)


@cocotb.test(**watchdog(CYCLES))
async def test_byte_strobes(dut):
    """PSTRB selects the bytes a write updates in CTRL, IRQ_ENABLE and the
    W1C bits of STATUS; unlisted bits read 0."""
    env = await start(dut, seed=53)
    errors = []
    bus = Access(env, errors)

    steps = [(0xFFFF_FFFF, 0b0010, 0x0000_FF00), (0xFFFF_FFFF, 0b0100, 0x0003_FF00),
             (0, 0b0001, 0x0003_FF00), (0, 0b1000, 0x0003_FF00), (0, 0b0010, 0x0003_0000),
             (0, 0b0000, 0x0003_0000), (0xFFFF_FFFF, 0b1111, 0x0003_FF00),
             (0, 0b1111, 0)]
    for data, strb, value in steps:
        await bus.write(IRQ_ENABLE, data, strb)
        await bus.expect(IRQ_ENABLE, value, f"IRQ_ENABLE after {data:#x} with PSTRB {strb:04b}")

    # CTRL: byte 0 only, command bits read 0
    await bus.write(CTRL, 0, strb=0b1110)
    await bus.expect(CTRL, 1, "CTRL after a write of 0 without byte 0")
    await bus.write(CTRL, 0xFFFF_FFF9, strb=0b1111)
    await bus.expect(CTRL, 1, "CTRL after writing every bit but the commands")
    await bus.write(CTRL, 0xFFFF_FF00, strb=0b0001)
    env.enable = False
    await bus.expect(CTRL, 0, "CTRL after clearing ENABLE")
    await bus.write(CTRL, 1, strb=0b0001)
    env.enable = True
    await bus.expect(CTRL, 1, "CTRL after setting ENABLE")

    # STATUS: W1C by byte, on bits 15:8 and 17:16
    await raise_every_sticky(env)
    await bus.expect(STATUS, STICKY_ALL | STATUS_IDLE, "STATUS with every event")
    await bus.write(STATUS, 0xFFFF_FFFF, strb=0b1011)
    await bus.expect(STATUS, 0x0003_0001, "STATUS after W1C of byte 1")
    await bus.write(STATUS, 0xFFFF_FFFF, strb=0b0001)
    await bus.expect(STATUS, 0x0003_0001, "STATUS after a write to the IDLE byte")
    await bus.write(STATUS, 0x0001_0000, strb=0b0100)
    await bus.expect(STATUS, 0x0002_0001, "STATUS after W1C of bit 16")
    await bus.write(STATUS, 0xFFFF_FFFF, strb=0b0100)
    await bus.expect(STATUS, STATUS_IDLE, "STATUS after W1C of byte 2")
    raise_errors(errors)
    await env.finish(log=dut._log)


# =============================================================================
# Events
# =============================================================================


async def prepare_events(env):
    rows = random_rows(env, LOADED)
    rows[FULL_SCALE] = np.full((env.cfg.antennas, 2), -32768, dtype=np.int64)
    return await load_rows(env, rows)


def good(env, layers=2, prb_count=1, **fields):
    fields.setdefault("beams", [LOADED[i % len(LOADED)] for i in range(layers)])
    fields.setdefault("shift", 9)
    return env.section(layers, prb_count, **fields)


def trigger(env, name):
    """Queues traffic that raises exactly one event kind; returns the
    source items whose acceptance is the event, where that is a port
    transfer."""
    if name == "dropped":
        env.send_descriptor(env.section(0, 2, beams=[0] * 16).desc)
    elif name == "invalid":
        env.send(env.section(17, 1, shift=9))
    elif name == "short":
        section = good(env, 2, 2)
        env.send_descriptor(section.desc)
        env.send_beats(cut_beats(section, 3))
    elif name == "long":
        section = good(env, 1, 1)
        env.send_descriptor(section.desc)
        env.send_beats(unterminated(section, extra=2))
    elif name == "unmarked":
        beat = IqBeat(0x5A5A, 0, 1)
        env.send_beats([beat])
        return [beat]
    elif name == "orphan_desc":
        env.send_descriptor(good(env).desc)
        env.send(good(env))
    elif name == "orphan_sec":
        env.send(good(env), descriptor=False)
        env.send(good(env))
    elif name == "unloaded":
        env.send(good(env, 1, 1, beams=[UNLOADED]))
    elif name == "weights_discarded":
        items, _ = env.weight_items(40)
        items = items[:2]
        items[-1].tlast = 1
        env.send_weight_beats(items)
        return [items[-1]]
    elif name == "saturated":
        samples = np.zeros((1, 1, 12, 2), dtype=np.int64)
        samples[0, 0, 0] = -32768
        env.send(env.section(1, 1, beams=[FULL_SCALE], shift=0, samples=samples))
    return []


async def raise_every_sticky(env):
    await prepare_events(env)
    for name in STATUS_BITS:
        trigger(env, name)
        await env.drain(quiet=16)


def event_cycle(env, name, items):
    """Port cycle of an event, or None where it is internal."""
    if name == "saturated":
        taken = [beat.cycle for beat in env.out.beats if beat.tuser >> 29 & 1]
        return taken[0] if taken else None
    if not items:
        return None
    source = env.bfw if name == "weights_discarded" else env.iq
    cycles = [a.cycle for a in source.accepted if a.item is items[-1]]
    return cycles[0] if cycles else None


@cocotb.test(**watchdog(3 * CYCLES))
async def test_sticky_and_irq(dut):
    """Each of the ten events alone: its sticky bit and counter, irq only
    through its own enable, W1C of other bits leaves it, its own W1C clears
    it. Where the event is a port transfer, irq rises within four cycles."""
    env = await start(dut, seed=54, cycles=3 * CYCLES)
    errors = []
    bus = Access(env, errors)
    trace = IrqTrace(env)
    await prepare_events(env)
    latencies = {}
    for name, bit in STATUS_BITS.items():
        mask = 1 << bit
        before = await env.read_counters()

        # enabled alone before the event, for the rise time
        await bus.write(IRQ_ENABLE, mask)
        items = trigger(env, name)
        await env.drain(quiet=16)
        event = event_cycle(env, name, items)
        if event is not None:
            rise = trace.first_high(event)
            latencies[name] = None if rise is None else rise - event
            if rise is None or rise - event > IRQ_LIMIT:
                errors.append(f"{name}: irq {latencies[name]} cycles after the event")
        await bus.expect(STATUS, mask | STATUS_IDLE, f"STATUS after {name}")
        after = await env.read_counters()
        delta = {key: after[key] - before[key] for key in after}
        errors += [f"{name}: {text}" for text in check_counts(delta, {name: 1},
                                                              names=tuple(STATUS_BITS))]

        # irq follows the enables
        await bus.write(IRQ_ENABLE, STICKY_ALL & ~mask)
        await env.cycles(IRQ_LIMIT)
        if irq(env):
            errors.append(f"{name}: irq high with only other bits enabled")
        await bus.write(IRQ_ENABLE, mask)
        await env.cycles(IRQ_LIMIT)
        if not irq(env):
            errors.append(f"{name}: irq low with its bit set and enabled")

        # W1C of the other bits, then of its own
        await bus.write(STATUS, STICKY_ALL & ~mask)
        await bus.expect(STATUS, mask | STATUS_IDLE, f"STATUS after W1C of other bits ({name})")
        await bus.write(STATUS, mask)
        await env.cycles(IRQ_LIMIT)
        await bus.expect(STATUS, STATUS_IDLE, f"STATUS after W1C of {name}")
        if irq(env):
            errors.append(f"{name}: irq high after W1C")
        await bus.write(IRQ_ENABLE, 0)
    dut._log.info(f"irq cycles after the event: {latencies}")
    raise_errors(errors)
    await env.finish(log=dut._log)


@cocotb.test(**watchdog(CYCLES))
async def test_set_and_clear_together(dut):
    """W1C of UNMARKED while an unmarked beat is discarded every cycle: the
    bit stays set through the write, so irq never drops. After the stream
    the W1C clears it."""
    env = await start(dut, seed=55)
    errors = []
    bus = Access(env, errors)
    trace = IrqTrace(env)
    mask = 1 << STATUS_BITS["unmarked"]
    await bus.write(IRQ_ENABLE, mask)

    beats = [IqBeat(index + 1, 0, index % 7 == 6) for index in range(150)]
    env.send_beats(beats)
    await env.wait_for(lambda: len(env.iq.accepted) > 20, 200, "unmarked stream")
    accesses = []
    for _ in range(6):
        accesses.append((await bus.write(STATUS, mask)).cycle)
        data = await bus.read(STATUS)
        if not data & mask:
            errors.append(f"UNMARKED read 0 after a W1C in cycle {accesses[-1]}")
    await env.wait_for(lambda: env.iq.empty, 400, "end of the stream")
    cycles = [a.cycle for a in env.iq.accepted]
    stream = range(cycles[20], cycles[-1])
    gaps = [cycle for cycle in stream if not env.traces["iq_ready"][cycle]]
    if gaps:
        errors.append(f"stream not one beat a cycle: TREADY low in {len(gaps)} cycles")
    rise = trace.first_high(cycles[0])
    if rise is None or rise > accesses[0]:
        errors.append(f"irq not high before the first W1C in cycle {accesses[0]}")
    for cycle in range(rise or cycles[0], cycles[-1] + 1):
        if not trace.values.get(cycle):
            errors.append(f"irq low in cycle {cycle} during the stream (W1C in {accesses})")
            break

    await env.cycles(8)
    await bus.write(STATUS, mask)
    await env.cycles(IRQ_LIMIT)
    await bus.expect(STATUS, STATUS_IDLE, "STATUS after the stream and a W1C")
    if irq(env):
        errors.append("irq high after the final W1C")
    counts = await env.read_counters()
    errors += check_counts(counts, {"unmarked": len(beats)}, names=("unmarked",))
    raise_errors(errors)
    await env.finish(log=dut._log)


# =============================================================================
# Counters
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_stats_clear(dut):
    """STATS_CLEAR zeroes every counter and leaves the sticky bits; during
    a stream of events the count restarts from the clear."""
    env = await start(dut, seed=56)
    errors = []
    bus = Access(env, errors)
    await raise_every_sticky(env)
    env.send(good(env, 4, 3))
    await env.drain(quiet=16)
    status = await bus.read(STATUS)
    counts = await env.read_counters()
    empty = [name for name, value in counts.items() if not value]
    if empty:
        errors.append(f"counters still zero before the clear: {empty}")
    await env.stats_clear()
    counts = await env.read_counters()
    errors += check_counts(counts, {}, names=tuple(COUNTERS))
    await bus.expect(STATUS, status, "STATUS after STATS_CLEAR")
    await bus.expect(CTRL, 1, "CTRL after STATS_CLEAR")

    # clear in mid-stream: the count is the events after it, give or take
    # the event pipeline
    beats = [IqBeat(index + 1, 0, 1) for index in range(120)]
    env.send_beats(beats)
    await env.wait_for(lambda: len(env.iq.accepted) > 40, 200, "unmarked stream")
    access = (await env.stats_clear()).cycle
    await env.wait_for(lambda: env.iq.empty, 400, "end of the stream")
    await env.cycles(8)
    after = sum(1 for a in env.iq.accepted if a.item in beats and a.cycle > access)
    count = (await env.read_counters())["unmarked"]
    dut._log.info(f"UNMARKED {count} after a clear in mid-stream, {after} beats after "
                  f"the access phase")
    if abs(count - after) > 2:
        errors.append(f"UNMARKED reads {count} after a clear in mid-stream, "
                      f"{after} beats came after the access phase")
    raise_errors(errors)
    await env.finish(counters=False, log=dut._log)


# =============================================================================
# Enable and idle
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_enable(dut):
    """With CTRL.ENABLE clear no descriptor is taken and no section starts,
    the section in progress completes and weight transfers are taken."""
    env = await start(dut, seed=57, backpressure=0.2)
    errors = []
    bus = Access(env, errors)
    rows = await load_rows(env, random_rows(env, LOADED))

    running = good(env, 16, 5)
    waiting = good(env, 3, 2)
    env.send(running)
    env.send_descriptor(waiting.desc)
    await env.wait_for(lambda: len(env.iq.accepted) >= 20, 500, "running section")
    disabled_at = (await env.set_enable(0)).cycle
    env.send_beats(waiting.beats)
    refused = good(env, 2, 1)
    env.send(refused)
    row = env.write_beam(100)
    await env.cycles(300)

    held = [a for a in env.iq.accepted if any(a.item is beat for beat in waiting.beats)]
    if len(held) > 2:
        errors.append(f"{len(held)} beats of a section taken while disabled")
    ready = env.traces["desc_ready"][disabled_at + 1:env.cycle]
    if ready.any():
        errors.append(f"s_axis_desc_tready high in {int(ready.sum())} cycles while disabled")
    if any(a.item.tdata == refused.desc.pack() for a in env.desc.accepted):
        errors.append("descriptor taken while disabled")
    if not env.bfw.empty:
        errors.append("weight transfer not taken while disabled")
    errors += check_section(env, running, rows, what="section in progress at the disable")
    if [b for b in env.out.beats if b.tuser & 0xFFFF == waiting.desc.section_id]:
        errors.append("section started while disabled")
    status = await bus.read(STATUS)

    await env.set_enable(1)
    await env.drain()
    errors += check_section(env, waiting, rows, what="section queued before the disable")
    errors += check_section(env, refused, rows, what="section sent while disabled")
    probe = env.section(1, 1, beams=[100], shift=9)
    env.send(probe)
    await env.drain(quiet=24)
    errors += check_section(env, probe, {100: row}, what="beam written while disabled")
    dut._log.info(f"STATUS {status:#x} at the end of the disabled period")
    raise_errors(errors)
    await env.finish(log=dut._log)


async def expect_idle(bus, value, what, reads=4):
    for _ in range(reads):
        data = await bus.read(STATUS)
        if data & STATUS_IDLE != value:
            bus.errors.append(f"IDLE {data & STATUS_IDLE} {what}, expected {value}")
            return
        await bus.env.cycles(5)


@cocotb.test(**watchdog(CYCLES))
async def test_idle(dut):
    """STATUS.IDLE is low while a descriptor is queued, a weight transfer is
    partly received, a section is open or an output beat waits, and high
    once everything has drained and while waiting for a mark after reset."""
    env = await start(dut, seed=58)
    errors = []
    bus = Access(env, errors)
    await expect_idle(bus, 1, "after reset")
    env.send_beats([IqBeat(7, 0, 0), IqBeat(8, 0, 0)])
    await env.cycles(10)
    await expect_idle(bus, 1, "while discarding up to a mark after reset")
    await load_rows(env, random_rows(env, LOADED))
    await expect_idle(bus, 1, "after weight writes")

    # descriptor queued
    section = good(env, 4, 2)
    env.send_descriptor(section.desc)
    await env.cycles(10)
    await expect_idle(bus, 0, "with a descriptor queued")
    env.send_beats(section.beats)
    await env.drain(quiet=16)
    await expect_idle(bus, 1, "after the section drained")

    # weight transfer partly received
    items, row = env.weight_items(101)
    env.send_weight_beats(items[:3])
    await env.cycles(10)
    await expect_idle(bus, 0, "with a weight transfer partly received")
    env.send_weight_beats(items[3:])
    await env.wait_for(lambda: env.bfw.empty, 100, "rest of the transfer")
    await env.cycles(10)
    await expect_idle(bus, 1, "after the transfer was written")

    # section open
    section = good(env, 3, 2)
    env.send_descriptor(section.desc)
    env.send_beats(section.beats[:4])
    await env.cycles(20)
    await expect_idle(bus, 0, "with a section open")
    env.send_beats(section.beats[4:])
    await env.drain(quiet=16)
    await expect_idle(bus, 1, "after the open section drained")

    # output beat waiting
    env.out.hold = True
    section = good(env, 1, 1)
    env.send(section)
    await env.cycles(60)
    await expect_idle(bus, 0, "with output beats waiting")
    env.out.hold = False
    await env.drain(quiet=16)
    await expect_idle(bus, 1, "after the output drained")
    probe = env.section(1, 1, beams=[101], shift=9)
    env.send(probe)
    await env.drain(quiet=16)
    errors += check_section(env, probe, {101: row}, what="beam of the split transfer")
    raise_errors(errors)
    await env.finish(log=dut._log)
