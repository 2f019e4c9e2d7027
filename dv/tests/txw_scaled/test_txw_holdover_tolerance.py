# =============================================================================
# test_txw_holdover_tolerance.py : PPS_TOLERANCE writes around the holdover cycle
# =============================================================================

from dataclasses import dataclass, field, replace

import cocotb

from model import txw_model
from model.txw_model import TxwRegisters, TxwTimeModel
from scaled_common import CFG, SECOND, start, watchdog

DELAY = 8
SECONDS = 40
WIDTH = 32
GUARD_LEAD = 4

NARROW      = 1
WIDE        = 10
EDGE_ERROR  = 5
SWEEP       = range(-3, EDGE_ERROR + 1)

LATE_FROM   = 300
LATE_TO     = 1
LATE_AT     = 100
RAISED      = 1_000
EXIT_AT     = 1_500

STATUS_TIMER = (txw_model.STATUS_LOCKED | txw_model.STATUS_HOLDOVER
                | txw_model.STATUS_TIME_JUMP | txw_model.STATUS_MISSING_PPS)


def latency():
    return CFG.pps_latency + DELAY


# =============================================================================
# Trial record and model checks
# =============================================================================

@dataclass
class Trial:
    label: str
    start: int = 0
    alignment: int = 0
    edge: int = 0
    write: int = 0
    end: int = 0
    reads: list = field(default_factory=list)


def edge_at(env, edge, seconds):
    env.pps.pulse(edge, seconds, width=WIDTH)
    return edge


async def clear_status(env):
    await env.write(txw_model.STATUS, txw_model.STATUS_STICKY)
    return env.cycle


async def read_timer(env, trial, cleared):
    status = await env.read(txw_model.STATUS)
    error = await env.read(txw_model.PPS_ERROR)
    trial.reads.append((cleared, status.setup + 1, status.data, error.setup + 1, error.data))


async def probe_status(env, trial, cleared, cycle):
    """STATUS read whose access phase begins in the given cycle."""
    status = await env.apb.read(txw_model.STATUS, at=cycle - 1)
    if status.setup + 1 != cycle:
        raise AssertionError(f"STATUS read sampled in cycle {status.setup + 1}, wanted {cycle}")
    trial.reads.append((cleared, cycle, status.data, None, None))


async def relock(env, trial, tolerance):
    """Settings, then RESYNC and an edge that locks. Returns the cycle of
    the status clear and the alignment cycle."""
    await env.write(txw_model.PPS_DELAY, DELAY)
    await env.write(txw_model.FRAME_OFFSET, 0)
    await env.write(txw_model.PPS_TOLERANCE, tolerance)
    await env.write(txw_model.IRQ_ENABLE, txw_model.STATUS_MISSING_PPS)
    cleared = await clear_status(env)
    trial.start = env.cycle + 4
    await env.write_at(trial.start, txw_model.CTRL,
                       txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
    reference = edge_at(env, trial.start + 12, SECONDS) + latency()
    await env.until(reference + 1)
    await read_timer(env, trial, cleared)
    return cleared, reference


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


def irq_errors(env, model, clears, first, last):
    """irq enabled for MISSING_PPS alone: high from the cycle after an
    entry into holdover until the next clear of the bit."""
    irq = env.monitor["irq"]
    found = []
    for cycle in range(first, last + 1):
        cleared = max(clear for clear in clears if clear < cycle)
        want = int(any(cleared <= entry < cycle for entry, _ in model.holdovers))
        if irq[cycle] != want:
            found.append(f"cycle {cycle}: irq {irq[cycle]}, expected {want}")
    if len(found) > 3:
        found = found[:3] + [f"{len(found)} cycles with a wrong irq in all"]
    return found


def mismatches(env, model, trial, clears):
    found = model.check_outputs(env.monitor.arrays, trial.start, trial.end, limit=3)
    found += irq_errors(env, model, clears, trial.start, trial.end)
    for cleared, status_cycle, status, error_cycle, error in trial.reads:
        want_status = expected_status(model, cleared, status_cycle)
        if status & STATUS_TIMER != want_status:
            found.append(f"cycle {status_cycle}: STATUS {status & STATUS_TIMER:#06x}, "
                         f"expected {want_status:#06x}")
        if error_cycle is None:
            continue
        want_error = model.pps_error(error_cycle)
        if error != want_error:
            found.append(f"cycle {error_cycle}: PPS_ERROR {CFG.fold(error)}, expected "
                         f"{CFG.fold(want_error)}")
    return found


def settings_with(env, trial, cycle):
    """Register fields with the trial's write moved to another cycle."""
    writes = list(env.writes)
    writes[trial.write] = replace(writes[trial.write], cycle=cycle)
    return TxwRegisters(CFG, writes, env.resets)


def outcome_at(model, edge):
    return [(item.cycle, item.frame, item.kind, item.error)
            for item in model.alignments if item.edge == edge]


# =============================================================================
# Edge that ends a holdover
# =============================================================================

async def edge_trial(env, offset):
    """Locked at R with PPS_TOLERANCE 1, edge E with the next seconds value
    aligning at R + S + 5, and PPS_TOLERANCE written to 10 with its effect
    cycle at R + S + offset."""
    sign = "-" if offset < 0 else "+"
    trial = Trial(f"PPS_TOLERANCE {NARROW} to {WIDE} at R + S {sign} {abs(offset)}")
    cleared, reference = await relock(env, trial, NARROW)
    base = reference + SECOND
    trial.alignment = base + EDGE_ERROR
    trial.edge = edge_at(env, trial.alignment - latency(), SECONDS + 1)

    # Write, then STATUS in the first free cycle from the old holdover cycle on
    effect = base + offset
    await env.until(effect - 8)
    trial.write = len(env.writes)
    await env.write_at(effect, txw_model.PPS_TOLERANCE, WIDE)
    await probe_status(env, trial, cleared, max(effect, base + 1) + 1)
    await env.after(trial.alignment + 4)
    await read_timer(env, trial, cleared)
    await env.until(trial.alignment + 60)
    await read_timer(env, trial, cleared)
    trial.end = env.cycle

    # HOLDOVER and MISSING_PPS from the write as made, the alignment of E
    # from the new or the old value
    errors = []
    registers = env.registers()
    edges = env.edges()
    models = {
        "new": TxwTimeModel(CFG, registers, edges, trial.end,
                            settings=settings_with(env, trial, trial.edge - GUARD_LEAD - 1)),
        "old": TxwTimeModel(CFG, registers, edges, trial.end,
                            settings=settings_with(env, trial, trial.alignment + 1)),
    }
    outcomes = {name: outcome_at(model, trial.edge) for name, model in models.items()}
    if outcomes["new"] == outcomes["old"]:
        errors.append(f"{trial.label}: old and new value give one outcome at E")
    for name, outcome in outcomes.items():
        if len(outcome) != 1 or outcome[0][0] != trial.alignment or \
                outcome[0][3] != EDGE_ERROR:
            errors.append(f"{trial.label}: E with the {name} value is {outcome}, not an "
                          f"alignment in cycle {trial.alignment} with error {EDGE_ERROR}")
    if models["new"].holdovers != models["old"].holdovers:
        errors.append(f"{trial.label}: holdover depends on the alignment's value")
    if not trial.edge - GUARD_LEAD <= effect <= trial.alignment:
        errors.append(f"{trial.label}: effect cycle {effect} outside the guarded cycles")

    clears = [cleared]
    found = {name: mismatches(env, model, trial, clears) for name, model in models.items()}
    matched = [name for name, text in found.items() if not text]
    if not matched:
        errors.append(f"{trial.label}: outcome is neither value's (R {reference}, edge E "
                      f"{trial.edge}, alignment {trial.alignment}, holdover "
                      f"{models['new'].holdovers})")
        for name, text in found.items():
            errors += [f"  {name} value: {line}" for line in text]
    entered = "holdover" if models["new"].holdovers else "no holdover"
    return errors, f"{offset:+d}:{entered}/{matched[0] if matched else 'neither'}"


def edge_sweep_cycles():
    return len(SWEEP) * (SECOND + 200)


@cocotb.test(**watchdog(edge_sweep_cycles() + 200))
async def test_tolerance_at_holdover_edge(dut):
    """PPS_TOLERANCE widened from 1 to 10 with its effect cycle in each
    cycle from R + S - 3 to the alignment at R + S + 5 of an edge with a
    phase error of 5. HOLDOVER and MISSING_PPS must follow the write as made
    and the alignment either value."""
    env = await start(dut, edge_sweep_cycles() + 200)
    errors = []
    outcomes = []
    for offset in SWEEP:
        found, outcome = await edge_trial(env, offset)
        errors += found
        outcomes.append(outcome)
    dut._log.info(f"effect cycle from R + S: holdover/alignment value: {' '.join(outcomes)}")
    errors += env.violations
    dut._log.info(f"{len(errors)} errors in {env.cycle} cycles")
    assert not errors, "\n".join(errors[:60])


# =============================================================================
# Tolerance lowered late in the second
# =============================================================================

@dataclass(frozen=True)
class Late:
    probe: int
    raise_at: int


# STATUS sampled in the cycle before and in the holdover cycle, and the
# tolerance raised in the first cycle after the holdover cycle
LATE_TRIALS = (Late(1, 6), Late(2, 6), Late(4, 3))


async def late_trial(env, case):
    """Locked with PPS_TOLERANCE 300, lowered to 1 with its effect cycle
    W at R + S + 100 and no edge, then raised to 1,000 in W + raise_at.
    MISSING_PPS is cleared and must not come back when the time passes one
    second plus 1,000, and an edge ends the holdover."""
    trial = Trial(f"PPS_TOLERANCE {LATE_FROM} to {LATE_TO} at R + S + {LATE_AT}, "
                  f"STATUS at W + {case.probe}, raised at W + {case.raise_at}")
    cleared, reference = await relock(env, trial, LATE_FROM)
    base = reference + SECOND
    effect = base + LATE_AT
    trial.alignment = base + EXIT_AT
    trial.edge = edge_at(env, trial.alignment - latency(), SECONDS + 1)

    await env.until(effect - 8)
    trial.write = len(env.writes)
    await env.write_at(effect, txw_model.PPS_TOLERANCE, LATE_TO)
    raise_effect = effect + case.raise_at
    if case.probe < case.raise_at:
        await probe_status(env, trial, cleared, effect + case.probe)
        await env.write_at(raise_effect, txw_model.PPS_TOLERANCE, RAISED)
    else:
        await env.write_at(raise_effect, txw_model.PPS_TOLERANCE, RAISED)
        await probe_status(env, trial, cleared, effect + case.probe)
    await env.until(effect + 40)
    await read_timer(env, trial, cleared)

    # MISSING_PPS cleared in holdover, then past one second plus the raised value
    clears = [cleared]
    cleared = await clear_status(env)
    clears.append(cleared)
    await env.until(base + RAISED + 40)
    await read_timer(env, trial, cleared)
    await env.until(trial.alignment + 4)
    await read_timer(env, trial, cleared)
    await env.until(trial.alignment + 40)
    trial.end = env.cycle

    errors = []
    model = env.time_model(trial.end)
    unlowered = TxwTimeModel(CFG, settings_with(env, trial, trial.end + 1), env.edges(),
                             trial.end)
    entries = [entry for entry, _ in model.holdovers if entry >= trial.start]
    others = [entry for entry, _ in unlowered.holdovers if entry >= trial.start]
    if len(entries) != 1 or entries == others:
        errors.append(f"{trial.label}: holdover entries {entries}, and {others} without "
                      "the lowering write")
    for text in mismatches(env, model, trial, clears):
        errors.append(f"{trial.label}: {text}")
    return errors, entries


def late_cycles():
    return len(LATE_TRIALS) * (SECOND + EXIT_AT + 300)


@cocotb.test(**watchdog(late_cycles() + 200))
async def test_tolerance_lowered_late(dut):
    """PPS_TOLERANCE lowered from 300 to 1 a second and 100 cycles after the
    last alignment sets HOLDOVER and raises MISSING_PPS in the second cycle
    after the write's effect cycle, and raising it again after the holdover
    cycle leaves HOLDOVER set without a second MISSING_PPS."""
    env = await start(dut, late_cycles() + 200)
    errors = []
    for case in LATE_TRIALS:
        found, entries = await late_trial(env, case)
        errors += found
        dut._log.info(f"STATUS at W + {case.probe}, raised at W + {case.raise_at}: model "
                      f"holdover entries {entries}")
    errors += env.violations
    dut._log.info(f"{len(errors)} errors in {env.cycle} cycles")
    assert not errors, "\n".join(errors[:60])
