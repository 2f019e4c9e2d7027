# =============================================================================
# traffic.py : NumPy PRB and beat generators for the testbench
# =============================================================================

import numpy as np

from .fhc_model import BEAT_COMPS, COMP_MAX, COMP_MIN, PRB_COMPS, components_to_beat

RES_PER_PRB = PRB_COMPS // 2


def _to_list(values):
    return [int(v) for v in np.clip(np.rint(values), COMP_MIN, COMP_MAX)]


# =============================================================================
# PRB generators
# =============================================================================

def gaussian_prb(rng, level):
    """Transform-precoded PRB, about level RMS per component."""
    order = int(rng.choice([1, 2, 3, 4]))
    points = np.arange(-(2 ** order) + 1, 2 ** order, 2)
    symbols = rng.choice(points, RES_PER_PRB) + 1j * rng.choice(points, RES_PER_PRB)
    symbols = symbols / np.sqrt(np.mean(np.abs(symbols) ** 2))
    spread = np.fft.fft(symbols) / np.sqrt(RES_PER_PRB)
    spread *= level * np.sqrt(2.0)
    spread += (rng.normal(size=RES_PER_PRB) + 1j * rng.normal(size=RES_PER_PRB)) * level * 0.05
    interleaved = np.empty(PRB_COMPS)
    interleaved[0::2] = spread.real
    interleaved[1::2] = spread.imag
    return _to_list(interleaved)


def low_level_prb(rng, bits):
    """Uniform components of the given two's complement width."""
    if bits <= 0:
        return zero_prb()
    low, high = -(1 << (bits - 1)), (1 << (bits - 1))
    return [int(v) for v in rng.integers(low, high, PRB_COMPS)]


def zero_prb():
    return [0] * PRB_COMPS


def qam_prb(rng, k, step):
    """Exact constellation points: odd multiples of step up to (2^k - 1) step."""
    levels = 1 << k
    if (levels - 1) * step > COMP_MAX:
        raise ValueError(f"k {k} with step {step} does not fit 16 bits")
    odd = 2 * rng.integers(0, levels, PRB_COMPS) - (levels - 1)
    return [int(o) * step for o in odd]


def qam_prb_off_by_one(rng, k, step):
    """A constellation PRB with one component moved by one LSB."""
    values = qam_prb(rng, k, step)
    index = int(rng.integers(0, PRB_COMPS))
    delta = int(rng.choice([-1, 1]))
    if not COMP_MIN <= values[index] + delta <= COMP_MAX:
        delta = -delta
    values[index] += delta
    return values


def _carry_values():
    values = {COMP_MIN, COMP_MAX, COMP_MIN + 1, COMP_MAX - 1, -1, 1}
    for width in (8, 9, 12, 14):
        top = (1 << (width - 1)) - 1
        for e in range(1, 10):
            # rounds up from the top mantissa
            values.add((top << e) + (1 << (e - 1)))
            values.add((top << e) + (1 << (e - 1)) - 1)
            # rounds down onto the bottom mantissa
            values.add(-((top + 1) << e) - (1 << (e - 1)))
            values.add(-((top + 1) << e) - (1 << (e - 1)) - 1)
    for n in range(1, 16):
        values.add((1 << n) - 1)
        values.add(-(1 << n))
        values.add(-(1 << n) - 1)
    return sorted(v for v in values if COMP_MIN <= v <= COMP_MAX)


CARRY_VALUES = _carry_values()


def extreme_prb(rng):
    """Full-scale values and values whose rounding carries or borrows."""
    values = [int(v) for v in rng.choice(CARRY_VALUES, PRB_COMPS)]
    positions = rng.permutation(PRB_COMPS)
    values[positions[0]] = COMP_MIN
    values[positions[1]] = COMP_MAX
    return values


# =============================================================================
# Beats
# =============================================================================

def prb_to_beats(x24):
    values = [int(v) for v in x24]
    return components_to_beat(values[:BEAT_COMPS]), components_to_beat(values[BEAT_COMPS:])


def beats_for_section(prbs, tag=None):
    """(tdata, tuser, tlast) per beat. TUSER is 0 on every beat unless a tag
    is given, in which case the first beat carries the mark and the tag."""
    beats = []
    for x24 in prbs:
        beats.extend(prb_to_beats(x24))
    result = []
    for number, tdata in enumerate(beats):
        tuser = 0
        if number == 0 and tag is not None:
            tuser = 1 | ((tag & 0xF) << 1)
        result.append((tdata, tuser, int(number == len(beats) - 1)))
    return result
