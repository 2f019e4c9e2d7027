# =============================================================================
# test_bfw_probe_events.py : event timing of beats held at the sample port
# =============================================================================

import cocotb

from model import bfw_model
from tb.axis import IqBeat
from tb.bfw_checks import IrqTrace, cut_beats, raise_errors
from tb.bfw_env import BfwEnv, watchdog

CYCLES = 3_000

# Sticky bits and irq follow the port transfer of their event within this
IRQ_LIMIT = 4


def accepted_cycle(source, item):
    cycles = [a.cycle for a in source.accepted if a.item is item]
    return cycles[0] if cycles else None


async def start(dut, seed, bit):
    env = BfwEnv(dut, seed=seed, max_cycles=CYCLES)
    await env.start()
    trace = IrqTrace(env)
    await env.write(bfw_model.IRQ_ENABLE, 1 << bfw_model.STATUS_BITS[bit])
    return env, trace


def check_rise(env, trace, item, what):
    event = accepted_cycle(env.iq, item)
    if event is None:
        return [f"{what}: beat never taken"]
    rise = trace.first_high(event)
    env.dut._log.info(f"{what}: beat taken in cycle {event}, irq high in {rise}")
    if rise is None or rise - event > IRQ_LIMIT:
        late = "never" if rise is None else f"{rise - event} cycles after"
        return [f"{what}: irq {late} the beat was taken, limit {IRQ_LIMIT}"]
    return []


# =============================================================================
# Unmarked beat taken during a zero fill
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_unmarked_behind_fill(dut):
    """A section of 16 layers and 2 PRBs ends with TLAST on its marked
    beat, so 63 beats are zero filled. An unmarked beat sent right behind
    it is taken at the port and must raise UNMARKED within four cycles."""
    env, trace = await start(dut, seed=61, bit="unmarked")
    section = env.section(16, 2, shift=9)
    env.send_descriptor(section.desc)
    env.send_beats(cut_beats(section, 1, tlast=True))
    stray = IqBeat(0x5A5A, 0, 1)
    env.send_beats([stray])
    await env.drain(quiet=200)
    errors = check_rise(env, trace, stray, "unmarked beat behind a zero fill")
    await env.finish(log=dut._log)
    raise_errors(errors)


# =============================================================================
# Short section taken while both PRB slots are full
# =============================================================================


@cocotb.test(**watchdog(CYCLES))
async def test_short_behind_full_slots(dut):
    """With the output held, a 3-PRB section of 16 layers leaves both PRB
    slots full. The marked beat of the next section, with TLAST on it, is
    still taken at the port and must raise SHORT within four cycles, not
    when the output is released."""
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
    errors = check_rise(env, trace, beats[0], "short section behind full PRB slots")
    await env.finish(log=dut._log)
    raise_errors(errors)
