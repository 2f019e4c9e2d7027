# =============================================================================
# test_txw_pps_window.py : register writes and seconds around a PPS edge
# =============================================================================

from dataclasses import dataclass, field, replace

import cocotb

from model import txw_model
from model.txw_model import TxwRegisters, TxwTimeModel
from scaled_common import CFG, read_status, start, watchdog

DELAY = 8
SECONDS = 40
SPACING = 90
WIDTH = 32
WIDE_TOLERANCE = 1_000


def latency(delay=DELAY):
    return CFG.pps_latency + delay


def frame_of(seconds, offset=0):
    return CFG.frame_start(seconds, offset)


def fold(value):
    return CFG.fold(value % CFG.period)


def outputs(env, cycle):
    return tuple(int(env.monitor[name][cycle]) for name in
                 ("time_valid", "sym_tick", "time_frame", "time_subframe", "time_slot",
                  "time_symbol"))


def check_lock(env, alignment, frame, errors, label):
    """Loaded time in the alignment cycle, unlocked in the cycle before."""
    seen = outputs(env, alignment)
    if seen != (1, 1, frame, 0, 0, 0):
        errors.append(f"{label}: outputs in alignment cycle {alignment} are {seen}, "
                      f"expected (1, 1, {frame}, 0, 0, 0)")
    if env.monitor["time_valid"][alignment - 1] != 0:
        errors.append(f"{label}: time_valid high in cycle {alignment - 1}, before the "
                      f"alignment cycle")


def edge_at(env, edge, seconds=SECONDS):
    env.pps.pulse(edge, seconds, width=WIDTH)
    return edge


async def relock(env, seconds=SECONDS, delay=DELAY):
    """RESYNC, then an edge that locks. Returns the alignment cycle, in
    whose sample phase it returns."""
    effect = env.cycle + 4
    await env.write_at(effect, txw_model.CTRL, txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
    edge = edge_at(env, effect + 12, seconds)
    alignment = edge + latency(delay)
    await env.until(alignment + 1)
    return alignment


async def clear_status(env):
    await env.write(txw_model.STATUS, txw_model.STATUS_STICKY)


# =============================================================================
# RESYNC in every cycle from the edge to one past its alignment
# =============================================================================

async def resync_trial(env, offset, wide, errors):
    """Locked at a known phase, then an edge whose phase error is a jump
    under the default tolerance, or absorbed under a wide one, with a RESYNC
    whose effect cycle is offset cycles after edge E."""
    label = f"RESYNC at E + {offset}, {'wide' if wide else 'default'} tolerance"
    await env.write(txw_model.PPS_TOLERANCE, WIDE_TOLERANCE if wide else 1)
    await clear_status(env)
    first = await relock(env)
    previous = 0
    if wide:
        # An absorbed edge leaves a non-zero PPS_ERROR behind
        absorbed = edge_at(env, first - latency() + SPACING) + latency()
        previous = fold(absorbed - first)
        await env.until(absorbed + 1)
    edge = edge_at(env, env.cycle + SPACING - latency() + 1)
    alignment = edge + latency()
    error = fold(alignment - first)
    effect = edge + offset
    await env.write_at(effect, txw_model.CTRL, txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
    await env.until(alignment + 24)

    valid = env.monitor["time_valid"]
    pps_error = await env.read_data(txw_model.PPS_ERROR)
    status = await read_status(env)
    jumped = bool(status & txw_model.STATUS_TIME_JUMP)
    if effect < alignment:
        # Flushed and unlocked from the effect cycle, locked again by the edge
        if valid[effect - 1] != 1 or (valid[effect:alignment] != 0).any():
            errors.append(f"{label}: time_valid not low from cycle {effect} to "
                          f"{alignment - 1}")
        check_lock(env, alignment, frame_of(SECONDS), errors, label)
        if pps_error != 0 or jumped:
            errors.append(f"{label}: PPS_ERROR {pps_error}, TIME_JUMP {int(jumped)} after a "
                          f"locking alignment, expected 0 and 0")
    elif effect == alignment:
        # The RESYNC wins: no lock, no phase error, no event
        if valid[alignment - 1] != 1 or (valid[alignment:alignment + 24] != 0).any():
            errors.append(f"{label}: time_valid not low from the alignment cycle "
                          f"{alignment} on")
        if pps_error != previous & 0xFFFFFFFF or jumped:
            errors.append(f"{label}: PPS_ERROR {pps_error}, TIME_JUMP {int(jumped)}, "
                          f"expected {previous} and 0")
        if status & txw_model.STATUS_LOCKED:
            errors.append(f"{label}: LOCKED set after a RESYNC in the alignment cycle")
    else:
        # The alignment is compared as usual, then the RESYNC drops the lock
        if valid[alignment] != 1 or (valid[effect:alignment + 24] != 0).any():
            errors.append(f"{label}: time_valid not high in the alignment cycle "
                          f"{alignment} and low from {effect} on")
        if pps_error != error & 0xFFFFFFFF or jumped == wide:
            errors.append(f"{label}: PPS_ERROR {pps_error}, TIME_JUMP {int(jumped)}, "
                          f"expected {error} and {int(not wide)}")
        seen = outputs(env, alignment)
        if not wide and seen != (1, 1, frame_of(SECONDS), 0, 0, 0):
            errors.append(f"{label}: outputs {seen} in the jump's alignment cycle {alignment}")


@cocotb.test(**watchdog(40_000))
async def test_resync_around_edge(dut):
    """A RESYNC whose effect cycle is each cycle from edge E to one cycle
    after its alignment cycle, once where the edge would be a time jump
    and once where it would be absorbed."""
    env = await start(dut, 40_000)
    await env.write(txw_model.PPS_DELAY, DELAY)
    errors = []
    for offset in range(latency() + 2):
        for wide in (False, True):
            await resync_trial(env, offset, wide, errors)
    await env.finish(log=dut._log)
    cancelled = [item.edge for item, reason in env.time_model().cancelled
                 if reason == "resync"]
    if len(cancelled) != 2:
        errors.append(f"model cancelled {len(cancelled)} alignments by RESYNC, expected 2")
    assert not errors, "\n".join(errors)


# =============================================================================
# Timer settings written just outside the guarded cycles
# =============================================================================

# Writes take effect 6 cycles before edge E or 2 cycles after its alignment
# cycle, outside the guarded cycles under every reading of their bounds.
BEFORE = 6
AFTER = 2


@cocotb.test(**watchdog(6_000))
async def test_settings_outside_guard(dut):
    """PPS_DELAY, FRAME_OFFSET and PPS_TOLERANCE written just before the
    guarded cycles of an edge apply to that edge, and written just after
    its alignment cycle apply from the next edge on."""
    env = await start(dut, 6_000)
    await env.write(txw_model.PPS_DELAY, DELAY)
    errors = []

    # PPS_DELAY
    await relock(env)
    await env.write(txw_model.CTRL, txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
    edge = edge_at(env, env.cycle + 30)
    await env.write_at(edge - BEFORE, txw_model.PPS_DELAY, 20)
    await env.until(edge + latency(20) + 4)
    check_lock(env, edge + latency(20), frame_of(SECONDS), errors, "PPS_DELAY before")

    await env.write(txw_model.CTRL, txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
    edge = edge_at(env, env.cycle + 30)
    await env.write_at(edge + latency(20) + AFTER, txw_model.PPS_DELAY, DELAY)
    await env.until(edge + latency(20) + 4)
    check_lock(env, edge + latency(20), frame_of(SECONDS), errors, "PPS_DELAY after, this edge")
    await env.write(txw_model.CTRL, txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
    edge = edge_at(env, env.cycle + 30)
    await env.until(edge + latency() + 4)
    check_lock(env, edge + latency(), frame_of(SECONDS), errors, "PPS_DELAY after, next edge")

    # FRAME_OFFSET
    await env.write(txw_model.CTRL, txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
    edge = edge_at(env, env.cycle + 30)
    await env.write_at(edge - BEFORE, txw_model.FRAME_OFFSET, 5)
    await env.until(edge + latency() + 4)
    check_lock(env, edge + latency(), frame_of(SECONDS, 5), errors, "FRAME_OFFSET before")

    await env.write(txw_model.CTRL, txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
    edge = edge_at(env, env.cycle + 30)
    await env.write_at(edge + latency() + AFTER, txw_model.FRAME_OFFSET, 9)
    await env.until(edge + latency() + 4)
    check_lock(env, edge + latency(), frame_of(SECONDS, 5), errors,
               "FRAME_OFFSET after, this edge")
    await env.write(txw_model.CTRL, txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
    edge = edge_at(env, env.cycle + 30)
    await env.until(edge + latency() + 4)
    check_lock(env, edge + latency(), frame_of(SECONDS, 9), errors,
               "FRAME_OFFSET after, next edge")
    await env.write(txw_model.FRAME_OFFSET, 0)

    # PPS_TOLERANCE, from the default of 1 to a wide one and back
    await clear_status(env)
    first = await relock(env)
    edge = edge_at(env, env.cycle + SPACING)
    await env.write_at(edge - BEFORE, txw_model.PPS_TOLERANCE, WIDE_TOLERANCE)
    absorbed = edge + latency()
    await env.until(absorbed + 4)
    status = await read_status(env)
    pps_error = await env.read_data(txw_model.PPS_ERROR)
    if status & txw_model.STATUS_TIME_JUMP or pps_error != fold(absorbed - first):
        errors.append(f"PPS_TOLERANCE before: STATUS {status:#06x}, PPS_ERROR {pps_error}, "
                      f"expected no TIME_JUMP and {fold(absorbed - first)}")

    edge = edge_at(env, env.cycle + SPACING)
    second = edge + latency()
    await env.write_at(second + AFTER, txw_model.PPS_TOLERANCE, 1)
    await env.until(second + 4)
    status = await read_status(env)
    pps_error = await env.read_data(txw_model.PPS_ERROR)
    if status & txw_model.STATUS_TIME_JUMP or pps_error != fold(second - first):
        errors.append(f"PPS_TOLERANCE after, this edge: STATUS {status:#06x}, PPS_ERROR "
                      f"{pps_error}, expected no TIME_JUMP and {fold(second - first)}")
    edge = edge_at(env, env.cycle + SPACING)
    third = edge + latency()
    await env.until(third + 4)
    status = await read_status(env)
    pps_error = await env.read_data(txw_model.PPS_ERROR)
    if not status & txw_model.STATUS_TIME_JUMP or pps_error != fold(third - first):
        errors.append(f"PPS_TOLERANCE after, next edge: STATUS {status:#06x}, PPS_ERROR "
                      f"{pps_error}, expected TIME_JUMP and {fold(third - first)}")
    seen = outputs(env, third)
    if seen != (1, 1, frame_of(SECONDS), 0, 0, 0):
        errors.append(f"PPS_TOLERANCE after, next edge: outputs {seen} in the jump's "
                      f"alignment cycle {third}")
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)


# =============================================================================
# Seconds bus hold window
# =============================================================================

@cocotb.test(**watchdog(8_000))
async def test_seconds_hold_window(dut):
    """tai_seconds changing in each cycle from 6 cycles before edge E to 9
    after it. The value sampled at edge E + sync_stages is the one loaded,
    so a change driven up to cycle E + sync_stages - 1 is seen and a later
    one is not. pps rises half a cycle into cycle E - 1, so the changes
    from E - 4 to E + 6 fall inside the hold window, those at E - 5 and
    E + 7 on its bounds, and those at E - 6, E + 8 and E + 9 outside it."""
    env = await start(dut, 8_000)
    await env.write(txw_model.PPS_DELAY, DELAY)
    errors = []
    old, new = SECONDS, SECONDS + 1
    sampled = CFG.sync_stages - 1
    for change in range(-6, 10):
        await env.write(txw_model.CTRL, txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
        edge = env.cycle + 30
        env.pps.pulse(edge, old, width=WIDTH)
        env.pps._at(edge + change, "tai", new)
        alignment = edge + latency()
        await env.until(alignment + 4)
        expected = frame_of(new if change <= sampled else old)
        check_lock(env, alignment, expected, errors, f"seconds changed at E {change:+d}")
        await env.until(edge + WIDTH + 8)
    board = await env.finish(log=dut._log)
    frames = [alignment.frame for alignment in board.time.alignments]
    if len(frames) != 16:
        errors.append(f"model saw {len(frames)} alignments, expected 16")
    assert not errors, "\n".join(errors)


# =============================================================================
# Timer settings written inside the guarded cycles
# =============================================================================

GUARD_LEAD = 4
GUARD_CYCLES = GUARD_LEAD + CFG.pps_latency + DELAY + 1
TRIAL_CYCLES = 320
STATUS_TIMER = (txw_model.STATUS_LOCKED | txw_model.STATUS_HOLDOVER
                | txw_model.STATUS_TIME_JUMP | txw_model.STATUS_MISSING_PPS)
REGISTER_NAMES = {txw_model.PPS_DELAY: "PPS_DELAY",
                  txw_model.FRAME_OFFSET: "FRAME_OFFSET",
                  txw_model.PPS_TOLERANCE: "PPS_TOLERANCE"}


@dataclass
class GuardTrial:
    label: str
    start: int
    edge: int
    next_edge: int = 0
    end: int = 0
    write: int = 0
    reads: list = field(default_factory=list)


def guard_offsets(delay=DELAY):
    """Effect cycles from E - 4 to the alignment cycle of E, relative to E."""
    return range(-GUARD_LEAD, latency(delay) + 1)


def model_with(env, trial, cycle):
    """Time model of the run with the trial's write moved to another cycle."""
    writes = list(env.writes)
    writes[trial.write] = replace(writes[trial.write], cycle=cycle)
    registers = TxwRegisters(CFG, writes, env.resets)
    return TxwTimeModel(CFG, registers, env.edges(), trial.end)


def expected_status(model, cleared, cycle):
    status = 0
    if model.locked(cycle):
        status |= txw_model.STATUS_LOCKED
    if model.holdover(cycle):
        status |= txw_model.STATUS_HOLDOVER
    if any(cleared <= jump < cycle for jump in model.time_jumps):
        status |= txw_model.STATUS_TIME_JUMP
    if any(cleared <= entry < cycle for entry, _ in model.holdovers):
        status |= txw_model.STATUS_MISSING_PPS
    return status


def trial_alignments(model, trial):
    return [(item.edge, item.cycle, item.frame, item.kind, item.error)
            for item in model.alignments if item.edge in (trial.edge, trial.next_edge)]


def mismatches(env, model, trial):
    """Everything seen in the trial that the given model does not predict."""
    found = model.check_outputs(env.monitor.arrays, trial.start, trial.end, limit=3)
    for cleared, cycle, status, pps_error in trial.reads:
        want_status = expected_status(model, cleared, cycle)
        want_error = model.pps_error(cycle)
        if status & STATUS_TIMER != want_status or pps_error != want_error:
            found.append(f"cycle {cycle}: STATUS {status & STATUS_TIMER:#06x}, PPS_ERROR "
                         f"{CFG.fold(pps_error)}, expected {want_status:#06x} and "
                         f"{CFG.fold(want_error)}")
    return found


async def read_timer(env, trial, cleared):
    cycle = env.cycle
    pps_error = await env.read_data(txw_model.PPS_ERROR)
    status = await read_status(env)
    trial.reads.append((cleared, cycle, status, pps_error))


async def guard_trial(env, offset, register, old, new, locked):
    """Locked at a known phase or unlocked, then edge E with the register
    written from old to new in effect cycle E + offset, then edge E2 well
    clear of it."""
    timer = "locked" if locked else "unlocked"
    label = f"{REGISTER_NAMES[register]} {old} to {new} at E {offset:+d}, {timer}"
    await env.write(register, old)
    delay = old if register == txw_model.PPS_DELAY else DELAY
    delay_next = new if register == txw_model.PPS_DELAY else DELAY

    # Lock or unlock, then edge E with the write in its guarded cycles. The
    # trial is checked from the RESYNC on, because the outcome of the trial
    # before it may be either one.
    await clear_status(env)
    cleared = env.cycle
    start = env.cycle + 4
    if locked:
        await relock(env, delay=delay)
    else:
        await env.write_at(start, txw_model.CTRL,
                           txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
    trial = GuardTrial(label, start, edge_at(env, env.cycle + SPACING))
    trial.write = len(env.writes)
    await env.write_at(trial.edge + offset, register, new)
    guard_end = trial.edge + latency(delay)
    settled = max(guard_end, trial.edge + latency(delay_next))
    await env.until(settled + 4)
    await read_timer(env, trial, cleared)

    # Edge E2 with the new value
    await clear_status(env)
    cleared = env.cycle
    trial.next_edge = edge_at(env, env.cycle + SPACING)
    await env.until(trial.next_edge + latency(delay_next) + 4)
    await read_timer(env, trial, cleared)
    trial.end = env.cycle

    # Either outcome at E, the new value at E2
    errors = []
    old_model = model_with(env, trial, settled + 1)
    new_model = model_with(env, trial, trial.edge - GUARD_LEAD - 1)
    if trial_alignments(old_model, trial) == trial_alignments(new_model, trial):
        errors.append(f"{label}: the model gives one outcome for the old and the new "
                      f"value, so the trial cannot tell them apart")
    old_errors = mismatches(env, old_model, trial)
    new_errors = mismatches(env, new_model, trial)
    outcome = "new" if not new_errors else "old" if not old_errors else "neither"
    if old_errors and new_errors:
        errors.append(f"{label}: outcome is neither the old nor the new value "
                      f"(edge E {trial.edge}, E2 {trial.next_edge})")
        errors += [f"  old value: {text}" for text in old_errors]
        errors += [f"  new value: {text}" for text in new_errors]
    return errors, outcome


async def guard_sweep(dut, register, changes):
    trials = sum(len(guard_offsets(old if register == txw_model.PPS_DELAY else DELAY))
                 for old, _, _ in changes)
    env = await start(dut, trials * TRIAL_CYCLES + 200)
    await env.write(txw_model.PPS_DELAY, DELAY)
    await env.write(txw_model.PPS_TOLERANCE, 1)
    errors = []
    for old, new, locked in changes:
        delay = old if register == txw_model.PPS_DELAY else DELAY
        outcomes = []
        for offset in guard_offsets(delay):
            found, outcome = await guard_trial(env, offset, register, old, new, locked)
            errors += found
            outcomes.append(f"{offset:+d}:{outcome}")
        timer = "locked" if locked else "unlocked"
        dut._log.info(f"{REGISTER_NAMES[register]} {old} to {new}, {timer}, outcome by "
                      f"offset from E: {' '.join(outcomes)}")
    errors += env.violations
    dut._log.info(f"{trials} trials in {env.cycle} cycles")
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(4 * GUARD_CYCLES * TRIAL_CYCLES + 200))
async def test_delay_in_guard(dut):
    """PPS_DELAY lowered and raised in each cycle from E - 4 to the
    alignment cycle of E, with the timer locked and unlocked. The lowered
    value puts the new alignment cycle before some of the writes."""
    await guard_sweep(dut, txw_model.PPS_DELAY,
                      [(DELAY, 3, True), (DELAY, 14, True), (DELAY, 3, False),
                       (DELAY, 14, False)])


@cocotb.test(**watchdog(2 * GUARD_CYCLES * TRIAL_CYCLES + 200))
async def test_frame_offset_in_guard(dut):
    """FRAME_OFFSET changed in each cycle from E - 4 to the alignment cycle
    of E. With the timer locked both values give a time jump with different
    frames, and unlocked they lock to different frames."""
    await guard_sweep(dut, txw_model.FRAME_OFFSET, [(0, 5, True), (0, 5, False)])


@cocotb.test(**watchdog(2 * GUARD_CYCLES * TRIAL_CYCLES + 200))
async def test_tolerance_in_guard(dut):
    """PPS_TOLERANCE widened and narrowed in each cycle from E - 4 to the
    alignment cycle of E, so that one value absorbs the edge and the other
    makes it a time jump."""
    await guard_sweep(dut, txw_model.PPS_TOLERANCE,
                      [(1, WIDE_TOLERANCE, True), (WIDE_TOLERANCE, 1, True)])
