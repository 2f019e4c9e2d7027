"""Encoders and the inline check, written from the interface specification.

The encoders produce the fields that the unit under test receives. The check
re-expands those fields as the far end would and computes the budget test.
"""

COMP_MIN = -32768
COMP_MAX = 32767

BFP_WIDTHS = (8, 9, 12, 14)
MU_MANT = {8: 4, 10: 6}
ERR_ENERGY_ONES = (1 << 36) - 1

# Largest |x - x'| that the squarers take: half an LSB at e = 9 for BFP, the
# saturation gap 2^(14 - M) for mu-law. A larger error fails the candidate.
BFP_ERR_BOUND = 256
MU_ERR_BOUND = {8: 1024, 10: 256}

# Candidate order of the pass vector and of the error energies
ERR_ORDER = (("bfp", 8), ("mu", 8), ("bfp", 9), ("mu", 10), ("bfp", 12), ("bfp", 14))


def rne_shift(value, shift):
    """RNE(value / 2^shift) for integers."""
    if shift == 0:
        return value
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def rne_div(value, divisor):
    """RNE(value / divisor) for a positive power-of-two divisor."""
    return rne_shift(value, divisor.bit_length() - 1)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# ---------------------------------------------------------------------------
# Block floating point
# ---------------------------------------------------------------------------

def bfp_exponent(comps, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    for exponent in range(16):
        if all(low <= rne_shift(x, exponent) <= high for x in comps):
            return exponent
    raise ValueError("no BFP exponent fits")


def bfp_encode(comps, width):
    exponent = bfp_exponent(comps, width)
    mask = (1 << width) - 1
    return exponent, [rne_shift(x, exponent) & mask for x in comps]


def bfp_expand(field, width, exponent):
    value = to_signed(field, width) << exponent
    return max(COMP_MIN, min(COMP_MAX, value))


# ---------------------------------------------------------------------------
# Mu-law
# ---------------------------------------------------------------------------

def ones_magnitude(x):
    return x if x >= 0 else -x - 1


def mulaw_shift(comps):
    return 15 - max(ones_magnitude(x) for x in comps).bit_length()


def mulaw_encode(y, code_bits):
    mant = MU_MANT[code_bits]
    step = 1 << (8 - mant)
    sign = 1 if y < 0 else 0
    mag = abs(y)
    top = 1 << mant
    if mag >= 32768:
        segment, fraction = 7, top - 1
    elif mag < 256:
        segment, fraction = 0, rne_div(mag, step)
        if fraction == top:
            segment, fraction = 1, 0
    else:
        segment = mag.bit_length() - 8
        fraction = rne_div(mag, step << (segment - 1)) - top
        if fraction == top:
            segment, fraction = segment + 1, 0
        if segment == 8:
            segment, fraction = 7, top - 1
    return (sign << (mant + 3)) | (segment << mant) | fraction


def mulaw_expand(code, code_bits, shift):
    mant = MU_MANT[code_bits]
    step = 1 << (8 - mant)
    sign = (code >> (mant + 3)) & 1
    segment = (code >> mant) & 7
    fraction = code & ((1 << mant) - 1)
    if segment == 0:
        value = fraction * step
    else:
        value = ((1 << mant) + fraction) * step << (segment - 1)
    restored = value if shift == 0 else (value + (1 << (shift - 1))) >> shift
    return -restored if sign else restored


# ---------------------------------------------------------------------------
# Modulation compression
# ---------------------------------------------------------------------------

def mod_encode(x, qam_bits, step, recip):
    """Return (accepted, index) for one component."""
    level = (x * recip + (1 << 15)) >> 16
    limit = (1 << qam_bits) - 1
    accepted = (level & 1) == 1 and abs(level) <= limit and level * step == x
    index = ((level + limit) // 2) & 0x1F
    return accepted, index


def mod_expand(index, qam_bits, step):
    field = index & ((1 << qam_bits) - 1)
    return (2 * field + 1 - (1 << qam_bits)) * step


# ---------------------------------------------------------------------------
# Whole-PRB encoding
# ---------------------------------------------------------------------------

def encode_prb(comps, qam_bits, step, recip, mask):
    """All candidate fields of a 24-component PRB."""
    enc = {"bfp_exp": [], "bfp": {}, "mu": {}}
    for width in BFP_WIDTHS:
        exponent, fields = bfp_encode(comps, width)
        enc["bfp_exp"].append(exponent)
        enc["bfp"][width] = fields
    shift = mulaw_shift(comps)
    enc["mu_shift"] = shift
    for code_bits in MU_MANT:
        enc["mu"][code_bits] = [mulaw_encode(x << shift, code_bits) for x in comps]
    mod_usable = bool(mask & 1) and 1 <= qam_bits <= 5 and step != 0
    accepted, indices = [], []
    for x in comps:
        ok, index = mod_encode(x, qam_bits, step, recip) if mod_usable else (False, 0)
        accepted.append(ok)
        indices.append(index)
    enc["mod_index"] = indices
    enc["mod_ok"] = [mod_usable and all(accepted[:12]), mod_usable and all(accepted[12:])]
    return enc


# ---------------------------------------------------------------------------
# Inline check
# ---------------------------------------------------------------------------

def check_prb(comps, enc, budget, mask, qam_bits, step):
    """Pass vector (list of 7 bits), S and the six error energies."""
    sig = sum(x * x for x in comps)
    energies, passes = [], []
    for kind, bits in ERR_ORDER:
        if kind == "bfp":
            slot = BFP_WIDTHS.index(bits)
            exponent = enc["bfp_exp"][slot]
            expanded = [bfp_expand(f, bits, exponent) for f in enc["bfp"][bits]]
            bound = BFP_ERR_BOUND
        else:
            expanded = [mulaw_expand(c, bits, enc["mu_shift"]) for c in enc["mu"][bits]]
            bound = MU_ERR_BOUND[bits]
        errors = [x - xe for x, xe in zip(comps, expanded)]
        if any(abs(e) > bound for e in errors):
            energies.append(ERR_ENERGY_ONES)
            passes.append(0)
        else:
            energy = sum(e * e for e in errors)
            energies.append(energy)
            passes.append(int((energy << budget) <= sig))
    mod_pass = (
        bool(mask & 1)
        and 1 <= qam_bits <= 5
        and all(enc["mod_ok"])
        and all(mod_expand(i, qam_bits, step) == x for i, x in zip(enc["mod_index"], comps))
    )
    return [int(mod_pass)] + passes, sig, energies
