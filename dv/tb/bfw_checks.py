# =============================================================================
# bfw_checks.py : applicator section, counter and status checks
# =============================================================================

import copy

import cocotb
import numpy as np

from model import bfw_model
from model.bfw_model import PrbJob, expected_beats, unpack_out_user
from tb.signals import read_bit

ERROR_COUNTERS = ("dropped", "invalid", "short", "long", "orphan_desc", "orphan_sec",
                  "unmarked", "unloaded", "weights_written", "weights_discarded")


# =============================================================================
# Weights
# =============================================================================

async def load_rows(env, rows, limit=5_000):
    """Writes {beam: row}, then waits until every beat is taken and the
    writes are past any PRB boundary, so later sections must use them."""
    written = {}
    for beam, row in rows.items():
        written[beam] = env.write_beam(beam, row)
    await env.wait_for(lambda: env.bfw.empty, limit, "end of weight transfers")
    await env.cycles(16)
    return written


def random_rows(env, beams):
    return {beam: env.random_row() for beam in beams}


# =============================================================================
# Framing edits
# =============================================================================

def cut_beats(section, count, tlast=True):
    """The first count beats of a section, with TLAST on the last one kept
    when tlast is set and on none otherwise."""
    beats = [copy.copy(beat) for beat in section.beats[:count]]
    for beat in beats:
        beat.tlast = 0
    if tlast and beats:
        beats[-1].tlast = 1
    return beats


def unterminated(section, extra=0, rng=None):
    """Every beat of a section without TLAST, then extra unmarked beats
    ending with TLAST."""
    beats = cut_beats(section, len(section.beats), tlast=False)
    for index in range(extra):
        data = int(rng.integers(0, 1 << 62)) if rng is not None else index + 1
        beats.append(type(beats[0])(data, 0, int(index == extra - 1)))
    return beats


def received_samples(section, count):
    """Samples of a section of which only the first count beats arrived:
    the rest are zero filled."""
    samples = np.array(section.samples, dtype=np.int64, copy=True)
    layers = section.desc.layers
    for beat in range(count, 2 * layers * section.desc.prb_count):
        prb, rest = divmod(beat, 2 * layers)
        layer, half = divmod(rest, 2)
        samples[prb, layer, 6 * half:6 * half + 6] = 0
    return samples


# =============================================================================
# Output sections
# =============================================================================

def section_outputs(env, section_id, epoch=None):
    epoch = env.epoch if epoch is None else epoch
    return [beat for beat in env.out.beats
            if beat.epoch == epoch and unpack_out_user(beat.tuser)["section_id"] == section_id]


def expected_section(cfg, desc, samples, rows):
    """(tdata, tuser, tlast) of every output beat of a section whose
    layers use the rows {beam: row}; a beam missing from rows is unloaded."""
    beats = []
    weights = np.zeros((desc.layers, cfg.antennas, 2), dtype=np.int64)
    for layer, beam in enumerate(desc.beams[:desc.layers]):
        if beam in rows and rows[beam] is not None:
            weights[layer] = rows[beam]
    for index in range(desc.prb_count):
        job = PrbJob(section_id=desc.section_id, prb=desc.start_prb + index,
                     section_last=index == desc.prb_count - 1, shift=desc.shift,
                     beams=tuple(desc.beams[:desc.layers]), samples=samples[index],
                     ready_cycle=0, section=0)
        beats.extend(expected_beats(cfg, job, weights))
    return beats


def check_section(env, section, rows, samples=None, epoch=None, what=None):
    """Errors of one section against the rows, independent of the model's
    table history: every PRB whole, in order, with TLAST only at the end."""
    desc = section.desc
    samples = section.samples if samples is None else samples
    what = what or f"section {desc.section_id:#06x}"
    got = section_outputs(env, desc.section_id, epoch)
    expected = expected_section(env.cfg, desc, samples, rows)
    errors = []
    if len(got) != len(expected):
        errors.append(f"{what}: {len(got)} output beats, expected {len(expected)}")
    for index, (beat, (tdata, tuser, tlast)) in enumerate(zip(got, expected)):
        if (beat.tuser, beat.tlast) != (tuser, tlast):
            errors.append(f"{what}: beat {index} tuser {unpack_out_user(beat.tuser)} tlast "
                          f"{beat.tlast}, expected {unpack_out_user(tuser)} tlast {tlast}")
            break
        if beat.tdata != tdata:
            errors.append(f"{what}: beat {index} data differs from the expected rows")
            break
    return errors


def check_absent(env, section, epoch=None, what=None):
    got = section_outputs(env, section.desc.section_id, epoch)
    if got:
        what = what or f"section {section.desc.section_id:#06x}"
        return [f"{what}: {len(got)} output beats, expected none"]
    return []


def raise_errors(errors, limit=30):
    if errors:
        shown = "\n  ".join(errors[:limit])
        raise AssertionError(f"{len(errors)} errors:\n  {shown}")


# =============================================================================
# Counters and status
# =============================================================================

async def read_status(env):
    return await env.read_data(bfw_model.STATUS)


def sticky_set(status):
    return {name for name, bit in bfw_model.STATUS_BITS.items() if status >> bit & 1}


def check_counts(read, expected, names=ERROR_COUNTERS):
    """Exact counter values for the names given; missing names expect 0."""
    errors = []
    for name in names:
        want = expected.get(name, 0)
        if read[name] != want:
            errors.append(f"counter {name} reads {read[name]}, expected {want}")
    return errors


def check_sticky(status, expected):
    errors = []
    got = sticky_set(status)
    if got != set(expected):
        errors.append(f"sticky bits {sorted(got)}, expected {sorted(expected)}")
    return errors


def irq(env):
    return read_bit(env.dut.irq)


class IrqTrace:
    """irq sampled once a cycle, in the sample phase of the env loop."""

    def __init__(self, env):
        self.env = env
        self.values = {}
        cocotb.start_soon(env.wait_for(self._sample, 1 << 40, None))

    def _sample(self):
        self.values[self.env.cycle] = read_bit(self.env.dut.irq)
        return False

    def first_high(self, start):
        for cycle in sorted(c for c in self.values if c >= start):
            if self.values[cycle]:
                return cycle
        return None
