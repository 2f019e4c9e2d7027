# =============================================================================
# scoreboard.py : packet and inline check comparison helpers
# =============================================================================

from .fhc_model import (CAND_MOD, CAND_PASS, CANDIDATES, CAT_BFP, CAT_FALLBACK,
                        CAT_MOD, CAT_MULAW, CAT_PASS, PRB_COMPS, SEC_HDR_BYTES,
                        decode_packet, decode_record)

ERR_NAMES = ("bfp8", "mu8", "bfp9", "mu10", "bfp12", "bfp14")

# section header field: (name, high bit, low bit)
HEADER_FIELDS = (
    ("stream",    47, 44),
    ("start_prb", 43, 35),
    ("prb_count", 34, 26),
    ("seq",       25, 16),
    ("step",      15, 0),
)

SIG_ENERGY_W = 35
ERR_ENERGY_W = 36
PASS_W       = 7


# =============================================================================
# Byte locations
# =============================================================================

def describe_offset(expected, offset):
    """Where a byte offset falls in the expected packet."""
    if offset < SEC_HDR_BYTES:
        high = 47 - 8 * offset
        low = high - 7
        names = [name for name, top, bottom in HEADER_FIELDS if top >= low and bottom <= high]
        return f"section header byte {offset} ({', '.join(names)})"
    start = SEC_HDR_BYTES
    for index, prb in enumerate(expected.prbs):
        end = start + len(prb.record)
        if offset < end:
            if offset == start:
                return f"PRB {index} header byte"
            first_bit = (offset - start - 1) * 8
            first = first_bit // prb.width
            last = min((first_bit + 7) // prb.width, PRB_COMPS - 1)
            span = f"field {first}" if first == last else f"fields {first}-{last}"
            return f"PRB {index} payload, {span} ({CANDIDATES[prb.cand][0]})"
        start = end
    return f"beyond the expected end ({start} bytes)"


# =============================================================================
# Packets
# =============================================================================

def compare_packet(expected, observed) -> list:
    """Mismatch descriptions, empty when the observed bytes are the expected
    packet."""
    observed = bytes(observed)
    wanted = bytes(expected.data)
    if observed == wanted:
        return []

    problems = []
    first = next((i for i, (a, b) in enumerate(zip(wanted, observed)) if a != b),
                 min(len(wanted), len(observed)))
    if first < min(len(wanted), len(observed)):
        problems.append(f"first difference at byte {first}, {describe_offset(expected, first)}:"
                        f" expected 0x{wanted[first]:02x}, observed 0x{observed[first]:02x}")
    if len(observed) != len(wanted):
        problems.append(f"length {len(observed)} bytes, expected {len(wanted)}"
                        f" (first byte past the common part: {first})")

    # decoded view, to name the PRB and field that differ
    try:
        header, prbs = decode_packet(observed)
    except ValueError as error:
        problems.append(f"observed packet does not decode: {error}")
        return problems
    for name, _, _ in HEADER_FIELDS:
        if header[name] != getattr(expected, name):
            problems.append(f"section header {name}: expected {getattr(expected, name)},"
                            f" observed {header[name]}")
    for index, (prb, (method, param, recon)) in enumerate(zip(expected.prbs, prbs)):
        if (method, param) != (prb.method, prb.param):
            problems.append(f"PRB {index}: method/param expected {prb.method}/{prb.param},"
                            f" observed {method}/{param}")
        elif recon != prb.recon:
            fields = [i for i in range(PRB_COMPS) if recon[i] != prb.recon[i]]
            problems.append(f"PRB {index}: recon differs in fields {fields}")
    return problems


# =============================================================================
# PRB invariants
# =============================================================================

def _infer_step(x24, fields, k):
    steps = set()
    for x, index in zip(x24, fields):
        level = 2 * index + 1 - (1 << k)
        if x % level:
            return None
        steps.add(x // level)
    return steps.pop() if len(steps) == 1 else None


def prb_problems(x24, prb, mask, budget, step=None) -> list:
    x = [int(v) for v in x24]
    problems = []

    # record decodes to the recon
    if prb.method == CANDIDATES[CAND_MOD][2] and step is None:
        step = _infer_step(x, prb.fields, prb.param)
        if step is None:
            problems.append("modulation record with no single step matching the input")
            step = 0
    try:
        method, param, fields, recon, end = decode_record(prb.record, 0, step or 0)
        if end != len(prb.record) or len(prb.record) != 1 + 3 * prb.width:
            problems.append(f"record length {len(prb.record)} for width {prb.width}")
        if (method, param) != (prb.method, prb.param):
            problems.append(f"record header {method}/{param}, result {prb.method}/{prb.param}")
        if fields != prb.fields:
            problems.append("record fields differ from the result fields")
        if recon != prb.recon:
            problems.append("decoded record differs from recon")
    except ValueError as error:
        problems.append(f"record does not decode: {error}")

    # energies and pass bits
    signal = sum(v * v for v in x)
    if prb.sig_energy != signal:
        problems.append(f"signal energy {prb.sig_energy}, expected {signal}")
    for slot in range(6):
        cand = slot + 1
        entry = prb.candidates.get(cand)
        if entry is not None:
            error = sum((a - b) ** 2 for a, b in zip(x, entry[3]))
            if error != prb.err_energy[slot]:
                problems.append(f"{ERR_NAMES[slot]} error energy {prb.err_energy[slot]},"
                                f" expected {error}")
        passes = (prb.err_energy[slot] << budget) <= signal
        if passes != bool((prb.pass_vec >> cand) & 1):
            problems.append(f"{ERR_NAMES[slot]} pass bit disagrees with its energies")

    # modulation passes only by exact reproduction
    if prb.pass_vec & 1:
        if not mask & 1:
            problems.append("modulation pass bit set with mask bit 0 clear")
        entry = prb.candidates.get(CAND_MOD)
        if entry is None or entry[3] != x:
            problems.append("modulation passes without reproducing the input")

    # BFP error at most half a mantissa LSB
    for cand in range(1, CAND_PASS):
        name, kind, _, _ = CANDIDATES[cand]
        entry = prb.candidates.get(cand)
        if kind != "bfp" or entry is None:
            continue
        exponent = entry[0]
        bound = (1 << exponent) >> 1
        worst = max(abs(a - b) for a, b in zip(x, entry[3]))
        if worst > bound:
            problems.append(f"{name} error {worst} over half an LSB at exponent {exponent}")

    # first allowed passing candidate, else passthrough
    allowed = prb.pass_vec & mask & 0x7F
    chosen = (allowed & -allowed).bit_length() - 1 if allowed else CAND_PASS
    if prb.cand != chosen:
        problems.append(f"candidate {prb.cand} chosen, first allowed passing is {chosen}")
    if chosen == CAND_PASS and prb.recon != x:
        problems.append("passthrough recon differs from the input")

    kind = CANDIDATES[prb.cand][1]
    category = {"mod": CAT_MOD, "bfp": CAT_BFP, "mu": CAT_MULAW}.get(
        kind, CAT_PASS if mask & 0x7F == 0 else CAT_FALLBACK)
    if prb.category != category:
        problems.append(f"category {prb.category}, expected {category}")
    return problems


def check_prb_invariants(x24, prb, mask, budget, step=None):
    """Raise AssertionError listing every broken invariant of one PRB."""
    problems = prb_problems(x24, prb, mask, budget, step)
    if problems:
        raise AssertionError("; ".join(problems))


# =============================================================================
# Inline check results
# =============================================================================

def split_check_res(value: int) -> tuple:
    """(pass bits, signal energy, six error energies) from the packed
    fhc_check_res_t value; the context fields above them are ignored."""
    value = int(value)
    err_energy = [(value >> (ERR_ENERGY_W * i)) & ((1 << ERR_ENERGY_W) - 1) for i in range(6)]
    value >>= ERR_ENERGY_W * 6
    sig_energy = value & ((1 << SIG_ENERGY_W) - 1)
    value >>= SIG_ENERGY_W
    return value & ((1 << PASS_W) - 1), sig_energy, err_energy


def compare_check_result(prb, pass_bits, sig_energy, err_energy) -> list:
    """Mismatches between an observed inline check result and the model."""
    problems = []
    if int(pass_bits) != prb.pass_vec:
        problems.append(f"pass bits 0x{int(pass_bits):02x}, expected 0x{prb.pass_vec:02x}")
    if int(sig_energy) != prb.sig_energy:
        problems.append(f"signal energy {int(sig_energy)}, expected {prb.sig_energy}")
    for slot, (seen, wanted) in enumerate(zip(err_energy, prb.err_energy)):
        if int(seen) != wanted:
            problems.append(f"{ERR_NAMES[slot]} error energy {int(seen)}, expected {wanted}")
    return problems
