# =============================================================================
# test_txw_small.py : scheduler with two classes and depth 8
# =============================================================================

import dataclasses

import cocotb
import numpy as np

from model import txw_model
from model.txw_model import TxwConfig
from tb.txw_agents import RequestItem
from tb.txw_env import PERIOD_PS, TxwEnv

CFG = dataclasses.replace(TxwConfig.SCALED, num_classes=2, queue_depth=8)
SECOND = CFG.second
SECONDS = 40
MAP = txw_model.register_map(CFG)
PHASES = 12
PHASE_CYCLES = 700
FLUSH_PHASES = (2, 5, 8)
SAFE_LEVEL = CFG.queue_depth - 5


def watchdog(cycles):
    return dict(timeout_time=(cycles + 2_000) * PERIOD_PS, timeout_unit="ps")


class SmallTime:
    """Linear time after the lock and the advances that place a window."""

    def __init__(self, alignment, seconds):
        self.alignment = alignment
        self.origin = CFG.frame_start(seconds, 0) * CFG.frame

    def now(self, cycle):
        return (self.origin + cycle - self.alignment) % CFG.period

    def advance(self, target, cycle):
        return (target - self.now(cycle)) % CFG.period


async def locked_env(dut, cycles, backpressure=0.0, seed=1):
    """Environment locked by a PPS every second for the whole test."""
    env = TxwEnv(dut, CFG, seed=seed, max_cycles=cycles, backpressure=backpressure)
    await env.start()
    first = env.cycle + 40
    for index in range(cycles // SECOND + 1):
        env.pps.pulse(first + index * SECOND, SECONDS + index)
    alignment = first + CFG.pps_latency
    await env.until(alignment + 1)
    return env, SmallTime(alignment, SECONDS)


async def set_window(env, time, window_class, target, opening, closing):
    await env.set_class(window_class, open_advance=time.advance(target, opening),
                        close_advance=time.advance(target, closing))


# =============================================================================
# Register map
# =============================================================================

@cocotb.test(**watchdog(6_000))
async def test_small_registers(dut):
    """INFO reads two classes and depth 8, and the registers of classes 2
    and 3 are unmapped: PSLVERR, zero read data, and writes that change
    nothing."""
    env = TxwEnv(dut, CFG, max_cycles=6_000)
    await env.start()
    errors = []
    info = await env.read_data(txw_model.INFO)
    expected = 2 | 8 << 8
    if info != expected:
        errors.append(f"INFO reads {info:#010x}, expected {expected:#010x}")

    for offset in range(txw_model.CLASS_BASE, txw_model.CLASS_BASE + 4 * txw_model.CLASS_STRIDE,
                        4):
        mapped = offset in MAP
        result = await env.read(offset)
        if result.slverr != int(not mapped):
            errors.append(f"read of {offset:#05x}: PSLVERR {result.slverr}, mapped {mapped}")
        if not mapped and result.data:
            errors.append(f"read of unmapped {offset:#05x} returned {result.data:#010x}")
    for window_class in (2, 3):
        for register in range(0, txw_model.CLASS_STRIDE, 4):
            offset = txw_model.class_reg(window_class, register)
            if offset in MAP:
                errors.append(f"model maps class {window_class} register {offset:#05x}")
            result = await env.write(offset, 0xFFFFFFFF)
            if result.slverr != 1:
                errors.append(f"write to class {window_class} register {offset:#05x} "
                              "completed without PSLVERR")
            result = await env.read(offset)
            if result.data or result.slverr != 1:
                errors.append(f"class {window_class} register {offset:#05x} reads "
                              f"{result.data:#010x}, PSLVERR {result.slverr} after a write")

    for offset, spec in sorted(MAP.items()):
        if offset in (txw_model.TIME_LO, txw_model.TIME_HI):
            continue
        result = await env.read(offset)
        if result.slverr or result.data != spec.reset:
            errors.append(f"{spec.name} reads {result.data:#010x}, PSLVERR {result.slverr}, "
                          f"reset value {spec.reset:#010x}")
    env.assert_clean()
    assert not errors, "\n".join(errors)


# =============================================================================
# Classes above num_classes
# =============================================================================

@cocotb.test(**watchdog(4_000))
async def test_small_invalid_classes(dut):
    """Requests of classes 2 and 3, with every other field valid, are
    invalid and never released; classes 0 and 1 are released."""
    env, time = await locked_env(dut, 4_000)
    target = time.origin + CFG.frame
    opening = env.cycle + 200
    for window_class in (0, 1):
        await set_window(env, time, window_class, target, opening, opening + 1_000)
    good = [env.request_at(target, index % 2) for index in range(4)]
    bad = [env.request_at(target, 2 + index % 2) for index in range(6)]
    for index, tdata in enumerate(bad):
        if index < len(good):
            env.source.push(good[index])
        env.source.push(tdata)
    await env.until(opening + 100)
    status = await env.read_data(txw_model.STATUS)
    board = await env.finish(log=dut._log)

    errors = []
    index = {record.tdata: record for record in board.records}
    if any(index[tdata].verdict != "invalid" or index[tdata].beat for tdata in bad):
        errors.append(f"class 2 and 3 requests: {[(index[t].verdict, index[t].beat) for t in bad]}")
    if any(index[tdata].fate != "released" for tdata in good):
        errors.append(f"class 0 and 1 requests ended {[index[t].fate for t in good]}")
    if not status & txw_model.STATUS_INVALID:
        errors.append(f"STATUS {status:#06x}: INVALID clear")
    assert not errors, "\n".join(errors)


# =============================================================================
# Queue depth
# =============================================================================

@cocotb.test(**watchdog(4_000))
async def test_small_queue_fill(dut):
    """Sixteen class 0 requests ahead of their window: the queue fills at 8
    and the request stream stalls after 8 to 12 accepted requests, then
    every request leaves once the window opens."""
    env, time = await locked_env(dut, 4_000)
    target = time.origin + CFG.frame
    start = env.cycle + 40
    opening = start + 600
    await set_window(env, time, 0, target, opening, opening + 1_000)
    await set_window(env, time, 1, target, opening, opening + 1_000)
    fill = [env.request_at(target, 0) for _ in range(16)]
    behind = [env.request_at(target, 1) for _ in range(2)]
    stalls_before = len(env.source.stalls)
    env.source.push(fill[0], at=start)
    env.source.extend(fill[1:] + behind)
    await env.until(start + 300)

    errors = []
    stalls = env.source.stalls[stalls_before:]
    taken = [cycle for cycle, _ in env.source.transfers if cycle >= start]
    if not stalls:
        errors.append("request stream never stalled with 16 requests of one class queued")
    else:
        accepted = len([cycle for cycle in taken if cycle < stalls[0]])
        if not CFG.queue_depth <= accepted <= CFG.queue_depth + 4:
            errors.append(f"{accepted} requests accepted before the first stall, expected "
                          f"{CFG.queue_depth} to {CFG.queue_depth + 4}")
    if len(taken) > CFG.queue_depth + 4:
        errors.append(f"{len(taken)} requests taken while the class was full")
    level = await env.read_data(txw_model.class_reg(0, txw_model.LEVEL))
    if level != CFG.queue_depth:
        errors.append(f"LEVEL[0] reads {level} with the queue full")
    await env.until(opening + 200)
    board = await env.finish(log=dut._log)
    index = {record.tdata: record for record in board.records}
    if any(index[tdata].fate != "released" for tdata in fill + behind):
        errors.append(f"requests ended {sorted(set(index[t].fate for t in fill + behind))}")
    assert not errors, "\n".join(errors)


# =============================================================================
# Constrained-random integrity
# =============================================================================

def random_items(env, rng, target, early, count):
    items = []
    for _ in range(count):
        window_class = int(rng.integers(0, 2))
        kind = rng.random()
        if kind < 0.05:
            tdata = env.request_at(target, int(rng.integers(2, 4)))
        elif kind < 0.08:
            fields = CFG.time_fields(target % CFG.period)
            tdata = env.make_request(fields.frame, 0, 0, int(rng.integers(14, 16)), window_class)
        elif kind < 0.12:
            tdata = env.request_at(early, window_class)
        else:
            tdata = env.request_at(target, window_class)
        gap = int(rng.integers(1, 6)) if rng.random() < 0.2 else 0
        items.append(RequestItem(tdata, gap))
    return items


async def drain_intake(env, limit=4_000):
    """Pauses the request stream until no request can be held in the
    intake, which needs every queue far enough from full that the intake
    empties. Class registers change only then."""
    env.source.paused = True
    await env.wait_for(lambda: env.source.current is None, limit, "idle request bus")
    deadline = env.cycle + limit
    while True:
        levels = [await env.read_data(txw_model.class_reg(c, txw_model.LEVEL))
                  for c in range(CFG.num_classes)]
        if max(levels) <= SAFE_LEVEL:
            break
        if env.cycle > deadline:
            raise AssertionError(f"cycle {env.cycle}: queues still at {levels}")
        await env.cycles(20)
    await env.cycles(2 * txw_model.INTAKE_GUARD)


@cocotb.test(**watchdog(26_000))
async def test_small_integrity(dut):
    """Random requests of both classes with invalid and out-of-order ones,
    random windows, 50% TREADY, three flushes and enable toggles: every
    request ends in exactly one counter and the release stream keeps the
    release rules."""
    env, time = await locked_env(dut, 26_000, backpressure=0.5, seed=23)
    env.intake_stalls = True
    rng = np.random.default_rng(23)
    target = time.origin + CFG.frames_per_second * CFG.frame
    early = target - CFG.sym_cycles
    target_cycle = time.alignment + CFG.frames_per_second * CFG.frame
    await env.set_class(1, enable=1, late_send=1)
    openings = [env.cycle] * CFG.num_classes
    closings = [env.cycle] * CFG.num_classes
    flushes = toggles = phases = 0

    for phase in range(PHASES):
        await drain_intake(env)

        # Every window must open before the target itself
        if env.cycle + PHASE_CYCLES + 600 >= target_cycle:
            break
        phases += 1
        for c in range(CFG.num_classes):
            opening = max(openings[c] + 1, env.cycle + int(rng.integers(60, 500)))
            shape = rng.random()
            if shape < 0.2:
                length = -1
            elif shape < 0.5:
                length = int(rng.integers(0, 20))
            else:
                length = int(rng.integers(40, 400))
            openings[c], closings[c] = opening, min(opening + length, target_cycle)
            await set_window(env, time, c, target, openings[c], closings[c])
        await env.cycles(txw_model.INTAKE_GUARD + 2)
        env.source.paused = False
        env.source.extend(random_items(env, rng, target, early, int(rng.integers(6, 24))))
        phase_end = env.cycle + PHASE_CYCLES
        if phase in FLUSH_PHASES:
            await env.cycles(30)
            await env.write(txw_model.CTRL, txw_model.CTRL_FLUSH | txw_model.CTRL_ENABLE)
            flushes += 1
        while env.cycle < phase_end - 40:
            await env.cycles(int(rng.integers(10, 120)))
            if rng.random() < 0.15:
                await env.set_enable(0)
                await env.cycles(int(rng.integers(5, 200)))
                await env.set_enable(1)
                toggles += 1
        await env.until(max(phase_end, env.cycle + 1))
    env.source.paused = False
    await env.until(max(max(closings), env.cycle) + 200)
    env.sink.set_backpressure(0.0)
    await env.quiet(cycles=40)
    board = await env.finish(log=dut._log)
    tally = board.summary()
    dut._log.info(f"{phases} phases, {flushes} flushes, {toggles} enable toggles, "
                  f"end cycle {env.cycle}, target cycle {target_cycle}")
    assert phases >= 8, f"only {phases} phases fitted before the target"
    for fate in ("released", "released_late", "dropped_late", "flushed", "invalid", "order"):
        assert tally.get(fate, 0) > 0, f"random traffic produced no {fate} request: {tally}"
