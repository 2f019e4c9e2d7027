# =============================================================================
# test_bfw_table_race.py : beam rewrites at every PRB and clears against writes
# =============================================================================

from collections import Counter

import cocotb
import numpy as np

from model import bfw_model
from model.bfw_model import (HALF_RES, PRB_RES, events_forced, events_possible,
                             expected_beats, unpack_out_user)
from tb.bfw_checks import (check_section, expected_section, load_rows, raise_errors,
                           read_status, section_outputs, sticky_set)
from tb.bfw_env import BfwEnv, watchdog
from tb.signals import read_bit

# =============================================================================
# Run sizes and clear outcomes
# =============================================================================

REWRITE_PRBS   = 320
REWRITE_CYCLES = 24_000

WRITTEN_CLEARED = "written, then cleared"
DISCARDED       = "discarded"
WRITTEN_AFTER   = "written after the clear"

# Outcomes of the clearing rules for a last beat at each offset from the
# CLEAR_BEAMS access phase. With the sequencer idle every cycle is a PRB
# boundary, so a beam whose last beat comes before the access phase is
# written before the clear applies in the cycle after it, and one whose last
# beat comes in the access phase meets the clear at its first boundary still
# staged. Held inside a PRB, no boundary comes before the hold ends.
CLEAR_OUTCOMES = {
    "idle": {-3: WRITTEN_CLEARED, -2: WRITTEN_CLEARED, -1: WRITTEN_CLEARED,
             0: DISCARDED, 1: WRITTEN_AFTER, 2: WRITTEN_AFTER, 3: WRITTEN_AFTER},
    "held": {-3: DISCARDED, -2: DISCARDED, -1: DISCARDED, 0: DISCARDED,
             1: WRITTEN_AFTER, 2: WRITTEN_AFTER, 3: WRITTEN_AFTER},
}

ZERO_COUNTERS = ("dropped", "invalid", "short", "long", "orphan_desc", "orphan_sec",
                  "unmarked")


# =============================================================================
# Table states of the rewrite runs
# =============================================================================

class TableStates:
    """State j of the beam table holds the first j good transfers of the
    epoch, in the order of their last beats."""

    def __init__(self, writes):
        self.writes = sorted(writes, key=lambda event: event.cycle)
        self.cycles = np.asarray([event.cycle for event in self.writes], dtype=np.int64)
        self.history = {}
        for index, event in enumerate(self.writes, start=1):
            self.history.setdefault(event.beam, []).append(index)

    def __len__(self):
        return len(self.writes) + 1

    def key(self, beams, state):
        """Index of the transfer in force for each beam, 0 for unloaded."""
        versions = []
        for beam in beams:
            done = [index for index in self.history.get(beam, []) if index <= state]
            versions.append(done[-1] if done else 0)
        return tuple(versions)

    def weights(self, cfg, key):
        rows = np.zeros((len(key), cfg.antennas, 2), dtype=np.int64)
        for layer, index in enumerate(key):
            if index:
                rows[layer] = self.writes[index - 1].row
        return rows, sum(1 for index in key if not index)

    def forced(self, ready_cycle):
        """Writes whose last beat came before the PRB's last sample beat."""
        return events_forced(self.cycles, ready_cycle)

    def possible(self, first_valid, layers):
        return events_possible(self.cycles, first_valid, layers)


def beat_tuples(beats):
    return [(beat.tdata, beat.tuser, beat.tlast) for beat in beats]


def check_rewrites(env, model, log):
    """Every PRB against the table states its timing allows. The lowest is
    the state with every write whose last beat came before the PRB's last
    sample beat, and no lower than that of the PRB before it. The output
    must equal the result of exactly one allowed state over both passes."""
    cfg = env.cfg
    table = TableStates(model.port.writes)
    jobs = model.jobs
    outputs = model.log.outputs
    errors = []
    if len(outputs) != PRB_RES * len(jobs):
        errors.append(f"{len(outputs)} output beats, the model expects {PRB_RES * len(jobs)}")

    previous = 0
    windows = Counter()
    newer = 0
    changed = 0
    unloaded = 0
    saturated = 0
    spans = []
    near = 0
    tight = 0
    for number, job in enumerate(jobs):
        observed = beat_tuples(outputs[PRB_RES * number:PRB_RES * (number + 1)])
        if len(observed) < PRB_RES:
            break
        first_valid = outputs[PRB_RES * number].valid_cycle
        what = (f"PRB {number} (section {job.section_id:#06x} PRB {job.prb}, L {job.layers}, "
                f"last sample beat {job.ready_cycle}, first output {first_valid})")
        spans.append(first_valid - job.ready_cycle)
        near += int(np.any(np.abs(table.cycles - job.ready_cycle) <= 6))
        low = max(previous, table.forced(job.ready_cycle))
        if low and job.ready_cycle - table.cycles[low - 1] <= 3:
            tight += 1
        high = table.possible(first_valid, job.layers)
        if high < low:
            errors.append(f"{what}: output too early for table state {low}, which holds the "
                          f"write of cycle {table.cycles[low - 1]}")
            high = low

        expected = {}
        for state in range(low, high + 1):
            key = table.key(job.beams, state)
            if key not in expected:
                weights, _ = table.weights(cfg, key)
                expected[key] = (state, expected_beats(cfg, job, weights))
        candidates = list(expected.items())
        windows[len(candidates)] += 1

        # each pass must tell every allowed table apart
        for index, (_, (state_a, beats_a)) in enumerate(candidates):
            for _, (state_b, beats_b) in candidates[index + 1:]:
                for half in range(2):
                    part = slice(HALF_RES * half, HALF_RES * (half + 1))
                    if beats_a[part] == beats_b[part]:
                        errors.append(f"{what}: states {state_a} and {state_b} give the "
                                      f"same pass {half}, so the PRB cannot show a mix")

        matches = [(key, state) for key, (state, beats) in candidates if beats == observed]
        if len(matches) != 1:
            errors.append(describe_mismatch(cfg, table, job, observed, what, low, high))
            if len(errors) > 30:
                break
            previous = low
            continue
        key, state = matches[0]
        if len(candidates) > 1 and state > low:
            newer += 1
        if number and state > previous:
            changed += 1
        unloaded += table.weights(cfg, key)[1]
        saturated += sum(unpack_out_user(user)["saturated"] for _, user, _ in observed)
        previous = state

    log.info(f"{len(jobs)} PRBs, {len(table.writes)} writes, allowed tables per PRB "
             f"{dict(sorted(windows.items()))}, newer table taken where more than one "
             f"allowed {newer}, PRBs reading a newer table than the PRB before {changed}, "
             f"PRBs with a write within 6 cycles of their last sample beat {near}, PRBs "
             f"bound to a write 1 to 3 cycles before their last sample beat {tight}, cycles "
             f"from the last sample beat to the first output {min(spans, default=0)} to "
             f"{max(spans, default=0)}")
    return errors, {"unloaded": unloaded, "saturated": saturated, "changed": changed,
                    "windows": windows}


def describe_mismatch(cfg, table, job, observed, what, low, high):
    """Failing case of a PRB: which state, if any, each pass of it matches."""
    passes = []
    for half in range(2):
        part = slice(HALF_RES * half, HALF_RES * (half + 1))
        found = []
        for state in range(len(table)):
            weights, _ = table.weights(cfg, table.key(job.beams, state))
            if expected_beats(cfg, job, weights)[part] == observed[part]:
                found.append(state)
        passes.append(found)
    window = [int(cycle) for cycle in table.cycles[max(low - 2, 0):high + 2]]
    text = (f"{what}: allowed states {low} to {high}, writes around them at cycles {window}; "
            f"pass 0 matches states {passes[0] or 'none'}, pass 1 matches states "
            f"{passes[1] or 'none'}")
    if passes[0] and passes[1] and not set(passes[0]) & set(passes[1]):
        text += " (old and new weights mixed within the PRB)"
    return text


# =============================================================================
# Rewrite runs
# =============================================================================

def rewrite_sections(env, layers, beams, prbs):
    """Sections of 1 to 12 PRBs, every one on all the beams given."""
    rng = env.rng
    sections = []
    total = 0
    while total < prbs:
        count = min(int(rng.integers(1, 13)), prbs - total)
        order = [int(beam) for beam in rng.permutation(beams)][:layers]
        shift = int(rng.integers(4, 11)) if layers > 1 else int(rng.integers(0, 6))
        start = int(rng.integers(0, 273 - count + 1))
        sections.append(env.section(layers, count, beams=order, start_prb=start,
                                    shift=shift))
        total += count
    return sections


class RewritePacer:
    """Queues one transfer to a beam in use for every PRB whose samples have
    been taken, and one more. Half the last beats are aimed at a random
    cycle within six of the next PRB's last sample beat, where the old and
    new tables race, and the rest fall at a random phase.

    A transfer is queued only once s_axis_bfw_tready, high after the last
    beat, shows the staged beam written. One queued earlier waits on the staged beam, and every last
    beat is then taken a fixed number of cycles after a PRB boundary."""

    def __init__(self, env, beams, layers, total, aim=6):
        self.env = env
        self.total = total
        self.beams = beams
        self.beats_per_prb = 2 * layers
        self.period = max(2 * layers, PRB_RES) + 1
        self.aim = aim
        self.queued = 0
        self.taken = 0
        self.last_ready = env.cycle
        self.interval = self.period
        self.done = False
        self.samples_start = len(env.iq.accepted)
        cocotb.start_soon(env.wait_for(self._step, 1 << 40, None))

    def _step(self):
        env = self.env
        taken = (len(env.iq.accepted) - self.samples_start) // self.beats_per_prb
        if taken != self.taken:
            if self.taken:
                self.interval = env.cycle - self.last_ready
            self.taken = taken
            self.last_ready = env.cycle
        if self.queued >= self.total:
            self.done = True
            return True
        last = env.bfw.accepted[-1].cycle if env.bfw.accepted else -1
        staged = last >= env.cycle or not env.traces["bfw_ready"][env.cycle]
        if not env.bfw.empty or staged or self.queued > taken:
            return False
        rng = env.rng
        beats = env.cfg.weight_beats
        if rng.random() < 0.5:
            target = (self.last_ready + self.interval
                      + int(rng.integers(-self.aim, self.aim + 1)))
            gap = max(0, target - env.cycle - beats)
        else:
            gap = int(rng.integers(0, max(self.period - beats, 0) + 1))
        env.write_beam(int(rng.choice(self.beams)), gap=gap)
        self.queued += 1
        return False


async def rewrite_run(dut, layers, backpressure, seed):
    env = BfwEnv(dut, seed=seed, max_cycles=REWRITE_CYCLES, backpressure=backpressure)
    await env.start()
    beams = list(range(40, 40 + layers))

    # the last beam of the set starts unloaded
    await load_rows(env, {beam: env.random_row() for beam in beams[:-1]})
    before = len(env.bfw.accepted)

    pacer = RewritePacer(env, beams, layers, REWRITE_PRBS + 1)
    for section in rewrite_sections(env, layers, beams, REWRITE_PRBS):
        env.send(section)
    await env.wait_for(lambda: pacer.done, REWRITE_CYCLES, "last paced transfer")
    await env.drain(limit=REWRITE_CYCLES)

    model = env.model()
    errors = list(env.violations)
    if len(model.jobs) != REWRITE_PRBS:
        errors.append(f"the model has {len(model.jobs)} PRBs, {REWRITE_PRBS} were sent")
    found, seen = check_rewrites(env, model, dut._log)
    errors += found
    transfers = (len(env.bfw.accepted) - before) // env.cfg.weight_beats
    if transfers < REWRITE_PRBS:
        errors.append(f"only {transfers} transfers for {REWRITE_PRBS} PRBs")

    read = await env.read_counters()
    want = {"sections": sum(beat.tlast for beat in model.log.outputs),
            "prbs": len(model.jobs), "beats": PRB_RES * len(model.jobs),
            "saturated": seen["saturated"], "unloaded": seen["unloaded"],
            "weights_written": len(model.port.writes), "weights_discarded": 0}
    want.update({name: 0 for name in ZERO_COUNTERS})
    for name, value in want.items():
        if read[name] != value:
            errors.append(f"counter {name} reads {read[name]}, expected {value}")
    dut._log.info(f"counters: {read}; ended in cycle {env.cycle}")
    raise_errors(errors)
    await env.finish(log=dut._log)


@cocotb.test(**watchdog(REWRITE_CYCLES))
async def test_rewrite_every_prb_l16(dut):
    """L = 16, a beam in use rewritten once a PRB for 320 PRBs, output
    ready: each PRB reads one allowed table, whole."""
    await rewrite_run(dut, 16, 0.0, seed=61)


@cocotb.test(**watchdog(REWRITE_CYCLES))
async def test_rewrite_every_prb_l16_backpressure(dut):
    """As above with 50% random output backpressure."""
    await rewrite_run(dut, 16, 0.5, seed=62)


@cocotb.test(**watchdog(REWRITE_CYCLES))
async def test_rewrite_every_prb_l1(dut):
    """L = 1, the one beam in use rewritten once a PRB for 320 PRBs,
    output ready."""
    await rewrite_run(dut, 1, 0.0, seed=63)


@cocotb.test(**watchdog(REWRITE_CYCLES))
async def test_rewrite_every_prb_l1_backpressure(dut):
    """As above with 50% random output backpressure."""
    await rewrite_run(dut, 1, 0.5, seed=64)


# =============================================================================
# CLEAR_BEAMS against the last beat of a transfer
# =============================================================================

SWEEP_CYCLES = 16_000
TARGET_BEAM  = 9
OTHER_BEAM   = 12
HELD_LAYERS  = 4
HELD_PRBS    = 4


def ready_high(env, first, last):
    """Cycles of [first, last] in which s_axis_bfw_tready was high."""
    trace = env.traces["bfw_ready"]
    return [cycle for cycle in range(first, last + 1) if trace[cycle]]


async def probe(env, beam, rows):
    section = env.section(1, 1, beams=[beam], shift=int(env.rng.integers(6, 16)))
    env.send(section)
    await env.drain(quiet=24)
    return section, check_section(env, section, rows, what=f"probe of beam {beam}")


def held_split(env, section, row, access):
    """PRBs of the held section: a prefix on the loaded row and the rest on
    the cleared table. A PRB whose first output beat was valid by the access
    phase had started, and one whose last sample beat came after it starts
    after the clear."""
    errors = []
    got = beat_tuples(section_outputs(env, section.desc.section_id))
    loaded = expected_section(env.cfg, section.desc, section.samples, {OTHER_BEAM: row})
    cleared = expected_section(env.cfg, section.desc, section.samples, {})
    if len(got) != len(loaded):
        return [f"held section: {len(got)} output beats, expected {len(loaded)}"], 0, []
    jobs = [job for job in env.model().jobs if job.section_id == section.desc.section_id]
    outputs = section_outputs(env, section.desc.section_id)
    states = []
    for number in range(HELD_PRBS):
        part = slice(PRB_RES * number, PRB_RES * (number + 1))
        if got[part] == loaded[part]:
            states.append("loaded")
        elif got[part] == cleared[part]:
            states.append("cleared")
        else:
            states.append("neither")
        if states[-1] == "neither":
            errors.append(f"held section PRB {number}: matches neither the loaded nor the "
                          "cleared table")
        first_valid = outputs[PRB_RES * number].valid_cycle
        if first_valid <= access and states[-1] != "loaded":
            errors.append(f"held section PRB {number}: output valid in cycle {first_valid}, "
                          f"by the access phase {access}, but not on the loaded table")
        if jobs[number].ready_cycle > access and states[-1] != "cleared":
            errors.append(f"held section PRB {number}: last sample beat in cycle "
                          f"{jobs[number].ready_cycle}, after the access phase {access}, but "
                          "not on the cleared table")
    if "loaded" in states[states.index("cleared") if "cleared" in states else HELD_PRBS:]:
        errors.append(f"held section: loaded table after the cleared one ({states})")
    return errors, states.count("cleared"), states


async def clear_placement(env, context, offset, log):
    what = f"{context}, last beat planned {offset:+d}"
    outcome = CLEAR_OUTCOMES[context][offset]
    errors = []

    # clean reset, an access in the first cycle after it
    await env.reset()
    release = env.cycle
    discard_bit = 1 << bfw_model.STATUS_BITS["weights_discarded"]
    first = await env.write(bfw_model.IRQ_ENABLE, discard_bit)
    if first.cycle != release + 2:
        errors.append(f"{what}: first access phase in cycle {first.cycle}, release in "
                      f"{release}")

    rows = await load_rows(env, {TARGET_BEAM: env.random_row(),
                                 OTHER_BEAM: env.random_row()})
    held = None
    if context == "held":
        env.out.hold = True
        held = env.section(HELD_LAYERS, HELD_PRBS, beams=[OTHER_BEAM] * HELD_LAYERS, shift=9)
        env.send(held)
        await env.cycles(120)
        if read_bit(env.dut.m_axis_out_tvalid) != 1 or env.iq.empty:
            errors.append(f"{what}: the held section did not stop inside a PRB")

    # the transfer's last beat lands offset cycles from the access phase
    row = env.random_row()
    items, _ = env.weight_items(TARGET_BEAM, row)
    env.send_weight_beats(items)
    await env.cycles(6 - offset)
    access = (await env.clear_beams()).cycle

    if context == "held":
        await env.cycles(30)
        early = ready_high(env, access + 1, env.cycle)
        if early:
            errors.append(f"{what}: s_axis_bfw_tready high in cycles {early[:4]} after the "
                          f"access phase {access}, before the held PRB ended")
        released = env.cycle
        env.out.hold = False
    else:
        await env.cycles(2)
        released = access
    early = ready_high(env, access + 1, access + 1)
    if early:
        errors.append(f"{what}: s_axis_bfw_tready high in the cycle after the access phase "
                      f"{access}")
    await env.wait_for(lambda: env.bfw.empty, 2_000, "end of the transfer")
    await env.drain(quiet=24)

    accepted = {id(a.item): a.cycle for a in env.bfw.accepted if a.epoch == env.epoch}
    cycles = [accepted.get(id(item)) for item in items]
    if None in cycles:
        errors.append(f"{what}: transfer not taken")
        raise_errors(errors)
    presented = cycles[-2] + 1
    last = cycles[-1]
    if offset <= 0 and (presented != access + offset or last != presented):
        errors.append(f"{what}: last beat presented in cycle {presented} and taken in "
                      f"{last}, planned for {access + offset}")
    if offset >= 1 and last <= max(access + 1, released):
        errors.append(f"{what}: last beat taken in cycle {last}, before the clear applied "
                      f"(access phase {access}, hold ended {released})")

    # table seen by the next PRBs
    split_cleared, split = 0, []
    if held is not None:
        found, split_cleared, split = held_split(env, held, rows[OTHER_BEAM], access)
        errors += [f"{what}: {text}" for text in found]
    target_rows = {TARGET_BEAM: row} if outcome == WRITTEN_AFTER else {}
    _, found = await probe(env, TARGET_BEAM, target_rows)
    errors += [f"{what}: {text}" for text in found]
    _, found = await probe(env, OTHER_BEAM, {})
    errors += [f"{what}: {text}" for text in found]

    # counters, sticky bits and the interrupt of the first access
    read = await env.read_counters()
    outputs = [beat for beat in env.out.beats if beat.epoch == env.epoch]
    prbs = 2 + (HELD_PRBS if held is not None else 0)
    want = {"sections": 2 + (held is not None), "prbs": prbs, "beats": PRB_RES * prbs,
            "saturated": sum(unpack_out_user(beat.tuser)["saturated"] for beat in outputs),
            "unloaded": HELD_LAYERS * split_cleared + 1 + (outcome != WRITTEN_AFTER),
            "weights_written": 2 + (outcome != DISCARDED),
            "weights_discarded": int(outcome == DISCARDED)}
    want.update({name: 0 for name in ZERO_COUNTERS})
    for name, value in want.items():
        if read[name] != value:
            errors.append(f"{what} ({outcome}): counter {name} reads {read[name]}, "
                          f"expected {value}")
    sticky = sticky_set(await read_status(env))
    want_sticky = {"unloaded"} | ({"weights_discarded"} if outcome == DISCARDED else set())
    if want["saturated"]:
        want_sticky.add("saturated")
    if sticky != want_sticky:
        errors.append(f"{what}: sticky bits {sorted(sticky)}, expected {sorted(want_sticky)}")
    enables = await env.read_data(bfw_model.IRQ_ENABLE)
    if enables != discard_bit:
        errors.append(f"{what}: IRQ_ENABLE reads {enables:#x}, written {discard_bit:#x}")
    if read_bit(env.dut.irq) != int(outcome == DISCARDED):
        errors.append(f"{what}: irq {read_bit(env.dut.irq)} with the discard interrupt "
                      "enabled")

    log.info(f"{what}: access phase {access}, last beat presented {presented - access:+d} "
             f"and taken {last - access:+d}, expected {outcome}, written "
             f"{read['weights_written'] - 2} discarded {read['weights_discarded']}"
             + (f", held PRBs {split}" if split else ""))
    return errors


async def clear_sweep(dut, context, seed):
    env = BfwEnv(dut, seed=seed, max_cycles=SWEEP_CYCLES)
    await env.start()
    await env.cycles(8)
    errors = []
    for offset in range(-3, 4):
        errors += await clear_placement(env, context, offset, dut._log)
    raise_errors(errors)
    await env.finish(log=dut._log)


@cocotb.test(**watchdog(SWEEP_CYCLES))
async def test_clear_sweep_idle(dut):
    """A transfer's last beat from three cycles before to three after a
    CLEAR_BEAMS access phase, the sequencer idle, each after a clean reset:
    written then cleared, discarded, or held and written after the clear."""
    await clear_sweep(dut, "idle", seed=65)


@cocotb.test(**watchdog(SWEEP_CYCLES))
async def test_clear_sweep_held(dut):
    """The same placements with the sequencer held inside a PRB by the
    output: a staged beam is discarded, a later one waits for the clear."""
    await clear_sweep(dut, "held", seed=66)
