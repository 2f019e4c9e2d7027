# =============================================================================
# test_ru_cover_ul.py : uplink window edges, discards and registers in traffic
# =============================================================================

import cocotb

from model.ru_ul_model import (SAMPLE_MAX, SAMPLE_MIN, check_counters, compare_beats,
                               pack_components, src_user)
from tb import ru_regs
from tb.ru_ul_env import RuEnv, SrcBeat, watchdog

STATUS_UL_SATURATED = 1 << ru_regs.STATUS_BITS["ul_saturated"]

# Cycles from an output transfer within which its counter must have counted
# it, with nothing queued ahead and the output ready
COUNT_BOUND = 64


def absences(result):
    return [section.absent for section in result.sections]


# =============================================================================
# Window of zero
# =============================================================================

@cocotb.test(**watchdog(3_000))
async def test_window_zero(dut):
    """CTRL.WINDOW written to 0 acts as 1: a silent masked source is made
    absent at the first counting cycle and counted late, stays absent by
    persistence for the next section, and is paired again once its beats
    reach its head before the section after that becomes active."""
    env = RuEnv(dut, seed=61, max_cycles=3_000)
    await env.start()
    await env.set_window(0)

    first = env.section(2, 0x3)
    env.send(first, sources=(0,))
    await env.output_count(4, limit=200)
    second = env.section(1, 0x3)
    env.send(second, sources=(0,))
    await env.output_count(6, limit=200)

    third = env.section(2, 0x3)
    env.send(third, desc=False)
    await env.wait_for(lambda: env.src.empty, 200, "returning beats")
    await env.cycles(20)
    env.send_desc(third.desc)
    await env.drain()
    result = await env.finish(log=dut._log)
    got = absences(result)
    assert got == [{1: "late"}, {1: "late"}, {}], f"model absence {got}"
    assert result.counters["late[1]"] == (2, 2)


# =============================================================================
# Stale sections of one beat
# =============================================================================

@cocotb.test(**watchdog(3_000))
async def test_one_beat_stale(dut):
    """In each of two rounds every source first sends a stale section of one
    marked beat with TLAST, then the section of the active descriptor: the
    stale beat alone is discarded and counted, and the section pairs at
    once."""
    env = RuEnv(dut, seed=62, max_cycles=3_000, backpressure=0.2)
    await env.start()
    for round_number in range(2):
        section = env.section(3, 0xF)
        env.send_desc(section.desc)
        for source in range(4):
            stale_id = (section.desc.section_id - 1 - source) & 0xFFFF
            row = env.random_rows(1)[0]
            env.send_beats(source, [SrcBeat(pack_components(row), src_user(1, stale_id), 1)])
            env.send_beats(source, section.beats[source])
        await env.wait_for(lambda: env.src.empty, 500, "the sections")
    env.send(env.section(2, 0xF))
    await env.drain()
    result = await env.finish(log=dut._log)
    for source in range(4):
        assert result.counters[f"stale[{source}]"] == (2, 2), \
            f"source {source}: model counts {result.counters[f'stale[{source}]']} stale"
    assert not any(absences(result)), f"model absence {absences(result)}"


# =============================================================================
# Absent source in its own section
# =============================================================================

@cocotb.test(**watchdog(3_000))
async def test_absent_source_discards(dut):
    """With WINDOW 64, source 1 is made absent while source 0 has sent a
    quarter of an 8-PRB section. Source 1's section then arrives while the
    section is still active and is discarded at its head through TLAST,
    marked beat included; source 0 completes the section, and the next
    section pairs both sources."""
    env = RuEnv(dut, seed=63, max_cycles=3_000)
    await env.start()
    await env.set_window(64)

    section = env.section(8, 0x3)
    env.send_desc(section.desc)
    env.send_beats(0, section.beats[0][:4])
    env.send_beats(0, section.beats[0][4:], first_gap=300)
    env.send_beats(1, section.beats[1], first_gap=160)
    await env.output_count(4, limit=200)
    await env.wait_for(lambda: env.src.empty, 600, "the section")

    env.send(env.section(3, 0x3))
    await env.drain()
    result = await env.finish(log=dut._log)
    got = absences(result)
    assert got == [{1: "late"}, {}], f"model absence {got}"
    assert result.counters["late[1]"] == (1, 1)
    assert result.counters["stale[1]"] == (0, 0)
    assert result.counters["unmarked[1]"] == (0, 0)


# =============================================================================
# Expiry as the late beat reaches the head
# =============================================================================

async def check_epoch(env, errors, outcomes):
    """Checks the epoch against the model. Near the window boundary the
    specification leaves the outcome free, so the output must equal the
    output of one timing corner of the model and each counter must lie in
    the range over the corners."""
    read = await env.read_counters()
    result = env.model().run()
    observed = [beat.key() for beat in env.epoch_beats()]
    matches = [run for run in result.runs if not compare_beats(run.beats, observed)]
    if not matches:
        errors.append(f"epoch {env.epoch}: output matches no timing corner: "
                      + "; ".join(compare_beats(result.runs[0].beats, observed)[:3]))
    errors += [f"epoch {env.epoch}: {text}"
               for text in check_counters(env.cfg, result.counters, read)]
    outcomes.append(read["late[1]"])


@cocotb.test(**watchdog(8_000))
async def test_expiry_at_head_arrival(dut):
    """With WINDOW 40, source 1's section starts 30 to 50 cycles after
    source 0's, one arrival time a reset epoch. The sweep crosses the
    window boundary: early arrivals pair, late ones are absent and counted
    late, and arrivals at the expiry cycle may take either outcome."""
    env = RuEnv(dut, seed=64, max_cycles=8_000)
    await env.start()
    errors = []
    outcomes = []
    for gap in range(30, 51):
        if gap > 30:
            await env.reset()
        await env.set_window(40)
        section = env.section(2, 0x3)
        env.send_desc(section.desc)
        env.send_beats(0, section.beats[0])
        env.send_beats(1, section.beats[1], first_gap=gap)
        await env.drain(quiet=60)
        errors += [f"epoch {env.epoch}: {text}" for text in env.violations]
        env.violations.clear()
        await check_epoch(env, errors, outcomes)
    dut._log.info(f"late counts by arrival gap 30 to 50: {outcomes}")
    assert not errors, "\n".join(errors[:40])
    assert outcomes[0] == 0 and outcomes[-1] == 1, \
        f"the sweep did not cross the window boundary: {outcomes}"


# =============================================================================
# Registers in full-rate traffic
# =============================================================================

@cocotb.test(**watchdog(4_000))
async def test_registers_in_traffic(dut):
    """Four full-scale sources saturate every output beat at one beat a
    cycle. UL_BEATS is read in increment cycles: each read is at least the
    beats taken COUNT_BOUND cycles before it, at most the beats taken by
    it, and never below the read before. STATUS.UL_SATURATED is written 1
    to clear while its events go on: the bit stays set and irq follows."""
    env = RuEnv(dut, seed=65, max_cycles=4_000)
    await env.start()
    await env.write(ru_regs.IRQ_ENABLE, STATUS_UL_SATURATED)
    high = [SAMPLE_MAX] * 12
    low = [SAMPLE_MIN] * 12
    plan = []
    for number in range(6):
        rows = [high if (number + index) % 2 else low for index in range(64)]
        plan.append(env.section(32, 0xF, data={s: rows for s in range(4)}))
    for section in plan:
        env.send(section)
    await env.output_count(8, limit=400)

    errors = []
    reads = []
    for number in range(24):
        if number % 3 == 2:
            await env.write(ru_regs.STATUS, STATUS_UL_SATURATED)
        else:
            reads.append(await env.read(ru_regs.UL_COUNTERS["ul_beats"]))
    taken = [beat.cycle for beat in env.epoch_beats()]
    before = 0
    for result in reads:
        floor = sum(1 for cycle in taken if cycle <= result.cycle - COUNT_BOUND)
        ceiling = sum(1 for cycle in taken if cycle <= result.cycle)
        if not floor <= result.data <= ceiling or result.data < before:
            errors.append(f"UL_BEATS read {result.data} in cycle {result.cycle}: beats taken "
                          f"{floor} by {COUNT_BOUND} cycles before, {ceiling} by the read, "
                          f"{before} read before")
        before = result.data
    if len(taken) >= len(plan) * 64 - 32:
        errors.append("the traffic ended before the reads and clears were done")
    await env.drain()
    status = await env.read_data(ru_regs.STATUS)
    await env.cycles(2)
    if not status & STATUS_UL_SATURATED or not int(dut.irq.value):
        errors.append(f"STATUS {status:#x} and irq {int(dut.irq.value)} after the clears")
    result = await env.finish(log=dut._log)
    assert result.counters["ul_saturated"] == (len(plan) * 64, len(plan) * 64)
    assert not errors, "\n".join(errors)


# =============================================================================
# Full scale at every shift
# =============================================================================

@cocotb.test(**watchdog(3_000))
async def test_full_scale_every_shift(dut):
    """Four and three sources at full scale of both signs at shifts 0, 1 and
    2. Shifts 0 and 1 saturate, and the shift of 2 brings the extreme sums
    (-131072 and 131068) back to -32768 and 32767 without saturation."""
    env = RuEnv(dut, seed=66, max_cycles=3_000, backpressure=0.2)
    await env.start()
    high = [SAMPLE_MAX] * 12
    low = [SAMPLE_MIN] * 12
    mixed = [SAMPLE_MAX, SAMPLE_MIN] * 6
    for shift in range(3):
        for mask in (0xF, 0x7, 0xD):
            rows = [high, low, mixed, low]
            env.send(env.section(2, mask, shift=shift,
                                 data={s: rows for s in range(4) if mask >> s & 1}))
    await env.drain()
    result = await env.finish(log=dut._log)
    by_shift = {shift: 0 for shift in range(3)}
    for beat in result.beats:
        if beat.saturated:
            by_shift[result.sections[beat.section].desc.shift] += 1
    dut._log.info(f"saturated beats by shift: {by_shift}")
    assert by_shift[0] and by_shift[1] and not by_shift[2], f"saturated beats {by_shift}"
