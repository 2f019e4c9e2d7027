# =============================================================================
# test_bfw_probe_events.py : event timing of beats held at the sample port
# =============================================================================

import inspect

import cocotb

from model import bfw_model
from tb.axis import IqBeat
from tb.bfw_checks import IrqTrace, cut_beats, raise_errors, unterminated
from tb.bfw_env import BfwEnv, watchdog

CYCLES = 3_000
BACKPRESSURE_CYCLES = 20_000

# A sample event shows within this many cycles with TREADY high after its beat
IRQ_LIMIT = 4


def accepted_cycle(source, item):
    cycles = [a.cycle for a in source.accepted if a.item is item]
    return cycles[0] if cycles else None


def ready_bound(env, cycle):
    """The IRQ_LIMIT-th cycle after cycle with s_axis_iq_tready high, and
    the count of cycles with it low up to there, or None if not yet seen."""
    ready = env.traces["iq_ready"]
    high = 0
    for later in range(cycle + 1, env.cycle + 1):
        high += int(ready[later])
        if high == IRQ_LIMIT:
            return later, later - cycle - IRQ_LIMIT
    return None, None


async def start(dut, seed, bit, cycles=CYCLES, backpressure=0.0):
    env = BfwEnv(dut, seed=seed, max_cycles=cycles, backpressure=backpressure)
    await env.start()
    trace = IrqTrace(env)
    await env.write(bfw_model.IRQ_ENABLE, 1 << bfw_model.STATUS_BITS[bit])
    return env, trace


def check_rise(env, trace, event, what, armed=0):
    """irq, armed from cycle armed with only the event's bit enabled, stays
    low through the event's transfer and is high by the bound. The beat
    must have waited, or the probe no longer tests a held beat."""
    if event is None:
        return [f"{what}: beat never taken"]
    bound, held = ready_bound(env, event)
    rise = trace.first_high(armed)
    env.dut._log.info(f"{what}: beat taken in cycle {event}, TREADY low for {held} "
                      f"cycles before the bound {bound}, irq high in {rise}")
    if bound is None:
        return [f"{what}: run ended before {IRQ_LIMIT} cycles with TREADY high"]
    errors = []
    if rise is None or rise > bound:
        late = "never high" if rise is None else f"high in cycle {rise}"
        errors.append(f"{what}: beat taken in cycle {event}, irq {late}, bound {bound}")
    elif rise <= event:
        errors.append(f"{what}: irq high in cycle {rise}, before the beat in cycle {event}")
    if held == 0:
        errors.append(f"{what}: TREADY never low behind the beat, so nothing was held")
    return errors


# =============================================================================
# Unmarked beat taken during a zero fill
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_unmarked_behind_fill(dut):
    """A section of 16 layers and 2 PRBs ends with TLAST on its marked
    beat, so 63 beats are zero filled. An unmarked beat sent right behind
    it is taken at the port and held through the fill, and must raise
    UNMARKED within four cycles with TREADY high."""
    env, trace = await start(dut, seed=61, bit="unmarked")
    section = env.section(16, 2, shift=9)
    env.send_descriptor(section.desc)
    env.send_beats(cut_beats(section, 1, tlast=True))
    stray = IqBeat(0x5A5A, 0, 1)
    env.send_beats([stray])
    await env.drain(quiet=200)
    errors = check_rise(env, trace, accepted_cycle(env.iq, stray),
                        "unmarked beat behind a zero fill")
    await env.finish(log=dut._log)
    raise_errors(errors)


# =============================================================================
# Short section taken while both PRB slots are full
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_short_behind_full_slots(dut):
    """With the output held, a 3-PRB section of 16 layers leaves both PRB
    slots full. The marked beat of the next section, with TLAST on it, is
    still taken at the port and held until the output is released, and
    must raise SHORT within four cycles with TREADY high."""
    env, trace = await start(dut, seed=62, bit="short")
    env.out.hold = True
    first = env.section(16, 3, shift=9)
    env.send(first)
    await env.wait_for(lambda: accepted_cycle(env.iq, first.beats[-1]) is not None, 400,
                       "last beat of the first section")
    last_taken = accepted_cycle(env.iq, first.beats[-1])

    cut = env.section(2, 2, shift=9)
    env.send_descriptor(cut.desc)
    beats = cut_beats(cut, 1, tlast=True)
    env.send_beats(beats)
    await env.cycles(200)
    taken = [a.cycle for a in env.iq.accepted if a.cycle > last_taken]
    dut._log.info(f"{len(taken)} beats taken after the first section's last beat "
                  f"(cycle {last_taken}) with the output held")
    env.out.hold = False
    await env.drain(quiet=24)
    errors = check_rise(env, trace, accepted_cycle(env.iq, beats[0]),
                        "short section behind full PRB slots")
    await env.finish(log=dut._log)
    raise_errors(errors)


# =============================================================================
# Every sample event held, under output backpressure
# =============================================================================


def zero_fill(env):
    """A section of 16 layers and 2 PRBs cut to its marked beat, so the
    beats sent next wait through a fill of 63 beats."""
    section = env.section(16, 2, shift=9)
    env.send_descriptor(section.desc)
    env.send_beats(cut_beats(section, 1, tlast=True))


def long_run(env, cut=None, tlast=True):
    """A section of 2 layers and 12 PRBs, whose output is three times its
    input, so its later beats wait for a PRB slot. cut keeps only its
    first beats."""
    section = env.section(2, 12, shift=9)
    env.send_descriptor(section.desc)
    beats = section.beats if cut is None else cut_beats(section, cut, tlast=tlast)
    env.send_beats(beats)
    return section


def unmarked_after_fill(env):
    zero_fill(env)
    env.send_beats([IqBeat(0x1111, 0, 0)])


def marked_with_tlast(env):
    """Behind a long run, a marked beat with TLAST that waits for a PRB
    slot and then zero fills its section of 2 PRBs."""
    long_run(env)
    cut = env.section(2, 2, shift=9)
    env.send_descriptor(cut.desc)
    env.send_beats(cut_beats(cut, 1, tlast=True))


def unmarked_after_slots(env):
    marked_with_tlast(env)
    env.send_beats([IqBeat(0x2222, 0, 1)])


def short_on_tlast(env):
    long_run(env, cut=33)


def short_on_next_mark(env):
    long_run(env, cut=33, tlast=False)
    env.send(env.section(2, 1, shift=9))


def long_section(env):
    long_run(env)
    section = env.section(1, 1, shift=9)
    env.send_descriptor(section.desc)
    env.send_beats(unterminated(section, extra=2))


def invalid_after_fill(env):
    zero_fill(env)
    env.send(env.section(17, 1, shift=9))


def orphan_desc_after_fill(env):
    zero_fill(env)
    env.send_descriptor(env.section(2, 1).desc)
    env.send(env.section(2, 1, shift=9))


def orphan_sec_after_fill(env):
    zero_fill(env)
    lost = env.section(2, 1)
    env.send_beats(lost.beats)
    env.send(env.section(2, 1, shift=9))


def short_behind_orphans(env):
    for _ in range(3):
        env.send_descriptor(env.section(2, 1).desc)
    cut = env.section(2, 2, shift=9)
    env.send_descriptor(cut.desc)
    env.send_beats(cut_beats(cut, 1, tlast=True))


def invalid_before_descriptor(env):
    section = env.section(17, 1, shift=9)
    env.send_beats(section.beats)
    env.send_descriptor(section.desc, gap=40)


async def orphan_sec_while_disabled(env):
    await env.set_enable(False)
    lost = env.section(2, 1)
    env.send_beats(lost.beats)
    env.send(env.section(2, 1, shift=9))
    await env.cycles(40)
    await env.set_enable(True)


ROUNDS = (
    ("unmarked", "behind a zero fill", unmarked_after_fill),
    ("unmarked", "behind a marked beat waiting for a PRB slot", unmarked_after_slots),
    ("short", "marked beat with TLAST waiting for a PRB slot", marked_with_tlast),
    ("short", "early TLAST waiting for a PRB slot", short_on_tlast),
    ("short", "marked beat inside a section waiting for a PRB slot", short_on_next_mark),
    ("long", "last expected beat behind a marked beat waiting for a PRB slot",
     long_section),
    ("invalid", "behind a zero fill", invalid_after_fill),
    ("orphan_desc", "behind a zero fill", orphan_desc_after_fill),
    ("orphan_sec", "behind a zero fill", orphan_sec_after_fill),
    ("short", "marked beat with TLAST behind three orphan descriptors", short_behind_orphans),
    ("invalid", "marked beat waiting for its descriptor", invalid_before_descriptor),
    ("orphan_sec", "marked beat waiting for CTRL.ENABLE", orphan_sec_while_disabled),
)


@cocotb.test(**watchdog(BACKPRESSURE_CYCLES))
async def test_events_under_backpressure(dut):
    """With m_axis_out_tready low half the time at random, each of the six
    sample events is made on a beat that waits in the input buffer, behind
    a zero fill, for a PRB slot, for descriptors or for CTRL.ENABLE. With
    all sticky bits cleared and only the event's bit enabled, irq stays low
    through the beat's transfer and is high within four cycles with TREADY
    high. The model of the accepted transfers names the beat of each
    event."""
    env = BfwEnv(dut, seed=63, max_cycles=BACKPRESSURE_CYCLES, backpressure=0.5)
    await env.start()
    trace = IrqTrace(env)
    errors = []
    for name, where, make in ROUNDS:
        what = f"{name} {where}"
        await env.write(bfw_model.IRQ_ENABLE, 0)
        await env.write(bfw_model.STATUS, bfw_model.STICKY_MASK)
        await env.write(bfw_model.IRQ_ENABLE, 1 << bfw_model.STATUS_BITS[name])
        await env.cycles(IRQ_LIMIT)
        armed = env.cycle + 1
        made = make(env)
        if inspect.isawaitable(made):
            await made
        await env.drain(quiet=200)
        events = [cycle for cycle, kind in env.model().ingress.events
                  if kind == name and cycle >= armed]
        if not events:
            errors.append(f"{what}: the model counts no {name} event")
            continue
        errors += check_rise(env, trace, events[0], what, armed)
    await env.finish(log=dut._log)
    raise_errors(errors)
