# =============================================================================
# test_bfw_reset_window.py : reset with the descriptor queue full
# =============================================================================

import cocotb
import numpy as np

from model import bfw_model
from model.bfw_model import Descriptor, Ingress
from tb.signals import read_bit
from bfw_common import BfwEnv, load_beams, watchdog

CYCLES        = 16_000
POOL          = 16
SECTIONS      = 56
UP_FRONT      = 10
STALL_CYCLES  = 8
RESET_CYCLES  = 2
BACKPRESSURE  = 0.25
TRAFFIC_LIMIT = 9_000
QUEUE_LIMIT   = bfw_model.TAG_MODULO // 2 - 1
LONG_LAYERS   = 16
LONG_PRBS     = 6
MIN_AFTER     = 30
SEEDS         = (71, 72)

# With the output ready from the cycle after the masters stop, the block
# holds at most 2 buffered beats, 2 PRB slots and 3 passes in the result
# slots, that is 4 PRBs or 48 output beats. At most 64 step cycles (2 PRBs
# at L = 16), the 7-cycle result delay, one boundary cycle a PRB and the
# 2 buffered beats come on top, 125 cycles in all, which is rounded up.
DRAIN_BOUND   = 150


# =============================================================================
# Stimulus
# =============================================================================

def make_sections(env, rng, count, long_at=None):
    """Valid sections with running tags. The marked beat of each carries the
    section, so that the check can name the section a marked beat began."""
    sections = []
    for index in range(count):
        layers = int(rng.integers(1, 17))
        prbs = int(rng.integers(1, 5))
        if index == long_at:
            layers, prbs = LONG_LAYERS, LONG_PRBS
        section = env.section(layers, prbs, beams=rng.choice(POOL, size=layers),
                              start_prb=int(rng.integers(0, 273 - prbs + 1)),
                              shift=int(rng.integers(0, 7)))
        section.beats[0].meta = section
        sections.append(section)
    return sections


def stalled(env, port, cycles):
    """TVALID high and TREADY low on a port in each of the last cycles."""
    end = env.cycle + 1
    if end < cycles:
        return False
    valid = env.traces[f"{port}_valid"][end - cycles:end]
    ready = env.traces[f"{port}_ready"][end - cycles:end]
    return bool(valid.all()) and not ready.any()


def inside_section(env):
    """The sample master is inside a section, and the block has taken its
    marked beat out of the two-beat input buffer."""
    recent = [accepted for accepted in env.iq.accepted[-3:] if accepted.epoch == env.epoch]
    if len(recent) < 3 or any(accepted.item.tuser & 1 for accepted in recent):
        return False
    beat = env.iq.current if env.iq.current is not None else (
        env.iq.queue[0] if env.iq.queue else None)
    return beat is not None and not beat.tuser & 1


def sections_out(env):
    return sum(beat.tlast for beat in env.out.beats)


async def reset_and_resume(env, drop_offered):
    """Resets the block while both masters go on from where they were. The
    descriptor on the port at the reset is offered again, or dropped when
    drop_offered is set. Returns that descriptor's item, or None."""
    offered = env.desc.current
    descriptors = list(env.desc.queue)
    if offered is not None and not drop_offered:
        descriptors.insert(0, offered)
    beats = ([env.iq.current] if env.iq.current is not None else []) + list(env.iq.queue)

    await env.reset(cycles=RESET_CYCLES)
    env.desc.extend(descriptors)
    env.iq.extend(beats)
    return offered


# =============================================================================
# Checks
# =============================================================================

def queue_peak(cfg, log):
    """Most descriptors accepted ahead of the marked beats that take them,
    from the port transfers of one epoch, and its cycle. A marked beat
    counts from the cycle it is accepted, before a descriptor of the same
    cycle, so this is a lower bound on the queue fill."""
    ingress = Ingress(cfg)
    stream = [(cycle, 0, tdata, tuser, tlast) for tdata, tuser, tlast, cycle in log.samples]
    stream += [(cycle, 1, tdata, 0, 0) for tdata, cycle in log.descriptors]
    stream.sort(key=lambda item: (item[0], item[1]))
    peak, at = 0, None
    for cycle, kind, tdata, tuser, tlast in stream:
        if kind:
            ingress.push_descriptor(tdata, cycle)
            if len(ingress.descriptors) > peak:
                peak, at = len(ingress.descriptors), cycle
        else:
            ingress.push_beat(tdata, tuser, tlast, cycle)
    return peak, at


def marked_sections(env, epoch):
    return {accepted.cycle: accepted.item.meta for accepted in env.iq.accepted
            if accepted.epoch == epoch and accepted.item.meta is not None}


def pairing_errors(env, models):
    """Every section whose marked beat was accepted starts with its own
    descriptor or is counted as an orphan section."""
    errors = []
    for epoch, model in enumerate(models):
        started = {cycle: desc for desc, cycle in model.ingress.started}
        orphans = {cycle for cycle, kind in model.ingress.events if kind == "orphan_sec"}
        for cycle, section in sorted(marked_sections(env, epoch).items()):
            own = section.desc
            if cycle in started:
                paired = started[cycle]
                if paired.section_id != own.section_id:
                    errors.append(f"epoch {epoch}: section {own.section_id:#06x} (tag "
                                  f"{own.tag}, marked beat in cycle {cycle}) is paired with "
                                  f"the descriptor of section {paired.section_id:#06x}")
            elif cycle not in orphans:
                errors.append(f"epoch {epoch}: section {own.section_id:#06x} (tag {own.tag}, "
                              f"marked beat in cycle {cycle}) neither starts nor is counted "
                              "as an orphan section")
    return errors


def loss_errors(env, models, offered, dropped):
    """The sections discarded after the reset are at most the descriptors
    lost, and each of them lost its own descriptor."""
    errors = []
    lost = {desc.section_id for desc, _ in models[0].ingress.descriptors}
    if dropped and offered is not None:
        lost.add(Descriptor.unpack(offered.tdata).section_id)
    marks = marked_sections(env, 1)
    discarded = [marks[cycle] for cycle, kind in models[1].ingress.events
                 if kind == "orphan_sec" and cycle in marks]
    if len(discarded) > len(lost):
        errors.append(f"{len(discarded)} sections discarded after the reset, but only "
                      f"{len(lost)} descriptors were lost")
    for section in discarded:
        if section.desc.section_id not in lost:
            errors.append(f"section {section.desc.section_id:#06x} (tag {section.desc.tag}) "
                          "is discarded after the reset although its descriptor was not lost")
    return errors, len(lost), len(discarded)


# =============================================================================
# Run
# =============================================================================

async def run(dut, seed, variant):
    """Variant "again" and "drop": the output is held until the sample port
    stalls and the descriptor port is full, then the block is reset and the
    descriptor on the port is offered again or dropped. Variant "front":
    the descriptors of 10 sections are offered before any sample, and the
    block is reset in mid-traffic with the queue full, the descriptor on
    the port being dropped."""
    env = BfwEnv(dut, seed=seed, max_cycles=CYCLES, backpressure=BACKPRESSURE)
    rng = np.random.default_rng(seed)
    log = dut._log
    await env.start()
    await load_beams(env, {beam: env.random_row() for beam in range(POOL)})
    drop = variant != "again"
    long_at = None if variant == "front" else int(rng.integers(2, 6))
    sections = make_sections(env, rng, SECTIONS, long_at)

    # Traffic up to the reset
    if variant == "front":
        for section in sections[:UP_FRONT]:
            env.send_descriptor(section.desc)
        await env.wait_for(lambda: stalled(env, "desc", STALL_CYCLES), 500,
                           "descriptor port full before any sample")
        for section in sections[UP_FRONT:]:
            env.send_descriptor(section.desc)
        for section in sections:
            env.send_beats(section.beats)
        before = int(rng.integers(3, 9))
        await env.wait_for(lambda: sections_out(env) >= before, 4_000, "first sections")
        await env.wait_for(lambda: stalled(env, "desc", STALL_CYCLES // 2)
                           and inside_section(env), 2_000, "descriptor port full in traffic")
    else:
        # Hold the output 3 beats after the marked beat of a section too long
        # for the PRB and result slots. The marked beat has then left the
        # input buffer, and the sample port stalls inside the section.
        for section in sections:
            env.send(section)
        await env.wait_for(lambda: (len(env.iq.accepted) >= 4
                                    and env.iq.accepted[-4].item.meta is sections[long_at]),
                           4_000, "start of the long section")
        env.out.hold = True
        await env.wait_for(lambda: (stalled(env, "iq", STALL_CYCLES)
                                    and stalled(env, "desc", STALL_CYCLES)),
                           2_000, "sample and descriptor ports stalled")

    errors = []
    if not inside_section(env):
        errors.append(f"cycle {env.cycle}: the reset does not fall inside a section")
    offered = await reset_and_resume(env, drop)
    env.out.hold = False
    for beam in range(POOL):
        env.write_beam(beam)
    if offered is None:
        errors.append("no descriptor was waiting on the port at the reset")

    # Masters run out, then the block must drain within the bound
    stop = None
    try:
        await env.wait_for(lambda: env.sources_empty, TRAFFIC_LIMIT, "end of input traffic")
        stop = max(accepted.cycle for accepted in env.iq.accepted + env.desc.accepted)
    except AssertionError:
        beats = len(env.iq.queue) + (env.iq.current is not None)
        descriptors = len(env.desc.queue) + (env.desc.current is not None)
        errors.append(f"hang: {beats} sample beats and {descriptors} descriptors still "
                      f"offered in cycle {env.cycle}")
    env.out.set_backpressure(0.0)
    await env.cycles(DRAIN_BOUND + 16)

    drained = None
    if stop is not None:
        drained = max((beat.cycle for beat in env.out.beats), default=stop) - stop
        if drained > DRAIN_BOUND:
            errors.append(f"last output beat taken {drained} cycles after the masters "
                          f"stopped, bound {DRAIN_BOUND}")
    if read_bit(dut.s_axis_iq_tready) != 1:
        errors.append(f"s_axis_iq_tready is low in cycle {env.cycle} after the traffic")
    status = await env.read_data(bfw_model.STATUS)
    if not status & bfw_model.STATUS_IDLE:
        errors.append(f"STATUS.IDLE reads 0 after the traffic (STATUS {status:#x})")

    # Model, counters and pairing
    try:
        await env.finish(log=log)
    except AssertionError as error:
        errors.append(str(error))
    models = env.models
    if len(models) != 2:
        errors.append(f"{len(models)} epochs modelled, expected 2")
        raise AssertionError("\n  ".join(errors))
    errors += pairing_errors(env, models)
    lost_errors, lost, discarded = loss_errors(env, models, offered, drop)
    errors += lost_errors
    for epoch in range(len(models)):
        peak, at = queue_peak(env.cfg, env.epoch_log(epoch))
        if peak > QUEUE_LIMIT:
            errors.append(f"epoch {epoch}: {peak} descriptors accepted beyond the started "
                          f"sections in cycle {at}, limit {QUEUE_LIMIT}")

    started = len(models[1].ingress.started)
    log.info(f"reset in cycle {env.resets[-1]}: {lost} descriptors lost, {discarded} "
             f"sections discarded, {started} sections started after it, drained "
             f"{'never' if drained is None else drained} cycles after the masters stopped")
    if started < MIN_AFTER:
        errors.append(f"only {started} sections started after the reset")
    assert not errors, f"{len(errors)} errors:\n  " + "\n  ".join(errors[:40])


@cocotb.test(**watchdog(CYCLES))
@cocotb.parametrize(seed=SEEDS)
async def test_reset_full_queue_again(dut, seed):
    """Output held until both input ports stall, reset for 2 cycles, the
    descriptor on the port offered again: every later section starts with
    its own descriptor or is an orphan of a lost one, and the block drains."""
    await run(dut, seed, "again")


@cocotb.test(**watchdog(CYCLES))
@cocotb.parametrize(seed=SEEDS)
async def test_reset_full_queue_drop(dut, seed):
    """As above, with the descriptor on the port dropped by its master, so
    that one more section loses its descriptor."""
    await run(dut, seed, "drop")


@cocotb.test(**watchdog(CYCLES))
@cocotb.parametrize(seed=SEEDS)
async def test_reset_full_queue_front(dut, seed):
    """Descriptors of 10 sections offered before any sample, then a reset
    in traffic under 25% output backpressure with the queue full and the
    descriptor on the port dropped."""
    await run(dut, seed, "front")
