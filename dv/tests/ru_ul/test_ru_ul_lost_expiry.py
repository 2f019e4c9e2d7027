# =============================================================================
# test_ru_ul_lost_expiry.py : lost marked beat against the second expiry
# =============================================================================

import cocotb

from model.ru_ul_model import pack_components, src_user
from tb import ru_regs
from tb.ru_ul_env import RuEnv, SrcBeat, figure, watchdog

PRELOAD_CYCLES  = 300
QUIET_CYCLES    = 256
OFFSETS         = range(-3, 5)
LATER_PRBS      = 64

OUTCOMES = {(1, 0): "lost", (1, 1): "lost and late", (0, 1): "late"}


def second_expiry(env, window):
    return max(window, 1) + 4 * env.cfg.prb_limit + 2


def outcome_at(offset):
    """Counts (lost, late) of the source when the marked beat reaches its
    head offset cycles after the second expiry."""
    if offset < 0:
        return (1, 0)
    if offset == 0:
        return (1, 1)
    return (0, 1)


def junk_beats(env, count):
    return [SrcBeat(pack_components(row), src_user(0), 0) for row in env.random_rows(count)]


# =============================================================================
# One run
# =============================================================================

async def lost_beat_run(env, window, junk, distance, errors):
    """Section P of source 0 (one PRB), then section S of sources 0 and 1
    (four PRBs), then section L of both with the ID of S plus distance.
    Source 0 is on time. Source 1 sends junk unmarked beats and then its
    section L, whose marked beat is lost for S. Both ports are filled
    before the descriptors are sent, and each master offers a beat in every
    cycle, so every pop at a port is seen as an acceptance one fixed delay
    later. S becomes active in the cycle after the last beat of P is issued,
    and source 1 then discards junk without a gap, so its head is never
    empty and only the second expiry can make it absent.

    Returns the offset of the marked beat's arrival at the head from the
    second expiry, taken from the ports on the assumption that the count
    reaches 1 in the cycle S becomes active, and the counts (lost, late)
    read from source 1."""
    name = f"window{window}_junk{junk}"
    if window != env.ctrl["window"]:
        await env.set_window(window)
    depth = env.cfg.src_fifo_depth
    before = env.section(1, 0x1)
    held = env.section(4, 0x3)
    later = env.section(LATER_PRBS, 0x3, section_id=(held.desc.section_id + distance) & 0xFFFF)
    env.send_beats(0, before.beats[0] + held.beats[0] + later.beats[0])
    env.send_beats(1, junk_beats(env, junk) + later.beats[1])
    await env.cycles(PRELOAD_CYCLES)
    for section in (before, held, later):
        env.send_desc(section.desc)
    await env.drain(quiet=QUIET_CYCLES)

    # Both ports full before the first descriptor
    start = env.desc.accepted[-3].cycle
    for source in (0, 1):
        filled = [a for a in env.accepted(source) if a.cycle < start]
        if len(filled) != depth:
            errors.append(f"{name}: source {source} took {len(filled)} beats before the "
                          f"descriptors, expected its depth {depth}")
            return None, None

    # Pop cycles, as acceptance cycles of the refill
    last_before = env.accepted(0)[depth + 1].cycle
    pops = [a.cycle for a in env.accepted(1)[depth:depth + junk]]
    second = second_expiry(env, window)
    gaps = [later_pop - pop for pop, later_pop in zip(pops, pops[1:])
            if later_pop - last_before < second - 1]
    if any(gap != 1 for gap in gaps):
        errors.append(f"{name}: source 1 discards junk with gaps {sorted(set(gaps))} before "
                      "the second expiry, so its head may be empty and the run cannot place "
                      "the marked beat")
        return None, None
    figure(env.dut._log, f"{name}_first_discard_after_last_issue_cycles",
           pops[0] - last_before)
    offset = pops[-1] - last_before - second + 1

    lost = await env.read_data(ru_regs.source_addr(1, "lost"))
    late = await env.read_data(ru_regs.source_addr(1, "late"))
    try:
        result = await env.finish(log=env.dut._log)
    except AssertionError as error:
        errors.append(f"{name}: {error}")
        result = None
    if result is not None:
        absent = [section.absent for section in result.sections]
        if absent[0] != {} or absent[2] != {} or 1 not in absent[1] or 0 in absent[1]:
            errors.append(f"{name}: model absence {absent}, the run meant source 1 absent "
                          "in S only")
        if result.counters["unmarked[1]"] != (junk, junk):
            errors.append(f"{name}: model counts {result.counters['unmarked[1]']} unmarked, "
                          f"expected {junk}")
    figure(env.dut._log, f"{name}_offset_and_counts", (offset, lost, late))
    return offset, (lost, late)


async def sweep(dut, seed, window, distance):
    """Places the lost marked beat at the head of source 1 from four cycles
    before to four after the second expiry, one run a cycle with a reset
    between runs.

    Whether the count already reaches 1 in the cycle a section becomes
    active is left free, so the second expiry is either in the cycle taken
    from the ports or one later. Each run must give an outcome of one of
    these two places, and one of them must hold for every run, because the
    design's count does not change from run to run."""
    env = RuEnv(dut, seed=seed, max_cycles=30_000)
    await env.start()
    second = second_expiry(env, window)
    errors = []
    runs = []
    for number, target in enumerate(OFFSETS):
        if number:
            await env.reset()
        offset, counts = await lost_beat_run(env, window, second - 1 + target, distance,
                                             errors)
        if offset is None:
            continue
        runs.append((offset, counts))
        allowed = {outcome_at(offset), outcome_at(offset - 1)}
        if counts not in allowed:
            shown = " or ".join(OUTCOMES[pair] for pair in sorted(allowed))
            errors.append(f"window {window}: marked beat at the head {offset} cycles after "
                          f"the second expiry taken from the ports, expected {shown} "
                          f"{sorted(allowed)}, got (lost, late) {counts}")

    placements = [shift for shift in (0, 1)
                  if all(counts == outcome_at(offset - shift) for offset, counts in runs)]
    figure(dut._log, f"window{window}_count_origin_fits", placements)
    covered = sorted({offset - shift for offset, _ in runs for shift in placements})
    if runs and not placements:
        table = ", ".join(f"{offset}: {counts}" for offset, counts in runs)
        errors.append(f"window {window}: no single place of the second expiry explains "
                      f"the runs (offset taken from the ports: (lost, late)) {table}")
    elif not all(offset in covered for offset in range(-3, 4)):
        errors.append(f"window {window}: the runs placed the marked beat at {covered}, "
                      "not every cycle from 3 before to 3 after the second expiry")
    assert not errors, "\n".join(errors)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test(**watchdog(30_000))
async def test_lost_beat_at_second_expiry_window_16(dut):
    """WINDOW 16, the marked beat's section ID 1 above the held section."""
    await sweep(dut, 71, 16, 1)


@cocotb.test(**watchdog(30_000))
async def test_lost_beat_at_second_expiry_window_512(dut):
    """WINDOW 512, the marked beat's section ID 32767 above the held
    section."""
    await sweep(dut, 72, 512, 32767)
