# =============================================================================
# test_txw_pps_guard.py : timer settings swept across a PPS edge
# =============================================================================

from dataclasses import dataclass, field, replace

import cocotb

from model import txw_model
from model.txw_model import TxwRegisters, TxwTimeModel
from scaled_common import CFG, SECOND, start, watchdog

SECONDS = 40
WIDTH = 32
GUARD_LEAD = 4
MARGIN = 2
ENTRY_TOLERANCE = 1
WIDE_TOLERANCE = 300
NEXT_GAP = 30
LOCKED_CYCLES = 400
HOLDOVER_CYCLES = SECOND + 400

STATUS_TIMER = (txw_model.STATUS_LOCKED | txw_model.STATUS_HOLDOVER
                | txw_model.STATUS_TIME_JUMP | txw_model.STATUS_MISSING_PPS)
REGISTER_NAMES = {txw_model.PPS_DELAY: "PPS_DELAY",
                  txw_model.FRAME_OFFSET: "FRAME_OFFSET",
                  txw_model.PPS_TOLERANCE: "PPS_TOLERANCE"}


# =============================================================================
# Edge phases
# =============================================================================

@dataclass(frozen=True)
class Phase:
    delay: int
    locked_error: int
    holdover_error: int


# Phase error of edge E under the old settings, locked and after a missed
# edge. At delay 8 the alignment cycle falls inside a symbol of the running
# timer, at delay 21 on the first cycle of a symbol.
PHASES = (Phase(8, 90, 60), Phase(21, 100, 84))


def settings(register, phase, error):
    """Old value, new value and the PPS_TOLERANCE in force at edge E. Each
    pair gives one edge that is absorbed and one that is a time jump."""
    if register == txw_model.PPS_DELAY:
        if phase.delay == 8:
            return phase.delay, 15, error + 2
        return phase.delay, 13, error - 4
    if register == txw_model.FRAME_OFFSET:
        if phase.delay == 8:
            return 0, 3, error + 2
        return 2, 0, error + 2
    if phase.delay == 8:
        return 1, WIDE_TOLERANCE, 1
    return WIDE_TOLERANCE, 1, WIDE_TOLERANCE


def latency(delay):
    return CFG.pps_latency + delay


def placements(delay):
    """Effect cycles relative to E, from two cycles before the guarded
    cycles to two after them."""
    return range(-GUARD_LEAD - MARGIN, latency(delay) + MARGIN + 1)


# =============================================================================
# One placement
# =============================================================================

@dataclass
class Trial:
    label: str
    start: int
    edge: int = 0
    alignment: int = 0
    next_edge: int = 0
    end: int = 0
    write: int = 0
    reads: list = field(default_factory=list)


def edge_at(env, edge, seconds):
    env.pps.pulse(edge, seconds, width=WIDTH)
    return edge


async def clear_status(env):
    await env.write(txw_model.STATUS, txw_model.STATUS_STICKY)
    return env.cycle


async def read_timer(env, trial, cleared):
    error = await env.read(txw_model.PPS_ERROR)
    status = await env.read(txw_model.STATUS)
    trial.reads.append((cleared, error.setup + 1, error.data, status.setup + 1, status.data))


def model_with(env, trial, cycle):
    """Time model of the run with the trial's write moved to another cycle
    for the alignments. The holdover keeps the write as it was made."""
    writes = list(env.writes)
    writes[trial.write] = replace(writes[trial.write], cycle=cycle)
    settings = TxwRegisters(CFG, writes, env.resets)
    registers = TxwRegisters(CFG, env.writes, env.resets)
    return TxwTimeModel(CFG, registers, env.edges(), trial.end, settings=settings)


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


def outcome_at(model, edge):
    return [(item.cycle, item.frame, item.kind, item.error)
            for item in model.alignments if item.edge == edge]


def held(model, trial):
    """Whether the model holds over from before the sweep to the alignment
    of E, and otherwise stays locked and out of holdover until E."""
    aligned = outcome_at(model, trial.edge)
    if len(aligned) != 1 or not model.locked(trial.edge - GUARD_LEAD - MARGIN - 1):
        return None
    spans = [(entry, leave) for entry, leave in model.holdovers
             if trial.start <= entry <= trial.end]
    if not spans:
        return False
    entry, leave = spans[0]
    if len(spans) == 1 and entry < trial.edge - GUARD_LEAD - MARGIN and leave == aligned[0][0]:
        return True
    return None


def mismatches(env, model, trial):
    """Everything seen in the trial that the given model does not predict."""
    found = model.check_outputs(env.monitor.arrays, trial.start, trial.end, limit=3)
    for cleared, error_cycle, error, status_cycle, status in trial.reads:
        want_error = model.pps_error(error_cycle)
        want_status = expected_status(model, cleared, status_cycle)
        if status & STATUS_TIMER != want_status or error != want_error:
            found.append(f"cycle {status_cycle}: STATUS {status & STATUS_TIMER:#06x}, "
                         f"PPS_ERROR {CFG.fold(error)}, expected {want_status:#06x} and "
                         f"{CFG.fold(want_error)}")
    return found


async def run_trial(env, register, phase, holdover, offset):
    """Locked, or in holdover after a missed edge, then edge E with the
    register written from old to new in effect cycle E + offset, then edge
    E2. Returns the errors and the outcome at E."""
    error = phase.holdover_error if holdover else phase.locked_error
    old, new, tolerance = settings(register, phase, error)
    delay_old = phase.delay
    delay_new = new if register == txw_model.PPS_DELAY else phase.delay
    state = "holdover" if holdover else "locked"
    label = (f"{REGISTER_NAMES[register]} {old} to {new} at E {offset:+d}, "
             f"PPS_DELAY {delay_old}, {state}")

    # Lock from a RESYNC, so that the trial does not depend on the outcome
    # of the one before it, which may be either value
    await env.write(txw_model.PPS_DELAY, delay_old)
    await env.write(txw_model.FRAME_OFFSET, old if register == txw_model.FRAME_OFFSET else 0)
    await env.write(txw_model.PPS_TOLERANCE, ENTRY_TOLERANCE)
    cleared = await clear_status(env)
    trial = Trial(label, env.cycle + 4)
    await env.write_at(trial.start, txw_model.CTRL,
                       txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
    reference = edge_at(env, trial.start + 12, SECONDS) + latency(delay_old)
    await env.until(reference + 1)

    # Missed edge. The tolerance for E is written after the holdover cycle,
    # so that it leaves the holdover cycle where ENTRY_TOLERANCE puts it.
    if holdover:
        await env.until(reference + SECOND + ENTRY_TOLERANCE + 3)
    await read_timer(env, trial, cleared)
    await env.write(txw_model.PPS_TOLERANCE, tolerance)
    await read_timer(env, trial, cleared)

    # Edge E with the write
    seconds = SECONDS + 1 if holdover else SECONDS
    trial.alignment = reference + (SECOND if holdover else 0) + error
    trial.edge = edge_at(env, trial.alignment - latency(delay_old), seconds)
    effect = trial.edge + offset
    trial.write = len(env.writes)
    await env.write_at(effect, register, new)
    settled = max(trial.alignment, trial.edge + latency(delay_new), effect)
    await env.until(settled + 4)
    await read_timer(env, trial, cleared)

    # Edge E2
    cleared = await clear_status(env)
    trial.next_edge = edge_at(env, env.cycle + NEXT_GAP, seconds)
    await env.until(trial.next_edge + latency(max(delay_old, delay_new)) + 4)
    await read_timer(env, trial, cleared)
    trial.end = env.cycle

    # Exactly the rule outside the guarded cycles, either value inside
    errors = []
    guard_first = trial.edge - GUARD_LEAD
    new_model = model_with(env, trial, guard_first - 1)
    old_model = model_with(env, trial, trial.alignment + 1)
    unwritten = model_with(env, trial, trial.end + 1)
    if outcome_at(old_model, trial.edge) == outcome_at(new_model, trial.edge):
        errors.append(f"{label}: old and new value give one outcome at E")
    for name, model in (("old", old_model), ("new", new_model)):
        if outcome_at(model, trial.next_edge) == outcome_at(unwritten, trial.next_edge):
            errors.append(f"{label}: E2 after the {name} value at E has the outcome of "
                          f"the old value")
        if held(model, trial) != holdover:
            errors.append(f"{label}: E with the {name} value does not "
                          f"{'end a holdover' if holdover else 'find the timer locked'}")
    if effect < guard_first:
        allowed = {"new": new_model}
    elif effect > trial.alignment:
        allowed = {"old": old_model}
    else:
        allowed = {"new": new_model, "old": old_model}
    found = {name: mismatches(env, model, trial) for name, model in allowed.items()}
    matched = [name for name, text in found.items() if not text]
    if not matched:
        places = " or ".join(allowed)
        errors.append(f"{label}: outcome is not the {places} value (edge E {trial.edge}, "
                      f"alignment {trial.alignment}, E2 {trial.next_edge})")
        for name, text in found.items():
            errors += [f"  {name} value: {line}" for line in text]
    return errors, matched[0] if matched else "neither"


# =============================================================================
# Sweeps
# =============================================================================

def sweep_cycles():
    return sum(len(placements(phase.delay)) for phase in PHASES) * (
        LOCKED_CYCLES + HOLDOVER_CYCLES)


async def sweep(dut, register):
    env = await start(dut, sweep_cycles() + 200)
    errors = []
    for phase in PHASES:
        for holdover in (False, True):
            outcomes = []
            for offset in placements(phase.delay):
                found, outcome = await run_trial(env, register, phase, holdover, offset)
                errors += found
                outcomes.append(f"{offset:+d}:{outcome}")
            state = "holdover" if holdover else "locked"
            dut._log.info(f"{REGISTER_NAMES[register]} at PPS_DELAY {phase.delay}, {state}, "
                          f"outcome by effect cycle from E: {' '.join(outcomes)}")
    errors += env.violations
    dut._log.info(f"{len(errors)} errors in {env.cycle} cycles")
    assert not errors, "\n".join(errors[:60])


@cocotb.test(**watchdog(sweep_cycles() + 200))
async def test_delay_sweep(dut):
    """PPS_DELAY raised from 8 and lowered from 21, written in each cycle
    from E - 6 to two cycles after the alignment cycle of E, locked and in
    holdover."""
    await sweep(dut, txw_model.PPS_DELAY)


@cocotb.test(**watchdog(sweep_cycles() + 200))
async def test_frame_offset_sweep(dut):
    """FRAME_OFFSET changed at each placement, so that one value absorbs
    edge E and the other jumps to another frame."""
    await sweep(dut, txw_model.FRAME_OFFSET)


@cocotb.test(**watchdog(sweep_cycles() + 200))
async def test_tolerance_sweep(dut):
    """PPS_TOLERANCE widened at PPS_DELAY 8 and narrowed at 21, at each
    placement. In holdover the tolerance of E is written after the holdover
    cycle, so that the old value can absorb the edge that ends it."""
    await sweep(dut, txw_model.PPS_TOLERANCE)
