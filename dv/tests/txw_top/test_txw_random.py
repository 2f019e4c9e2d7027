# =============================================================================
# test_txw_random.py : constrained-random integrity and reset in traffic
# =============================================================================

import cocotb
import numpy as np

from model import txw_model
from tb.txw_agents import RequestItem
from txw_common import (CFG, FRAME, SECONDS, LockTime, locked_env, set_window, symbol,
                        watchdog)

TARGET = symbol(2)
EARLY_TARGET = symbol(1)
PHASES = 24
PHASE_CYCLES = 600


def random_items(env, rng, count):
    items = []
    for _ in range(count):
        window_class = int(rng.integers(0, 4))
        kind = rng.random()
        if kind < 0.04:
            tdata = env.make_request(FRAME, int(rng.integers(10, 16)), 0, 0, window_class)
        elif kind < 0.07:
            tdata = env.make_request(FRAME, 0, 0, int(rng.integers(14, 16)), window_class)
        elif kind < 0.10:
            tdata = env.request_at(EARLY_TARGET, window_class)
        else:
            tdata = env.request_at(TARGET, window_class)
        gap = int(rng.integers(1, 6)) if rng.random() < 0.2 else 0
        items.append(RequestItem(tdata, gap))
    return items


async def new_windows(env, time, rng, openings, closings):
    """Pauses the intake and gives every class a new window for TARGET,
    opening later than its last one. One window in ten is empty, closing
    the cycle before it opens, and three in ten are short."""
    env.source.paused = True
    await env.wait_for(lambda: env.source.current is None, 2_000, "idle request bus")
    await env.cycles(txw_model.INTAKE_GUARD + 2)
    target_cycle = time.alignment + (TARGET - time.origin)
    for c in range(4):
        opening = max(openings[c] + 1, env.cycle + int(rng.integers(40, 700)))
        shape = rng.random()
        if shape < 0.1:
            length = -1
        elif shape < 0.4:
            length = int(rng.integers(0, 40))
        else:
            length = int(rng.integers(40, 500))
        closing = min(opening + length, target_cycle)
        openings[c], closings[c] = opening, closing
        await set_window(env, time, c, TARGET, opening, closing)
    await env.cycles(txw_model.INTAKE_GUARD + 2)
    env.source.paused = False


@cocotb.test(**watchdog(30_000))
async def test_random_integrity(dut):
    """Random requests of every class with invalid and out-of-order ones,
    random windows, 50% TREADY, flushes and enable toggles: every request
    ends in exactly one counter and the release stream keeps the release rules."""
    env, time = await locked_env(dut, 30_000, backpressure=0.5, seed=11)
    rng = np.random.default_rng(11)
    for c in range(4):
        await env.set_class(c, enable=1, late_send=c % 2)
    openings = [env.cycle] * 4
    closings = [env.cycle] * 4
    flushes = toggles = 0
    for _ in range(PHASES):
        await new_windows(env, time, rng, openings, closings)
        env.source.extend(random_items(env, rng, int(rng.integers(10, 45))))
        phase_end = env.cycle + PHASE_CYCLES
        while env.cycle < phase_end - 40:
            await env.cycles(int(rng.integers(10, 120)))
            event = rng.random()
            if event < 0.05:
                await env.write(txw_model.CTRL, txw_model.CTRL_FLUSH | txw_model.CTRL_ENABLE)
                flushes += 1
            elif event < 0.20:
                await env.set_enable(0)
                await env.cycles(int(rng.integers(5, 300)))
                await env.set_enable(1)
                toggles += 1
        await env.until(max(phase_end, env.cycle + 1))
    await env.until(max(closings) + 200)
    env.sink.set_backpressure(0.0)
    await env.quiet(cycles=40)
    board = await env.finish(log=dut._log)
    tally = board.summary()
    dut._log.info(f"{flushes} flushes, {toggles} enable toggles")
    for fate in ("released", "released_late", "dropped_late", "flushed", "invalid", "order"):
        assert tally.get(fate, 0) > 0, f"random traffic produced no {fate} request: {tally}"


# =============================================================================
# Reset in mid-traffic
# =============================================================================

@cocotb.test(**watchdog(12_000))
async def test_reset_in_traffic(dut):
    """Reset while a beat waits on the release stream and requests are
    queued, with PPS held high through the reset; then a fresh lock and
    good traffic, checked in full."""
    env, time = await locked_env(dut, 12_000, backpressure=0.6, seed=7)
    rng = np.random.default_rng(7)
    opening = env.cycle + 100
    for c in range(4):
        await set_window(env, time, c, TARGET, opening + 40 * c, opening + 2_000)
    env.source.extend(random_items(env, rng, 120))
    await env.wait_for(lambda: len(env.sink.beats) >= 20 and env.sink.waiting, 4_000,
                       "beat waiting for TREADY")
    env.pps.set_level(env.cycle + 1, 1)
    await env.reset(cycles=6)

    errors = []
    if not env.sink.cut:
        errors.append("no beat was on the release stream at the reset")
    regs = txw_model.register_map(CFG)
    for offset in (txw_model.CTRL, txw_model.STATUS, txw_model.PPS_ERROR, txw_model.DROP_INVALID,
                   txw_model.class_reg(0, txw_model.OPEN_ADVANCE),
                   txw_model.class_reg(3, txw_model.CLOSE_ADVANCE),
                   txw_model.class_reg(1, txw_model.LEVEL),
                   txw_model.class_reg(2, txw_model.RELEASED)):
        value = await env.read_data(offset)
        if value != regs[offset].reset:
            errors.append(f"{regs[offset].name} reads {value:#x} after the reset")
    await env.cycles(100)
    if env.monitor["time_valid"][env.cycle] != 0:
        errors.append("locked after a reset with PPS held high")

    env.pps.set_level(env.cycle + 1, 0)
    await env.cycles(20)
    alignment = await env.lock(SECONDS + 1)
    time = LockTime(alignment, CFG.frame_start(SECONDS + 1, 0) * CFG.frame)
    target = time.origin + CFG.symbol_start(2)
    opening = env.cycle + 100
    for c in range(4):
        await set_window(env, time, c, target, opening + 30 * c, opening + 1_500)
    sent = [env.request_at(target, index % 4) for index in range(150)]
    env.source.extend(sent)
    await env.until(opening + 1_700)
    env.sink.set_backpressure(0.0)
    await env.quiet(cycles=40)
    board = await env.finish(log=dut._log)
    fates = [record.fate for record in board.records if record.tdata in set(sent)]
    if fates.count("released") + fates.count("released_late") != len(sent):
        errors.append(f"good traffic after the reset ended {sorted(set(fates))}")
    assert not errors, "\n".join(errors)
