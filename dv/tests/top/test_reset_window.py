# =============================================================================
# test_reset_window.py : reset with the descriptor port full
# =============================================================================

import cocotb
import numpy as np
from cocotb.utils import get_sim_time

from model import fhc_model, scoreboard, traffic
from tb import FhcEnv, ModelChecker, SectionMaker, apb
from tb.signals import read_bit

PERIOD_NS      = 2.5
NUM_STREAMS    = 16
BUDGET_RESET   = 12
MAX_PRBS       = 6
FIRST_SECTIONS = 60
FILL_SECTIONS  = 40
LATER_SECTIONS = 60
STALL_CYCLES   = 32
RESET_CYCLES   = 2
BACKPRESSURE   = 0.25
HANG_LIMIT     = 10_000
TEST_CYCLES    = 40_000
WINDOW_LIMIT   = 7
MAX_CASES      = 12

# The egress is ready from the cycle after the last port transfer. All bytes
# ahead of the last PRB fit in the egress FIFO and the two output stages,
# because the ingress reserves FIFO room for every PRB in flight, and they
# leave at one beat a cycle. The last PRB header is out within the 48-cycle
# latency, and its record ends at most two beats later: 117 cycles in all.
FIFO_BEATS     = 64
OUTPUT_STAGES  = 2
LATENCY_LIMIT  = 48
RECORD_BEATS   = 2
DRAIN_BOUND    = 1 + FIFO_BEATS + OUTPUT_STAGES + LATENCY_LIMIT + RECORD_BEATS


def watchdog(cycles):
    return dict(timeout_time=cycles * PERIOD_NS, timeout_unit="ns")


# =============================================================================
# Stimulus
# =============================================================================

def make_section(maker, rng, index):
    """A valid section whose start PRB is its index, so that its packet
    names it."""
    count = int(rng.integers(1, MAX_PRBS + 1))
    stream = int(rng.integers(0, NUM_STREAMS))
    kind = rng.random()
    if kind < 0.3:
        k = int(rng.integers(1, 6))
        step = int(rng.integers(1, 32767 // ((1 << k) - 1) + 1))
        prbs = [traffic.qam_prb(rng, k, step) if rng.random() < 0.7
                else traffic.gaussian_prb(rng, 2000.0) for _ in range(count)]
        return maker.make(stream, prbs, mask=0x7F, qam_bits=k, step=step,
                          start_prb=index)
    mask = 0 if kind < 0.45 else int(rng.integers(0, 128)) & 0x7E
    prbs = [traffic.gaussian_prb(rng, float(10 ** rng.uniform(1.0, 4.0)))
            for _ in range(count)]
    return maker.make(stream, prbs, mask=mask, start_prb=index)


def stalled(env, source):
    last = source.accepted[-1].cycle if source.accepted else 0
    return source.current is not None and env.cycle - last >= STALL_CYCLES


# =============================================================================
# Port view
# =============================================================================

def descriptors_in(env, epoch):
    return [a.item.meta for a in env.desc.accepted if a.epoch == epoch]


def marks_in(env, epoch):
    return [a.item.meta[0] for a in env.iq.accepted
            if a.epoch == epoch and a.item.tuser & 1]


def packets_in(env, epoch):
    return [p for p in env.egress.packets if p.epoch == epoch]


def section_of(packet, sections):
    try:
        header = fhc_model.parse_section_header(packet.data)
    except ValueError:
        return None
    uid = header["start_prb"]
    if uid >= len(sections):
        return None
    section = sections[uid]
    if (header["stream"], header["prb_count"]) != (section.stream, section.prb_count):
        return None
    return uid


def nearest_samples(packet, candidates, sections):
    """Section whose first PRB is closest to the packet's first record, to
    name the samples that a wrong descriptor was paired with."""
    try:
        _, records = fhc_model.decode_packet(packet.data)
    except ValueError:
        return None
    if not records or not candidates:
        return None
    recon = records[0][2]
    return min(candidates, key=lambda uid: sum(
        (a - b) ** 2 for a, b in zip(recon, sections[uid].prbs[0])))


def describe(sections, uid):
    if uid is None:
        return "no known section"
    section = sections[uid]
    return f"section {uid} (tag {section.tag}, stream {section.stream})"


# =============================================================================
# Checks
# =============================================================================

def own_descriptor_cases(env, sections, dropped, final):
    """Every section started after the reset whose descriptor was also sent
    after it must leave with its own descriptor, in order; every other one
    must be discarded. The discarded sections may not outnumber the lost
    descriptors."""
    cases = []
    before = descriptors_in(env, 0)
    started_before = set(marks_in(env, 0))
    lost = [uid for uid in before if uid not in started_before]
    if dropped is not None:
        lost.append(dropped)
    after = set(descriptors_in(env, 1))
    started = marks_in(env, 1)
    wanted = [uid for uid in started if uid in after]

    seqs = [0] * NUM_STREAMS
    expected = {}
    for uid in wanted:
        section = sections[uid]
        desc = fhc_model.Descriptor.unpack(section.desc)
        expected[uid] = fhc_model.build_packet(desc, seqs[section.stream], BUDGET_RESET,
                                               section.prbs)
        seqs[section.stream] = (seqs[section.stream] + 1) % fhc_model.SEQ_MODULO

    observed = packets_in(env, 1)
    delivered = []
    for index, packet in enumerate(observed):
        uid = section_of(packet, sections)
        delivered.append(uid)
        if index >= len(wanted):
            cases.append(f"packet {index} after the reset carries {describe(sections, uid)}, "
                         f"but only {len(wanted)} sections had their descriptor sent after "
                         "the reset")
            continue
        want = wanted[index]
        if uid != want:
            samples = nearest_samples(packet, started, sections)
            ahead = None if uid is None or samples is None else uid - samples
            cases.append(f"packet {index} after the reset: expected {describe(sections, want)}"
                         f" with its own descriptor, got the descriptor of "
                         f"{describe(sections, uid)} on the samples of "
                         f"{describe(sections, samples)}, {ahead} sections ahead")
            continue
        problems = scoreboard.compare_packet(expected[want], packet.data)
        if problems:
            cases.append(f"packet {index} after the reset, {describe(sections, want)}: "
                         + "; ".join(problems[:3]))

    if final:
        missing = [uid for uid in wanted if uid not in delivered]
        if missing:
            cases.append(f"{len(missing)} sections started after the reset with their "
                         f"descriptor never left: {missing[:10]}")
    discarded = [uid for uid in started if uid not in delivered]
    if final and len(discarded) > len(lost):
        cases.append(f"{len(discarded)} sections started after the reset were discarded "
                     f"({discarded[:12]}), but only {len(lost)} descriptors were lost "
                     f"({lost})")
    return lost, discarded, cases


def window_cases(env, checker):
    """Descriptors accepted beyond the sections started, per epoch.

    A descriptor leaves the window when a marked beat pairs with it or when
    it is dropped as an orphan, and pairing comes after the marked beat's
    transfer. Descriptors accepted, less marked beats accepted, less the
    orphan descriptors the model counts over the whole epoch, is therefore a
    lower bound of the window at every cycle. Marked beats of orphan
    sections only lower the bound further. Every section is valid, so no
    count-0 or invalid descriptor leaves it otherwise."""
    cases = []
    peaks = []
    for result in checker.epochs:
        epoch = result.epoch
        steps = {}
        for accepted in env.desc.accepted:
            if accepted.epoch == epoch:
                steps[accepted.cycle] = steps.get(accepted.cycle, 0) + 1
        for accepted in env.iq.accepted:
            if accepted.epoch == epoch and accepted.item.tuser & 1:
                steps[accepted.cycle] = steps.get(accepted.cycle, 0) - 1
        bound = -result.errors["orphan_desc"]
        peak = bound
        for cycle in sorted(steps):
            bound += steps[cycle]
            if bound > WINDOW_LIMIT and peak <= WINDOW_LIMIT:
                cases.append(f"epoch {epoch} cycle {cycle}: at least {bound} descriptors "
                             f"accepted beyond the sections started, limit {WINDOW_LIMIT}")
            peak = max(peak, bound)
        peaks.append(peak)
    return peaks, cases


# =============================================================================
# Test body
# =============================================================================

async def reset_window(dut, seed, reoffer):
    now = int(get_sim_time("ns") / PERIOD_NS)
    env = FhcEnv(dut, seed=seed, max_cycles=now + TEST_CYCLES)
    await env.start()
    checker = ModelChecker(env)
    rng = np.random.default_rng(seed)
    maker = SectionMaker()
    variant = "A" if reoffer else "B"

    # Traffic up to the stall
    sections = [make_section(maker, rng, index)
                for index in range(FIRST_SECTIONS + FILL_SECTIONS)]
    env.send_all(sections)
    first_beats = sum(len(s.beats) for s in sections[:FIRST_SECTIONS])
    await env.wait_for(lambda: len(env.iq.accepted) >= first_beats, HANG_LIMIT,
                       f"transfer of the first {FIRST_SECTIONS} sections")
    env.egress.hold = True
    await env.wait_for(lambda: stalled(env, env.iq) and stalled(env, env.desc), HANG_LIMIT,
                       "stall of both ingress ports")

    # Reset with both masters carrying on
    env.iq.reoffer = True
    env.desc.reoffer = reoffer
    await env.reset(cycles=RESET_CYCLES, resume=True)
    beat_on_bus = env.iq.on_bus_at_reset[-1]
    desc_on_bus = env.desc.on_bus_at_reset[-1]
    dropped = None if reoffer or desc_on_bus is None else desc_on_bus.meta
    env.egress.hold = False
    env.egress.set_backpressure(BACKPRESSURE)
    later = [make_section(maker, rng, index)
             for index in range(len(sections), len(sections) + LATER_SECTIONS)]
    env.send_all(later)
    sections += later

    # Masters stop, then everything must leave
    cases = []
    await env.wait_for(lambda: env.sources_empty, HANG_LIMIT, None)
    hung = not env.sources_empty
    drain = None
    if hung:
        last = max(a.cycle for a in env.iq.accepted)
        cases.append(f"ingress hung: sample port last took a beat at cycle {last}, "
                     f"{len(env.iq.queue) + 1} beats unsent at cycle {env.cycle} "
                     f"({'marked' if env.iq.current.tuser & 1 else 'unmarked'} beat of "
                     f"section {env.iq.current.meta[0]} waiting)")
        checker.replay()
    else:
        stop = max(source.accepted[-1].cycle for source in (env.iq, env.desc))
        env.egress.set_backpressure(0.0)
        checker.replay()
        expected = len(checker.final.packets)
        await env.wait_for(lambda: len(packets_in(env, env.epoch)) >= expected
                           and not env.egress.in_packet, 4 * DRAIN_BOUND, None)
        observed = packets_in(env, env.epoch)
        if len(observed) < expected:
            cases.append(f"{len(observed)} of {expected} packets left within "
                         f"{env.cycle - stop} cycles of the last port transfer")
        else:
            drain = max(beat.taken_cycle for beat in observed[-1].beats) - stop
            if drain > DRAIN_BOUND:
                cases.append(f"last packet left {drain} cycles after the last port "
                             f"transfer, bound {DRAIN_BOUND}")
        if read_bit(dut.s_axis_iq_tready) != 1:
            cases.append(f"cycle {env.cycle}: s_axis_iq_tready low after the drain")
        status = await env.apb.read_data(apb.STATUS)
        if not status & 1:
            cases.append(f"STATUS.IDLE reads 0 after the drain (STATUS {status:#06x})")

    lost, discarded, own = own_descriptor_cases(env, sections, dropped, not hung)
    peaks, window = window_cases(env, checker)
    cases = own[:4] + cases + window + own[4:]
    if not hung:
        await env.drain()
        checker.replay()
        cases += checker.compare()
        cases += await checker.compare_registers()
    cases += env.violations

    errors = checker.final.errors
    first_mark = next(iter(marks_in(env, 1)), None)
    first_desc = next(iter(descriptors_in(env, 1)), None)
    dut._log.info(f"variant {variant} seed {seed}: reset at cycle {env.resets[-1]} with beat "
                  f"{beat_on_bus.meta if beat_on_bus else None} and descriptor of section "
                  f"{desc_on_bus.meta if desc_on_bus else None} on the ports, first marked "
                  f"beat after it of section {first_mark}, first descriptor of section "
                  f"{first_desc}, "
                  f"{len(lost)} descriptors lost, {len(discarded)} sections discarded, "
                  f"model orphans {errors['orphan_desc']} descriptors and "
                  f"{errors['orphan_sec']} sections, window peaks {peaks}, drain {drain} "
                  f"cycles (bound {DRAIN_BOUND})")
    if cases:
        shown = "\n".join(cases[:MAX_CASES])
        more = f"\n... {len(cases) - MAX_CASES} more" if len(cases) > MAX_CASES else ""
        raise AssertionError(f"variant {variant} seed {seed}: {len(cases)} failing "
                             f"checks:\n{shown}{more}")


# =============================================================================
# Tests
# =============================================================================

@cocotb.test(**watchdog(TEST_CYCLES))
async def test_reset_window_reoffer_a(dut):
    """Descriptor on the port at the reset offered again, seed 41001."""
    await reset_window(dut, 41001, reoffer=True)


@cocotb.test(**watchdog(TEST_CYCLES))
async def test_reset_window_reoffer_b(dut):
    """Descriptor on the port at the reset offered again, seed 41002."""
    await reset_window(dut, 41002, reoffer=True)


@cocotb.test(**watchdog(TEST_CYCLES))
async def test_reset_window_reoffer_c(dut):
    """Descriptor on the port at the reset offered again, seed 41003."""
    await reset_window(dut, 41003, reoffer=True)


@cocotb.test(**watchdog(TEST_CYCLES))
async def test_reset_window_drop_a(dut):
    """Descriptor on the port at the reset dropped, seed 41011."""
    await reset_window(dut, 41011, reoffer=False)


@cocotb.test(**watchdog(TEST_CYCLES))
async def test_reset_window_drop_b(dut):
    """Descriptor on the port at the reset dropped, seed 41012."""
    await reset_window(dut, 41012, reoffer=False)


@cocotb.test(**watchdog(TEST_CYCLES))
async def test_reset_window_drop_c(dut):
    """Descriptor on the port at the reset dropped, seed 41013."""
    await reset_window(dut, 41013, reoffer=False)
