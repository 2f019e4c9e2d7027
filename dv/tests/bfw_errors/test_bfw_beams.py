# =============================================================================
# test_bfw_beams.py : weight transfer errors, clears and writes in use
# =============================================================================

import cocotb

from tb.bfw_checks import (check_counts, check_section, check_sticky, expected_section,
                           load_rows, raise_errors, random_rows, read_status,
                           section_outputs)
from tb.bfw_env import BfwEnv, watchdog

CYCLES = 14_000


async def start(dut, seed, backpressure=0.0, cycles=CYCLES):
    env = BfwEnv(dut, seed=seed, max_cycles=cycles, backpressure=backpressure)
    await env.start()
    return env


async def settle_weights(env, limit=3_000):
    """Waits until every weight beat is taken and any write is past."""
    await env.wait_for(lambda: env.bfw.empty, limit, "end of weight transfers")
    await env.cycles(16)


async def probe(env, beam, rows, errors, what, layers=1):
    """Sends a one-PRB section on the beam and checks it against rows
    ({beam: row}, or {} for an unloaded beam) once it has left."""
    section = env.section(layers, 1, beams=[beam] * layers,
                          shift=int(env.rng.integers(6, 16)))
    env.send(section)
    await env.drain(quiet=24)
    errors += check_section(env, section, rows, what=what)
    return section


async def counter_delta(env, before):
    after = await env.read_counters()
    return after, {name: after[name] - before[name] for name in after}


def bfw_ready_seen(env, first, last):
    """Whether s_axis_bfw_tready was high in any cycle of [first, last]."""
    if last < first:
        return False
    return bool(env.traces["bfw_ready"][first:last + 1].any())


async def hold_sequencer(env, beam):
    """Holds the output so that the sequencer stops inside a PRB waiting
    for a result slot, and no PRB boundary comes until the hold ends."""
    env.out.hold = True
    section = env.section(4, 4, beams=[beam] * 4, shift=9)
    env.send(section)
    await env.cycles(120)
    assert int(env.dut.m_axis_out_tvalid.value) == 1, "output not waiting under the hold"
    assert not env.iq.empty, "held section taken whole"
    return section


# =============================================================================
# Transfer framing
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_transfer_errors(dut):
    """Every discarded transfer of Section 6.1, each followed by a good
    transfer of the same beam; the table holds the last good row."""
    env = await start(dut, seed=41, backpressure=0.2)
    beam = 3
    errors = []
    current = await load_rows(env, {beam: env.random_row()})
    await probe(env, beam, current, errors, "first load")

    def bad_user(items):
        items[4].tuser = beam + 1
        return items

    def bad_user_last(items):
        items[-1].tuser = beam ^ 0x80
        return items

    def early_last(items):
        items = items[:3]
        items[-1].tlast = 1
        return items

    def early_last_user(items):
        items = items[:5]
        items[2].tuser = beam + 7
        items[-1].tlast = 1
        return items

    def missing_last(items):
        items[-1].tlast = 0
        extra, _ = env.weight_items(beam)
        extra = extra[:3]
        extra[-1].tlast = 1
        return items + extra

    def missing_last_swallow(items):
        # the next good transfer is discarded with it, up to its TLAST
        items[-1].tlast = 0
        following, _ = env.weight_items(beam)
        return items + following

    cases = [("TUSER change", bad_user), ("TUSER change on the last beat", bad_user_last),
             ("early TLAST", early_last), ("early TLAST with a TUSER change", early_last_user),
             ("missing TLAST", missing_last),
             ("missing TLAST into a good transfer", missing_last_swallow)]
    before = await env.read_counters()
    for name, edit in cases:
        items, _ = env.weight_items(beam)
        env.send_weight_beats(edit(items))
        await settle_weights(env)
        await probe(env, beam, current, errors, f"after {name}")
        current = {beam: env.write_beam(beam)}
        await settle_weights(env)
        await probe(env, beam, current, errors, f"good transfer after {name}")

    # the beam next to the one in the TUSER change was not written either
    await probe(env, beam + 1, {}, errors, "neighbour of the TUSER change")

    _, delta = await counter_delta(env, before)
    errors += check_counts(delta, {"weights_discarded": len(cases),
                                   "weights_written": len(cases), "unloaded": 1},
                           names=("weights_discarded", "weights_written", "unloaded"))
    errors += check_sticky(await read_status(env), {"weights_discarded", "unloaded"})
    raise_errors(errors)
    await env.finish(log=dut._log)


# =============================================================================
# Clears
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_clear_staged_beam(dut):
    """BFW-3: a beam staged while a PRB runs, and CLEAR_BEAMS written before
    its boundary: the beam is discarded and counted, and unloaded after."""
    env = await start(dut, seed=42)
    errors = []
    staged_beam, running_beam = 5, 6
    rows = await load_rows(env, {staged_beam: env.random_row(),
                                 running_beam: env.random_row()})
    before = await env.read_counters()

    held = await hold_sequencer(env, running_beam)
    env.write_beam(staged_beam)
    await env.wait_for(lambda: env.bfw.empty, 200, "staged transfer")
    last = env.bfw.accepted[-1].cycle
    await env.cycles(10)
    access = (await env.clear_beams()).cycle
    assert not bfw_ready_seen(env, last + 1, access), "staged beam written under the hold"

    # a second clear before the first has applied changes nothing
    await env.cycles(5)
    await env.clear_beams()
    await env.cycles(30)
    if bfw_ready_seen(env, access + 1, env.cycle):
        errors.append("s_axis_bfw_tready high before the clear applied")
    env.out.hold = False
    await env.drain()

    # PRBs 0 and 1 had started under the hold; the rest use zero weights
    started = 2
    expected = {running_beam: rows[running_beam]}
    errors += check_prbs(env, held, [expected] * started + [{}] * (4 - started))

    await probe(env, staged_beam, {}, errors, "staged beam after the clear")
    await probe(env, running_beam, {}, errors, "loaded beam after the clear")
    _, delta = await counter_delta(env, before)
    errors += check_counts(delta, {"weights_discarded": 1, "weights_written": 0,
                                   "unloaded": 4 * (4 - started) + 2},
                           names=("weights_discarded", "weights_written", "unloaded"))

    # written again after the clear
    row = env.write_beam(staged_beam)
    await settle_weights(env)
    await probe(env, staged_beam, {staged_beam: row}, errors, "beam written after the clear")
    raise_errors(errors)
    await env.finish(log=dut._log)


def check_prbs(env, section, rows_per_prb):
    """Errors of a section whose PRBs use different rows."""
    errors = []
    got = section_outputs(env, section.desc.section_id)
    if len(got) != 12 * len(rows_per_prb):
        return [f"held section: {len(got)} output beats, expected {12 * len(rows_per_prb)}"]
    for index, rows in enumerate(rows_per_prb):
        expected = expected_section(env.cfg, section.desc, section.samples, rows)
        for beat, want in zip(got[12 * index:12 * index + 12],
                              expected[12 * index:12 * index + 12]):
            if (beat.tdata, beat.tuser, beat.tlast) != want:
                state = "loaded" if rows else "cleared"
                errors.append(f"held section PRB {index}: does not match the {state} table")
                break
    return errors


@cocotb.test(**watchdog(2 * CYCLES))
async def test_clear_edges(dut):
    """Transfers whose last beat comes from three cycles before to three
    cycles after a CLEAR_BEAMS access phase, with the sequencer idle and
    with it held inside a PRB (outcomes of Section 6.3). A last beat due
    after the access phase waits for the clear to apply."""
    env = await start(dut, seed=43, cycles=2 * CYCLES)
    errors = []
    beam, running_beam = 9, 12
    seen = {"idle": set(), "held": set()}
    for context in ("idle", "held"):
        for offset in (-3, -2, -1, 0, 1, 2, 3):
            await load_rows(env, {beam: env.random_row(), running_beam: env.random_row()})
            before = await env.read_counters()
            if context == "held":
                await hold_sequencer(env, running_beam)

            row = env.write_beam(beam)
            item = env.bfw.queue[-1]
            await env.cycles(6 - offset)
            access = (await env.clear_beams()).cycle
            if context == "held":
                await env.cycles(20)
                if bfw_ready_seen(env, access + 1, env.cycle):
                    errors.append(f"{context} {offset}: s_axis_bfw_tready high before "
                                  "the clear applied")
                env.out.hold = False
            await settle_weights(env)
            await env.drain(quiet=24)
            last = [a.cycle for a in env.bfw.accepted if a.item is item][0]
            actual = last - access
            seen[context].add(actual)
            what = f"{context}, last beat {actual:+d} cycles from the access phase"
            if offset <= 0 and actual != offset:
                errors.append(f"{what}: planned {offset:+d}, the port stalled the transfer")
            if offset >= 1 and actual <= 1:
                errors.append(f"{what}: last beat taken before the clear applied")

            if actual >= 1:
                await probe(env, beam, {beam: row}, errors, what)
                want = {"weights_written": 1, "weights_discarded": 0}
            else:
                await probe(env, beam, {}, errors, what)
                if context == "held":
                    want = {"weights_written": 0, "weights_discarded": 1}
                elif bfw_ready_seen(env, last + 1, access):
                    want = {"weights_written": 1, "weights_discarded": 0}
                else:
                    want = None
            _, delta = await counter_delta(env, before)
            if want is None:
                pair = (delta["weights_written"], delta["weights_discarded"])
                if pair not in ((1, 0), (0, 1)):
                    errors.append(f"{what}: written {pair[0]} and discarded {pair[1]}")
            else:
                errors += [f"{what}: {text}" for text in
                           check_counts(delta, want, names=tuple(want))]
    dut._log.info(f"last beats from the access phase: "
                  f"{ {context: sorted(offsets) for context, offsets in seen.items()} }")
    raise_errors(errors)
    await env.finish(log=dut._log)


# =============================================================================
# Writes in use
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_two_transfers(dut):
    """Two transfers to one beam, back to back and around another beam:
    the later one holds."""
    env = await start(dut, seed=44)
    errors = []
    env.write_beam(20)
    second = env.write_beam(20)
    await settle_weights(env)
    await probe(env, 20, {20: second}, errors, "two back-to-back transfers")

    env.write_beam(21)
    other = env.write_beam(22)
    third = env.write_beam(21)
    await settle_weights(env)
    await probe(env, 21, {21: third}, errors, "transfers around another beam")
    await probe(env, 22, {22: other}, errors, "the other beam")
    raise_errors(errors)
    await env.finish(log=dut._log)


@cocotb.test(**watchdog(CYCLES))
async def test_writes_in_use(dut):
    """Beams rewritten while sections use them, under output backpressure:
    every PRB equals the model under one table state, old or new for each
    layer."""
    env = await start(dut, seed=45, backpressure=0.3)
    beams = (30, 31, 32, 33)
    await load_rows(env, random_rows(env, beams))
    rng = env.rng
    for _ in range(14):
        layers = int(rng.integers(1, 17))
        section = env.section(layers, int(rng.integers(1, 4)),
                              beams=[int(b) for b in rng.choice(beams, size=layers)],
                              shift=int(rng.integers(0, 16)))
        env.send(section, beat_gaps=0.1)
        for _ in range(int(rng.integers(1, 3))):
            env.write_beam(int(rng.choice(beams)), gap=int(rng.integers(0, 40)))
    await env.drain()
    models = await env.finish(log=dut._log)
    model = models[-1]
    states = {match.state for match in model.result.matches}
    dut._log.info(f"{len(model.result.matches)} PRBs over {len(states)} table states, "
                  f"{len(model.table.events)} writes")
    assert len(states) >= 6, f"writes met only {len(states)} table states"


@cocotb.test(**watchdog(CYCLES))
async def test_unloaded_count(dut):
    """BFW-5: one PRB of one layer on an unloaded beam counts 1, and each
    unloaded layer of a PRB counts once."""
    env = await start(dut, seed=46)
    errors = []
    await probe(env, 77, {}, errors, "one layer, unloaded")
    read = await env.read_counters()
    errors += check_counts(read, {"unloaded": 1}, names=("unloaded",))

    rows = await load_rows(env, {78: env.random_row()})
    section = env.section(3, 2, beams=[77, 78, 77], shift=8)
    env.send(section)
    await env.drain(quiet=24)
    errors += check_section(env, section, rows)
    read = await env.read_counters()
    errors += check_counts(read, {"unloaded": 5}, names=("unloaded",))
    errors += check_sticky(await read_status(env), {"unloaded"})
    raise_errors(errors)
    await env.finish(log=dut._log)
