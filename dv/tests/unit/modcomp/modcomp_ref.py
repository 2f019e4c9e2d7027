"""Modulation compression of the interface specification, Section 3.4."""

QAM_MIN = 1
QAM_MAX = 5
MASK_MOD = 0x1


def lane(x, qam_bits, step, recip):
    """Accept flag and index of one component; the index is 0 when not accepted."""
    o = (x * recip + (1 << 15)) >> 16
    accepted = (QAM_MIN <= qam_bits <= QAM_MAX
                and o % 2 == 1
                and abs(o) <= (1 << qam_bits) - 1
                and o * step == x)
    index = (o + (1 << qam_bits) - 1) // 2 if accepted else 0
    return accepted, index


def beat(comps, mask, qam_bits, step, recip):
    """Indices and the beat's ok flag."""
    lanes = [lane(int(x), qam_bits, step, recip) for x in comps]
    ok = (all(accepted for accepted, _ in lanes)
          and bool(mask & MASK_MOD)
          and QAM_MIN <= qam_bits <= QAM_MAX
          and step != 0)
    return [index for _, index in lanes], ok


def expand(index, qam_bits, step):
    return (2 * index + 1 - (1 << qam_bits)) * step
