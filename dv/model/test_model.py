# =============================================================================
# test_model.py : self-tests of the reference model
# =============================================================================

from fractions import Fraction
import math

import numpy as np
import pytest

from .fhc_model import (CAND_BFP8, CAND_MOD, CAND_MU8, CAND_PASS, CAT_BFP,
                        CAT_FALLBACK, CAT_MOD, CAT_MULAW, CAT_PASS, METHOD_BFP8,
                        METHOD_MODCOMP, METHOD_PASS, Descriptor, Engine,
                        ExpectedPacket, beat_components, bfp_encode, bfp_expand,
                        bfp_exponent, build_packet, compress_prb, decode_packet,
                        default_recip, modcomp_encode, modcomp_expand,
                        mulaw_encode, mulaw_expand, mulaw_shift, pack_fields,
                        rne_shift, section_header)
from .scoreboard import (check_prb_invariants, compare_check_result,
                         compare_packet, split_check_res)
from .traffic import (beats_for_section, extreme_prb, gaussian_prb, low_level_prb,
                      prb_to_beats, qam_prb, qam_prb_off_by_one, zero_prb)

BFP_WIDTHS = (8, 9, 12, 14)


@pytest.fixture
def rng():
    return np.random.default_rng(20240611)


def random_prb(rng):
    kind = int(rng.integers(0, 5))
    if kind == 0:
        return gaussian_prb(rng, float(rng.choice([30.0, 300.0, 3000.0, 12000.0])))
    if kind == 1:
        return low_level_prb(rng, int(rng.integers(1, 17)))
    if kind == 2:
        return extreme_prb(rng)
    if kind == 3:
        k = int(rng.integers(1, 6))
        return qam_prb(rng, k, int(rng.integers(1, 32767 // ((1 << k) - 1) + 1)))
    return zero_prb()


# =============================================================================
# Independent definitions
# =============================================================================

def brute_exponent(x, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    for e in range(16):
        if all(low <= round(Fraction(v, 1 << e)) <= high for v in x):
            return e
    raise AssertionError("no exponent fits")


def mulaw_grid(mantissa_bits):
    """Magnitude of every positive code, in code order, from the definition."""
    base = 2 ** (8 - mantissa_bits)
    values = []
    for segment in range(8):
        for mantissa in range(2 ** mantissa_bits):
            if segment == 0:
                values.append(mantissa * base)
            else:
                values.append((2 ** mantissa_bits + mantissa) * base * 2 ** (segment - 1))
    return np.array(values, dtype=np.int64)


def slow_mulaw_codes(mantissa_bits):
    """Code for every magnitude 0..32768: nearest grid value, ties to the even
    mantissa, saturating at the largest code."""
    grid = mulaw_grid(mantissa_bits)
    magnitudes = np.arange(0, 32769, dtype=np.int64)
    upper = np.searchsorted(grid, magnitudes)
    upper_clipped = np.minimum(upper, len(grid) - 1)
    lower = np.maximum(upper - 1, 0)
    exact = grid[upper_clipped] == magnitudes
    below = magnitudes - grid[lower]
    above = grid[upper_clipped] - magnitudes
    chosen = np.where(below < above, lower, upper_clipped)
    tie = (below == above) & ~exact
    even_upper = (upper_clipped & ((1 << mantissa_bits) - 1)) % 2 == 0
    chosen = np.where(tie, np.where(even_upper, upper_clipped, lower), chosen)
    chosen = np.where(exact, upper_clipped, chosen)
    chosen = np.where(upper >= len(grid), len(grid) - 1, chosen)
    return chosen


# =============================================================================
# Block floating point
# =============================================================================

def test_rne_shift_matches_fraction_rounding(rng):
    for v in list(range(-40, 41)) + [int(t) for t in rng.integers(-40000, 40000, 2000)]:
        for e in range(0, 11):
            assert rne_shift(v, e) == round(Fraction(v, 1 << e)), (v, e)


def test_bfp_exponent_matches_brute_force(rng):
    prbs = [random_prb(rng) for _ in range(400)]
    prbs += [extreme_prb(rng) for _ in range(200)]
    for x in prbs:
        for width in BFP_WIDTHS:
            assert bfp_exponent(x, width) == brute_exponent(x, width), (x, width)


def test_bfp_exponent_edges():
    negative_peak = [-257] * 12 + [2] * 12
    assert bfp_exponent(negative_peak, 8) == 1
    assert bfp_encode(negative_peak, 8)[1][:1] == [-128]

    assert bfp_exponent([-32768] * 24, 8) == 8
    assert bfp_exponent([-32768] * 24, 14) == 2

    e, mantissas = bfp_encode([32767] * 24, 8)
    assert e == 9
    assert mantissas == [64] * 24
    assert bfp_expand(mantissas, e) == [32767] * 24

    assert bfp_exponent(zero_prb(), 8) == 0
    assert bfp_exponent([127] + [0] * 23, 8) == 0
    assert bfp_exponent([128] + [0] * 23, 8) == 1
    assert bfp_exponent([-128] + [0] * 23, 8) == 0
    assert bfp_exponent([-129] + [0] * 23, 8) == 1
    # 255 / 2 = 127.5 rounds to 128, so the carry needs e = 2
    assert bfp_exponent([255] + [0] * 23, 8) == 2
    assert bfp_exponent([253] + [0] * 23, 8) == 1


def test_bfp_error_within_half_lsb(rng):
    for _ in range(500):
        x = random_prb(rng)
        for width in BFP_WIDTHS:
            e, mantissas = bfp_encode(x, width)
            assert e <= 9
            assert all(-(1 << (width - 1)) <= m < (1 << (width - 1)) for m in mantissas)
            recon = bfp_expand(mantissas, e)
            bound = Fraction(1 << e, 2) if e else 0
            assert all(abs(a - b) <= bound for a, b in zip(x, recon)), (x, width)


# =============================================================================
# Mu-law
# =============================================================================

@pytest.mark.parametrize("code_bits,mantissa_bits", [(8, 4), (10, 6)])
def test_mulaw_encode_every_value(code_bits, mantissa_bits):
    expected_magnitude = slow_mulaw_codes(mantissa_bits)
    values = list(range(-32768, 32768))
    codes = mulaw_encode(values, code_bits)
    sign_bit = 1 << (mantissa_bits + 3)
    for y, code in zip(values, codes):
        wanted = int(expected_magnitude[abs(y)]) | (sign_bit if y < 0 else 0)
        assert code == wanted, (y, code, wanted)


@pytest.mark.parametrize("code_bits,mantissa_bits,largest", [(8, 4, 31744), (10, 6, 32512)])
def test_mulaw_largest_code(code_bits, mantissa_bits, largest):
    assert int(mulaw_grid(mantissa_bits)[-1]) == largest
    top_code = (1 << (mantissa_bits + 3)) - 1
    assert mulaw_encode([32767, -32768], code_bits) == [top_code, top_code | (1 << (mantissa_bits + 3))]
    assert mulaw_expand([top_code], 0, code_bits) == [largest]


@pytest.mark.parametrize("code_bits,mantissa_bits", [(8, 4), (10, 6)])
def test_mulaw_expand_rounds_away_from_zero(rng, code_bits, mantissa_bits):
    grid = mulaw_grid(mantissa_bits)
    sign_bit = 1 << (mantissa_bits + 3)
    for shift in range(16):
        for code in range(len(grid)):
            v = int(grid[code])
            wanted = math.floor(Fraction(v, 1 << shift) + Fraction(1, 2))
            assert mulaw_expand([code], shift, code_bits) == [wanted]
            assert mulaw_expand([code | sign_bit], shift, code_bits) == [-wanted]


def test_mulaw_width_arguments(rng):
    y = [int(v) for v in rng.integers(-32768, 32768, 200)]
    assert mulaw_encode(y, 4) == mulaw_encode(y, 8)
    assert mulaw_encode(y, 6) == mulaw_encode(y, 10)
    assert mulaw_expand(mulaw_encode(y, 10), 3, 6) == mulaw_expand(mulaw_encode(y, 10), 3, 10)


def test_mulaw_shift_definition(rng):
    assert mulaw_shift(zero_prb()) == 15
    assert mulaw_shift([-1] * 24) == 15
    assert mulaw_shift([1] + [0] * 23) == 14
    assert mulaw_shift([-2] + [0] * 23) == 14
    assert mulaw_shift([-32768] + [0] * 23) == 0
    assert mulaw_shift([16384] + [0] * 23) == 0
    assert mulaw_shift([-16384] + [0] * 23) == 1
    for _ in range(500):
        x = random_prb(rng)
        s = mulaw_shift(x)
        assert all(-32768 <= v * (1 << s) <= 32767 for v in x)
        if s > 0:
            assert not all(-32768 <= v * (1 << (s + 1)) <= 32767 for v in x) or not any(x)


# =============================================================================
# Modulation compression
# =============================================================================

def test_modcomp_every_point_of_every_step():
    for step in range(1, 32767 // 31 + 1):
        recip = default_recip(step)
        assert recip == round(Fraction(65536, step))
        for o in range(-31, 32, 2):
            x = o * step
            accepted, indices = modcomp_encode([x] * 24, 5, step, recip)
            assert accepted and indices[0] == (o + 31) // 2, (step, o)
            for delta in (-1, 1):
                rejected, _ = modcomp_encode([x + delta] * 24, 5, step, recip)
                assert not rejected, (step, o, delta)


def test_modcomp_qam_accepted_and_off_by_one_rejected(rng):
    for k in range(1, 6):
        for _ in range(200):
            step = int(rng.integers(1, 32767 // ((1 << k) - 1) + 1))
            recip = default_recip(step)
            x = qam_prb(rng, k, step)
            accepted, indices = modcomp_encode(x, k, step, recip)
            assert accepted
            assert all(0 <= i < (1 << k) for i in indices)
            assert modcomp_expand(indices, k, step) == x
            accepted, _ = modcomp_encode(qam_prb_off_by_one(rng, k, step), k, step, recip)
            assert not accepted


def test_modcomp_rejections():
    # point beyond the constellation, even index, zero, wrong reciprocal
    assert not modcomp_encode([3 * 100] * 24, 1, 100, default_recip(100))[0]
    assert modcomp_encode([3 * 100] * 24, 2, 100, default_recip(100))[0]
    assert not modcomp_encode([200] * 24, 3, 100, default_recip(100))[0]
    assert not modcomp_encode(zero_prb(), 3, 100, default_recip(100))[0]
    assert not modcomp_encode([100] * 24, 3, 100, default_recip(100) * 3)[0]
    assert not modcomp_encode([100] * 24, 0, 100, default_recip(100))[0]
    assert not modcomp_encode([100] * 24, 3, 0, 0)[0]
    # step 1 is 65536 and the largest points fit
    assert modcomp_encode([-31, 31] * 12, 5, 1, 65536)[0]


# =============================================================================
# Selection and records
# =============================================================================

def test_negative_peak_selects_bfp8_at_exponent_one():
    x = [-257] * 12 + [2] * 12
    result = compress_prb(x, 0b0001010, 0, 0, 0, 15)
    assert result.cand == CAND_BFP8
    assert (result.method, result.param) == (METHOD_BFP8, 1)
    assert result.err_energy[0] == 12
    check_prb_invariants(x, result, 0b0001010, 15)


def test_selection_categories(rng):
    zero = compress_prb(zero_prb(), 0x7F, 2, 100, default_recip(100), 12)
    assert zero.cand == CAND_BFP8 and zero.param == 0 and zero.category == CAT_BFP
    assert zero.pass_vec == 0x7E

    only_mod = compress_prb(zero_prb(), 0x01, 2, 100, default_recip(100), 12)
    assert only_mod.cand == CAND_PASS and only_mod.category == CAT_FALLBACK

    x = qam_prb(rng, 4, 1000)
    qam = compress_prb(x, 0x7F, 4, 1000, default_recip(1000), 31)
    assert qam.cand == CAND_MOD and qam.category == CAT_MOD
    assert qam.method == METHOD_MODCOMP and qam.param == 4 and len(qam.record) == 13
    assert qam.recon == x

    masked = compress_prb(x, 0x7E, 4, 1000, default_recip(1000), 0)
    assert masked.pass_vec & 1 == 0 and masked.cand != CAND_MOD

    bare = compress_prb(x, 0, 4, 1000, default_recip(1000), 0)
    assert bare.cand == CAND_PASS and bare.category == CAT_PASS
    assert bare.method == METHOD_PASS and bare.param == 0 and len(bare.record) == 49

    noisy = gaussian_prb(rng, 8000.0)
    mu_only = compress_prb(noisy, 1 << CAND_MU8, 0, 0, 0, 0)
    assert mu_only.cand == CAND_MU8 and mu_only.category == CAT_MULAW
    strict = compress_prb(noisy, 0x7E, 0, 0, 0, 31)
    assert strict.cand == CAND_PASS and strict.category == CAT_FALLBACK


def test_prb_invariants_random(rng):
    for _ in range(600):
        x = random_prb(rng)
        mask = int(rng.integers(0, 128))
        budget = int(rng.integers(0, 32))
        k = int(rng.integers(1, 6))
        step = int(rng.integers(1, 32767 // ((1 << k) - 1) + 1))
        if rng.random() < 0.3:
            x = qam_prb(rng, k, step)
        result = compress_prb(x, mask, k, step, default_recip(step), budget)
        check_prb_invariants(x, result, mask, budget, step)
        assert len(result.record) == 1 + 3 * result.width


def test_invariant_checker_catches_a_wrong_choice(rng):
    x = gaussian_prb(rng, 2000.0)
    result = compress_prb(x, 0x7E, 0, 0, 0, 4)
    result.cand = CAND_PASS
    with pytest.raises(AssertionError):
        check_prb_invariants(x, result, 0x7E, 4)


def test_field_packing_msb_first():
    assert pack_fields([1] + [0] * 23, 9) == bytes([0x00, 0x80]) + bytes(25)
    assert pack_fields([0x1FF] * 24, 9) == bytes([0xFF] * 27)
    assert pack_fields([0] * 23 + [1], 14) == bytes(41) + bytes([0x01])
    assert pack_fields([-1 & 0xFF] + [0] * 23, 8)[0] == 0xFF


def test_section_header_layout():
    header = section_header(0xA, 0x155, 0x0AA, 0x2AA, 0x1234)
    value = int.from_bytes(header, "big")
    assert len(header) == 6
    assert value >> 44 == 0xA
    assert (value >> 35) & 0x1FF == 0x155
    assert (value >> 26) & 0x1FF == 0x0AA
    assert (value >> 16) & 0x3FF == 0x2AA
    assert value & 0xFFFF == 0x1234
    assert header[-2:] == bytes([0x12, 0x34])


def test_descriptor_pack_layout():
    d = Descriptor(stream=5, start_prb=270, prb_count=3, mask=0x41, qam_bits=4,
                   step=0xBEEF, recip=0x1ABCD, tag=0xC)
    v = d.pack()
    assert v & 0xF == 5
    assert (v >> 4) & 0x1FF == 270
    assert (v >> 13) & 0x1FF == 3
    assert (v >> 22) & 0x7F == 0x41
    assert (v >> 29) & 0x7 == 4
    assert (v >> 32) & 0xFFFF == 0xBEEF
    assert (v >> 48) & 0xF == 0xC
    assert (v >> 64) & 0x1FFFF == 0x1ABCD
    assert v < 1 << 81
    assert Descriptor.unpack(v | (0xFFF << 52) | (0x7FFF << 81)) == d


def test_decode_packet_reproduces_recon(rng):
    for _ in range(60):
        k = int(rng.integers(1, 6))
        step = int(rng.integers(1, 32767 // ((1 << k) - 1) + 1))
        count = int(rng.integers(1, 9))
        desc = Descriptor(stream=int(rng.integers(0, 16)), start_prb=int(rng.integers(0, 200)),
                          prb_count=count, mask=int(rng.integers(0, 128)), qam_bits=k,
                          step=step, recip=default_recip(step))
        prbs = [qam_prb(rng, k, step) if rng.random() < 0.4 else random_prb(rng)
                for _ in range(count)]
        packet = build_packet(desc, int(rng.integers(0, 1024)), int(rng.integers(0, 32)), prbs)
        header, decoded = decode_packet(packet.data)
        assert header == {"stream": desc.stream, "start_prb": desc.start_prb,
                          "prb_count": count, "seq": packet.seq, "step": step}
        assert [(m, p) for m, p, _ in decoded] == [(r.method, r.param) for r in packet.prbs]
        assert [r for _, _, r in decoded] == [r.recon for r in packet.prbs]


def test_two_steps_decode_from_bytes_alone(rng):
    first = Descriptor(stream=2, start_prb=0, prb_count=1, mask=1, qam_bits=2,
                       step=2048, recip=default_recip(2048))
    second = Descriptor(stream=2, start_prb=0, prb_count=1, mask=1, qam_bits=2,
                        step=1500, recip=default_recip(1500))
    x_first = [3 * 2048] * 24
    x_second = [3 * 1500] * 24
    packet_first = build_packet(first, 0, 12, [x_first])
    packet_second = build_packet(second, 0, 12, [x_second])
    assert packet_first.data[6:] == packet_second.data[6:]
    assert decode_packet(packet_first.data)[1][0][2] == x_first
    assert decode_packet(packet_second.data)[1][0][2] == x_second


def test_decode_packet_rejects_bad_lengths(rng):
    desc = Descriptor(stream=1, start_prb=0, prb_count=2)
    packet = build_packet(desc, 0, 12, [gaussian_prb(rng, 500.0) for _ in range(2)])
    with pytest.raises(ValueError):
        decode_packet(packet.data[:-1])
    with pytest.raises(ValueError):
        decode_packet(packet.data + b"\x00")


# =============================================================================
# Scoreboard
# =============================================================================

def test_compare_packet_locates_differences(rng):
    desc = Descriptor(stream=3, start_prb=10, prb_count=3)
    packet = build_packet(desc, 7, 12, [gaussian_prb(rng, 900.0) for _ in range(3)])
    assert compare_packet(packet, packet.data) == []

    offset = 6 + len(packet.prbs[0].record) + 5
    corrupted = bytearray(packet.data)
    corrupted[offset] ^= 0x10
    problems = compare_packet(packet, bytes(corrupted))
    assert problems and f"byte {offset}" in problems[0] and "PRB 1" in problems[0]

    corrupted = bytearray(packet.data)
    corrupted[2] ^= 0x01
    problems = compare_packet(packet, bytes(corrupted))
    assert "section header" in problems[0]

    assert compare_packet(packet, packet.data[:-3])


def test_check_result_helpers(rng):
    x = gaussian_prb(rng, 1500.0)
    result = compress_prb(x, 0x7F, 0, 0, 0, 10)
    packed = 0
    for slot, energy in enumerate(result.err_energy):
        packed |= energy << (36 * slot)
    packed |= result.sig_energy << 216
    packed |= result.pass_vec << 251
    packed |= 0x5A5A << 258
    pass_bits, signal, errors = split_check_res(packed)
    assert compare_check_result(result, pass_bits, signal, errors) == []
    errors[3] += 1
    assert compare_check_result(result, pass_bits, signal, errors)


# =============================================================================
# Traffic
# =============================================================================

def test_beats_carry_components_in_order(rng):
    x = extreme_prb(rng)
    beat_a, beat_b = prb_to_beats(x)
    assert beat_components(beat_a) + beat_components(beat_b) == x
    assert beat_a & 0xFFFF == x[0] & 0xFFFF
    assert (beat_b >> 176) & 0xFFFF == x[23] & 0xFFFF
    beats = beats_for_section([x, zero_prb()], tag=9)
    assert [b[1] for b in beats] == [0x13, 0, 0, 0]
    assert [b[2] for b in beats] == [0, 0, 0, 1]
    assert all(b[1] == 0 for b in beats_for_section([x]))
    assert all(-32768 <= v <= 32767 for v in gaussian_prb(rng, 30000.0))


# =============================================================================
# Engine
# =============================================================================

def make_desc(stream, count, tag, **fields):
    return Descriptor(stream=stream, start_prb=fields.pop("start_prb", 0), prb_count=count,
                      tag=tag, **fields)


def send(engine, prbs, tag, cut=None, mark=True, last=True):
    """Push a section's beats; cut keeps only the first beats, last=False
    drops the final TLAST."""
    beats = beats_for_section(prbs, tag=tag if mark else None)
    if cut is not None:
        beats = beats[:cut]
        if beats and last:
            beats[-1] = (beats[-1][0], beats[-1][1], 1)
    if not last and beats:
        beats[-1] = (beats[-1][0], beats[-1][1], 0)
    for beat in beats:
        engine.push_beat(*beat)


def errors_only(engine, **wanted):
    expected = {name: 0 for name in engine.errors}
    expected.update(wanted)
    assert engine.errors == expected


def expected(desc, seq, prbs, budget=12):
    return build_packet(desc, seq, budget, prbs).data


def test_engine_normal_sections(rng):
    engine = Engine()
    prbs = [[gaussian_prb(rng, 700.0) for _ in range(n)] for n in (2, 1, 3)]
    descs = [make_desc(3, 2, 0), make_desc(3, 1, 1), make_desc(4, 3, 2, start_prb=270)]
    for d in descs:
        engine.push_descriptor(d.pack())
    for tag, section in enumerate(prbs):
        send(engine, section, tag)
    assert [p.data for p in engine.packets] == [
        expected(descs[0], 0, prbs[0]), expected(descs[1], 1, prbs[1]),
        expected(descs[2], 0, prbs[2])]
    assert sum(engine.stats[3]) == 3 and sum(engine.stats[4]) == 3
    errors_only(engine)
    assert engine.pending_prbs() == 0 and engine.idle()


def test_engine_count_zero_dropped(rng):
    engine = Engine()
    x = [gaussian_prb(rng, 500.0)]
    engine.push_descriptor(make_desc(1, 0, 5).pack())
    engine.push_descriptor(make_desc(1, 1, 0).pack())
    send(engine, x, 0)
    assert [p.data for p in engine.packets] == [expected(make_desc(1, 1, 0), 0, x)]
    errors_only(engine, invalid=1)


@pytest.mark.parametrize("fields", [
    {"start_prb": 272, "prb_count": 2},
    {"prb_count": 1, "mask": 1, "qam_bits": 0, "step": 100},
    {"prb_count": 1, "mask": 1, "qam_bits": 6, "step": 100},
    {"prb_count": 1, "mask": 1, "qam_bits": 2, "step": 0},
])
def test_engine_invalid_descriptor(rng, fields):
    engine = Engine()
    count = fields.pop("prb_count")
    bad = make_desc(6, count, 0, **fields)
    good = make_desc(6, 1, 1)
    engine.push_descriptor(bad.pack())
    engine.push_descriptor(good.pack())
    send(engine, [gaussian_prb(rng, 500.0) for _ in range(count)], 0)
    x = [gaussian_prb(rng, 500.0)]
    send(engine, x, 1)
    assert [p.data for p in engine.packets] == [expected(good, 0, x)]
    errors_only(engine, invalid=1)


def test_engine_mask_clear_ignores_qam_fields(rng):
    engine = Engine()
    desc = make_desc(6, 1, 0, start_prb=272, qam_bits=7, step=0)
    engine.push_descriptor(desc.pack())
    x = [gaussian_prb(rng, 500.0)]
    send(engine, x, 0)
    assert [p.data for p in engine.packets] == [expected(desc, 0, x)]
    errors_only(engine)


def test_engine_invalid_discard_ends_at_marked_beat(rng):
    engine = Engine()
    engine.push_descriptor(make_desc(2, 2, 0, start_prb=272).pack())
    engine.push_descriptor(make_desc(2, 1, 1).pack())
    send(engine, [zero_prb()] * 2, 0, last=False)
    x = [gaussian_prb(rng, 500.0)]
    send(engine, x, 1)
    assert [p.data for p in engine.packets] == [expected(make_desc(2, 1, 1), 0, x)]
    errors_only(engine, invalid=1)


def test_engine_disabled_stream_and_budget_at_start(rng):
    engine = Engine()
    engine.set_stream(9, False, 12)
    for tag in range(3):
        engine.push_descriptor(make_desc(9, 2, tag).pack())
    send(engine, [gaussian_prb(rng, 500.0)] * 2, 0)
    errors_only(engine, disabled=1)
    assert engine.packets == []

    engine.set_stream(9, True, 3)
    prbs = [gaussian_prb(rng, 5000.0) for _ in range(2)]
    send(engine, prbs, 1, cut=1, last=False)
    engine.set_stream(9, True, 25)
    beats = beats_for_section(prbs)[1:]
    for beat in beats:
        engine.push_beat(*beat)
    prbs2 = [gaussian_prb(rng, 5000.0) for _ in range(2)]
    send(engine, prbs2, 2)
    assert [p.data for p in engine.packets] == [
        expected(make_desc(9, 2, 1), 0, prbs, budget=3),
        expected(make_desc(9, 2, 2), 1, prbs2, budget=25)]
    assert [p.budget for p in engine.packets] == [3, 25]
    errors_only(engine, disabled=1)


def test_engine_tlast_early(rng):
    engine = Engine()
    desc = make_desc(0, 3, 0)
    engine.push_descriptor(desc.pack())
    prbs = [gaussian_prb(rng, 500.0) for _ in range(2)]
    send(engine, prbs, 0)
    assert [p.data for p in engine.packets] == [expected(desc, 0, prbs + [zero_prb()])]
    assert engine.packets[0].short
    errors_only(engine, short=1)


def test_engine_tlast_on_beat_a(rng):
    engine = Engine()
    desc = make_desc(0, 2, 0)
    engine.push_descriptor(desc.pack())
    prbs = [gaussian_prb(rng, 500.0) for _ in range(2)]
    send(engine, prbs, 0, cut=3)
    filled = [prbs[0], prbs[1][:12] + [0] * 12]
    assert [p.data for p in engine.packets] == [expected(desc, 0, filled)]
    errors_only(engine, short=1)


def test_engine_marked_beat_inside_section(rng):
    engine = Engine()
    first, second = make_desc(1, 3, 4), make_desc(2, 1, 5)
    engine.push_descriptor(first.pack())
    engine.push_descriptor(second.pack())
    prbs = [gaussian_prb(rng, 500.0) for _ in range(3)]
    send(engine, prbs, 4, cut=3, last=False)
    assert engine.pending_prbs() == 2
    x = [gaussian_prb(rng, 500.0)]
    send(engine, x, 5)
    filled = [prbs[0], prbs[1][:12] + [0] * 12, zero_prb()]
    assert [p.data for p in engine.packets] == [expected(first, 0, filled), expected(second, 0, x)]
    errors_only(engine, short=1)


def test_engine_tlast_missing(rng):
    engine = Engine()
    first, second = make_desc(1, 1, 0), make_desc(1, 1, 1)
    engine.push_descriptor(first.pack())
    engine.push_descriptor(second.pack())
    prbs = [gaussian_prb(rng, 500.0) for _ in range(3)]
    send(engine, prbs, 0)
    assert len(engine.packets) == 1
    x = [gaussian_prb(rng, 500.0)]
    send(engine, x, 1)
    assert [p.data for p in engine.packets] == [expected(first, 0, prbs[:1]), expected(second, 1, x)]
    errors_only(engine, long=1)


def test_engine_tlast_missing_then_marked_beat(rng):
    engine = Engine()
    first, second = make_desc(1, 1, 0), make_desc(1, 1, 1)
    engine.push_descriptor(first.pack())
    engine.push_descriptor(second.pack())
    x0, x1 = [gaussian_prb(rng, 500.0)], [gaussian_prb(rng, 500.0)]
    send(engine, x0, 0, last=False)
    errors_only(engine, long=1)
    send(engine, x1, 1)
    assert [p.data for p in engine.packets] == [expected(first, 0, x0), expected(second, 1, x1)]
    errors_only(engine, long=1)


def test_engine_unmarked_beats(rng):
    engine = Engine()
    send(engine, [gaussian_prb(rng, 500.0)] * 2, 0, mark=False)
    errors_only(engine, unmarked=4)
    desc = make_desc(0, 1, 0)
    engine.push_descriptor(desc.pack())
    x = [zero_prb()]
    send(engine, x, 0)
    engine.push_beat(0, 0, 1)
    assert [p.data for p in engine.packets] == [expected(desc, 0, x)]
    errors_only(engine, unmarked=5)


def test_engine_marked_beat_waits_for_descriptor(rng):
    engine = Engine()
    x = [gaussian_prb(rng, 500.0) for _ in range(2)]
    send(engine, x, 3)
    assert engine.packets == [] and engine.waiting_beats() == 4
    desc = make_desc(8, 2, 3)
    engine.push_descriptor(desc.pack())
    assert [p.data for p in engine.packets] == [expected(desc, 0, x)]
    errors_only(engine)


def test_engine_tag_behind_drops_orphan_descriptor(rng):
    engine = Engine()
    descs = [make_desc(s, 1, tag) for s, tag in ((0, 14), (1, 15), (2, 0))]
    for d in descs:
        engine.push_descriptor(d.pack())
    x = [gaussian_prb(rng, 500.0)]
    send(engine, x, 0)
    assert [p.data for p in engine.packets] == [expected(descs[2], 0, x)]
    errors_only(engine, orphan_desc=2)


def test_engine_tag_ahead_discards_orphan_section(rng):
    engine = Engine()
    desc = make_desc(5, 1, 2)
    engine.push_descriptor(desc.pack())
    send(engine, [gaussian_prb(rng, 500.0)] * 2, 1)
    errors_only(engine, orphan_sec=1)
    assert engine.queued_descriptors() == 1
    x = [gaussian_prb(rng, 500.0)]
    send(engine, x, 2)
    assert [p.data for p in engine.packets] == [expected(desc, 0, x)]
    errors_only(engine, orphan_sec=1)


def test_engine_lost_mark_loses_only_its_section(rng):
    engine = Engine()
    descs = [make_desc(7, 2, tag) for tag in (1, 2, 3)]
    for d in descs:
        engine.push_descriptor(d.pack())
    sections = [[gaussian_prb(rng, 500.0) for _ in range(2)] for _ in range(3)]
    send(engine, sections[0], 1, mark=False)
    send(engine, sections[1], 2)
    send(engine, sections[2], 3)
    assert [p.data for p in engine.packets] == [
        expected(descs[1], 0, sections[1]), expected(descs[2], 1, sections[2])]
    errors_only(engine, unmarked=4, orphan_desc=1)


def test_engine_reset_with_queued_descriptors(rng):
    engine = Engine()
    engine.set_stream(4, False, 5)
    engine.set_global_enable(True)
    for tag in range(3):
        engine.push_descriptor(make_desc(3, 2, tag).pack())
    send(engine, [gaussian_prb(rng, 500.0)] * 2, 0)
    send(engine, [gaussian_prb(rng, 500.0)] * 2, 1, cut=2, last=False)
    assert len(engine.packets) == 1 and engine.pending_prbs() == 1

    engine.reset()
    assert engine.packets == [] and engine.queued_descriptors() == 0
    assert engine.pending_prbs() == 0 and engine.seq == [0] * 16
    assert engine.stream_enable[4] and engine.stream_budget[4] == 12
    errors_only(engine)

    # the master resumes in mid-section
    engine.push_beat(prb_to_beats(zero_prb())[0], 0, 0)
    engine.push_beat(prb_to_beats(zero_prb())[1], 0, 1)
    errors_only(engine, unmarked=2)
    desc = make_desc(3, 1, 6)
    engine.push_descriptor(desc.pack())
    x = [gaussian_prb(rng, 500.0)]
    send(engine, x, 6)
    assert [p.data for p in engine.packets] == [expected(desc, 0, x)]
    assert engine.packets[0].epoch == 1 and len(engine.all_packets) == 2


@pytest.mark.parametrize("lost", range(1, 11))
def test_engine_reset_window(rng, lost):
    """Sections whose descriptors a reset discarded: up to 8 lost descriptors
    lose only their own sections, while 9 or more make the first marked beat
    drop the later descriptors as orphans."""
    engine = Engine()
    engine.push_descriptor(make_desc(0, 1, 4).pack())
    engine.reset()
    total = lost + 4
    descs = [make_desc(n % 16, 1, (5 + n) % 16, start_prb=n) for n in range(total)]
    sections = [[gaussian_prb(rng, 500.0)] for _ in range(total)]
    for desc in descs[lost:]:
        engine.push_descriptor(desc.pack())
    for desc, prbs in zip(descs, sections):
        send(engine, prbs, desc.tag)

    if lost <= 8:
        assert [p.data for p in engine.packets] == [
            expected(descs[n], 0, sections[n]) for n in range(lost, total)]
        errors_only(engine, orphan_sec=lost)
    else:
        assert engine.packets == [] and engine.waiting_beats() == 2 * total
        errors_only(engine, orphan_desc=4)


def test_engine_global_enable(rng):
    engine = Engine()
    first, second = make_desc(0, 2, 0), make_desc(0, 1, 1)
    engine.push_descriptor(first.pack())
    engine.push_descriptor(second.pack())
    prbs = [gaussian_prb(rng, 500.0) for _ in range(2)]
    beats = beats_for_section(prbs, tag=0)
    engine.push_beat(*beats[0])
    engine.set_global_enable(False)
    for beat in beats[1:]:
        engine.push_beat(*beat)
    assert len(engine.packets) == 1
    x = [gaussian_prb(rng, 500.0)]
    send(engine, x, 1)
    assert len(engine.packets) == 1 and engine.waiting_beats() == 2
    engine.set_global_enable(True)
    assert [p.data for p in engine.packets] == [expected(first, 0, prbs), expected(second, 1, x)]
    errors_only(engine)


def test_engine_sequence_wraps():
    engine = Engine()
    for number in range(1026):
        engine.push_descriptor(make_desc(11, 1, number % 16).pack())
        send(engine, [zero_prb()], number % 16)
    assert [p.seq for p in engine.packets[1022:]] == [1022, 1023, 0, 1]
    assert engine.stats[11][CAT_PASS] == 1026


def test_engine_statistics(rng):
    engine = Engine()
    engine.set_stream(2, True, 0)
    descs = [make_desc(2, 1, 0, mask=1, qam_bits=3, step=700, recip=default_recip(700)),
             make_desc(2, 1, 1),
             make_desc(2, 1, 2, mask=1, qam_bits=3, step=700, recip=default_recip(700)),
             make_desc(2, 1, 3, mask=1 << CAND_MU8)]
    prbs = [qam_prb(rng, 3, 700), gaussian_prb(rng, 900.0),
            qam_prb_off_by_one(rng, 3, 700), gaussian_prb(rng, 9000.0)]
    for tag, (d, x) in enumerate(zip(descs, prbs)):
        engine.push_descriptor(d.pack())
        send(engine, [x], tag)
    assert engine.stats[2] == [1, 0, 1, 1, 1]
    engine.stats_clear()
    assert engine.stats[2] == [0] * 5


@pytest.mark.parametrize("distance", range(1, 16))
def test_engine_every_tag_distance(rng, distance):
    engine = Engine()
    head = make_desc(12, 1, 9)
    engine.push_descriptor(head.pack())
    x = [gaussian_prb(rng, 500.0)]
    send(engine, x, (9 + distance) % 16)
    if distance < 8:
        errors_only(engine, orphan_desc=1)
        assert engine.queued_descriptors() == 0 and engine.waiting_beats() == 2
    else:
        errors_only(engine, orphan_sec=1)
        assert engine.queued_descriptors() == 1 and engine.waiting_beats() == 0
    assert engine.packets == []


def test_engine_random_clean_traffic(rng):
    engine = Engine()
    budgets = [int(b) for b in rng.integers(0, 32, 16)]
    for stream, budget in enumerate(budgets):
        engine.set_stream(stream, True, budget)
    wanted = []
    seq = [0] * 16
    queued = []
    for number in range(120):
        stream = int(rng.integers(0, 16))
        count = int(rng.integers(1, 5))
        k = int(rng.integers(1, 6))
        step = int(rng.integers(1, 32767 // ((1 << k) - 1) + 1))
        desc = make_desc(stream, count, number % 16, start_prb=int(rng.integers(0, 270)),
                         mask=int(rng.integers(0, 128)), qam_bits=k, step=step,
                         recip=default_recip(step))
        prbs = [qam_prb(rng, k, step) if rng.random() < 0.3 else random_prb(rng)
                for _ in range(count)]
        wanted.append(build_packet(desc, seq[stream], budgets[stream], prbs).data)
        seq[stream] = (seq[stream] + 1) % 1024
        queued.append((desc, prbs, number % 16))

    # descriptors run up to eight ahead of their sections
    sent = 0
    for number, (_, prbs, tag) in enumerate(queued):
        while sent < len(queued) and sent <= number + int(rng.integers(0, 8)):
            engine.push_descriptor(queued[sent][0].pack())
            sent += 1
        send(engine, prbs, tag)
    while sent < len(queued):
        engine.push_descriptor(queued[sent][0].pack())
        sent += 1
    assert [p.data for p in engine.packets] == wanted
    errors_only(engine)
    assert sum(map(sum, engine.stats)) == sum(len(q[1]) for q in queued)
