# =============================================================================
# test_ru_dl_model.py : self-tests of the RU downlink model
# =============================================================================

from fractions import Fraction

import numpy as np
import pytest

from .fhc_model import (CAND_MOD, CAND_PASS, CANDIDATES, Descriptor, build_packet,
                        compress_prb, default_recip, mulaw_expand, pack_fields)
from .ru_dl_model import (CTRL, CTRL_RW_MASK, DL_COUNTERS, IRQ_ENABLE, METHOD_BFP8,
                          METHOD_BFP14, METHOD_MOD, METHOD_MULAW10,
                          METHOD_PASS, PRB_COMPS, DlBeat, RuConfig, RuDownlink,
                          compare_beats, config_value, ctrl_reset, expand_record,
                          field_width, is_mapped, keep_count, latencies, method_counter,
                          mulaw_decode, record_bytes, reset_values, section_header_bytes,
                          split_beats, unpack_dl_user, write_result)
from .traffic import (extreme_prb, gaussian_prb, low_level_prb, qam_prb,
                      qam_prb_off_by_one, zero_prb)

MASKS = (0x7F, 0x7E, 0x02, 0x04, 0x08, 0x10, 0x20, 0x40, 0x0A, 0x14, 0x60, 0x00, 0x01)


@pytest.fixture
def rng():
    return np.random.default_rng(20260301)


def qam_step(rng, k):
    top = 32767 // ((1 << k) - 1)
    return int(rng.choice([1, 2, 3, top, top - 1, int(rng.integers(1, top + 1))]))


def class_prb(rng, kind, k, step):
    if kind == "qam":
        return qam_prb(rng, k, step)
    if kind == "qam_off":
        return qam_prb_off_by_one(rng, k, step)
    if kind == "gauss":
        return gaussian_prb(rng, float(rng.choice([30.0, 300.0, 3000.0, 12000.0])))
    if kind == "low":
        return low_level_prb(rng, int(rng.integers(1, 17)))
    if kind == "zero":
        return zero_prb()
    return extreme_prb(rng)


CLASSES = ("qam", "qam_off", "gauss", "low", "zero", "extreme")


def events(model):
    """Counter events other than the method counts, sorted by name."""
    return sorted(name for _, name in model.events if not name.startswith("dl_method"))


def packet_of(stream, start, records, seq=0, step=0, count=None):
    count = len(records) if count is None else count
    return section_header_bytes(stream, start, count, seq, step) + b"".join(records)


def feed_packet(model, data, cuts=None, cycle=0):
    for number, (tdata, tkeep, tlast) in enumerate(split_beats(data, cuts)):
        model.push_beat(tdata, tkeep, tlast, cycle + number)
    return model


def pass_record(comps):
    return record_bytes(METHOD_PASS, 0, [c & 0xFFFF for c in comps])


# =============================================================================
# Expansion against the engine's inline result
# =============================================================================

@pytest.mark.parametrize("kind", CLASSES)
def test_every_candidate_matches_engine(rng, kind):
    """Every candidate the engine builds, chosen or not, expands here to the
    engine's inline result."""
    checked = {}
    for _ in range(400):
        k = int(rng.integers(1, 6))
        step = qam_step(rng, k)
        x = class_prb(rng, kind, k, step)
        result = compress_prb(x, 0x7F, k, step, default_recip(step),
                              int(rng.integers(0, 32)))
        for cand, (param, width, fields, recon, _) in result.candidates.items():
            if recon is None:
                continue
            method = CANDIDATES[cand][2]
            record = bytes([(method << 4) | param]) + pack_fields(fields, width)
            assert field_width(record[0], step) == width
            comps, saturated = expand_record(record[0], record[1:], step)
            assert comps == list(recon), (kind, CANDIDATES[cand][0], x)
            assert not saturated
            checked[cand] = checked.get(cand, 0) + 1
    for cand in range(CAND_MOD + 1, CAND_PASS + 1):
        assert checked.get(cand, 0) == 400
    if kind == "qam":
        assert checked.get(CAND_MOD, 0) == 400


def test_qam_at_every_k_is_modulation(rng):
    for k in range(1, 6):
        for step in (1, 7, 32767 // ((1 << k) - 1)):
            for _ in range(20):
                x = qam_prb(rng, k, step)
                result = compress_prb(x, 0x7F, k, step, default_recip(step), 12)
                assert result.cand == CAND_MOD
                comps, _ = expand_record(result.record[0], result.record[1:], step)
                assert comps == x == result.recon


@pytest.mark.parametrize("seed", range(6))
def test_packets_match_engine_inline(seed):
    """Random sections of every class through build_packet, cut into beats
    with random flush-partial beats, give the engine's inline result record
    by record."""
    rng = np.random.default_rng(seed)
    model = RuDownlink()
    expected = []
    cycle = 0
    seq = [0] * 16
    for _ in range(30):
        stream = int(rng.integers(0, 16))
        k = int(rng.integers(1, 6))
        step = qam_step(rng, k)
        mask = int(rng.choice(MASKS))
        count = int(rng.choice([1, 2, 5, 12, 40]))
        start = int(rng.integers(0, 273 - count + 1))
        prbs = [class_prb(rng, str(rng.choice(CLASSES)), k, step) for _ in range(count)]
        desc = Descriptor(stream, start, count, mask, k, step, default_recip(step))
        packet = build_packet(desc, seq[stream], int(rng.integers(0, 32)), prbs)
        seq[stream] = (seq[stream] + 1) % 1024
        cuts = [int(rng.integers(1, 33)) if rng.random() < 0.3 else 32
                for _ in range(len(packet.data) // 8)]
        for tdata, tkeep, tlast in split_beats(packet.data, cuts):
            model.push_beat(tdata, tkeep, tlast, cycle)
            cycle += 1
        for index, result in enumerate(packet.prbs):
            expected.append((stream, start + index, packet.seq, result.recon, result.method))
    assert len(model.prbs) == len(expected)
    for prb, (stream, number, seq_number, recon, method) in zip(model.prbs, expected):
        assert (prb.stream, prb.prb, prb.seq, prb.method) == (stream, number, seq_number, method)
        assert prb.comps == recon
        assert not prb.fill
    assert events(model) == []
    assert not model.in_packet


# =============================================================================
# Method corners
# =============================================================================

@pytest.mark.parametrize("width", (8, 10))
def test_mulaw_ties_at_every_shift(width):
    """Ties round away from zero at every shift where the code's step allows
    one; below that no code value is a tie."""
    mantissa = {8: 4, 10: 6}[width]
    tie_shifts = set()
    for shift in range(16):
        for code in range(1 << width):
            got = mulaw_decode(code, width, shift)
            assert [got] == mulaw_expand([code], shift, width)
            magnitude = abs(mulaw_decode(code, width, 0))
            exact = Fraction(magnitude, 1 << shift)
            rounded = int(exact + Fraction(1, 2)) if exact.denominator > 1 else int(exact)
            sign = -1 if code >> (width - 1) else 1
            assert got == sign * rounded
            if shift and exact - int(exact) == Fraction(1, 2):
                tie_shifts.add(shift)
    lowest = 8 - mantissa + 1
    assert tie_shifts == set(range(lowest, 16))


def test_bfp_exponent_nine_and_saturation():
    fields = [64, -64, 127, -128, 63, -65] + [0] * 18
    record = record_bytes(METHOD_BFP8, 9, fields)
    comps, saturated = expand_record(record[0], record[1:], 0)
    assert comps[:6] == [32767, -32768, 32767, -32768, 63 * 512, -32768]
    assert not saturated
    record = record_bytes(METHOD_BFP14, 9, [8191, -8192, 1, -1] + [0] * 20)
    comps, _ = expand_record(record[0], record[1:], 0)
    assert comps[:4] == [32767, -32768, 512, -512]
    assert field_width(0x1A, 0) is None and field_width(0x19, 0) == 8


def test_modulation_large_steps_and_saturation():
    model = RuDownlink()
    exact = record_bytes(METHOD_MOD, 5, [31, 0, 15, 16] + [0] * 20)
    over = record_bytes(METHOD_MOD, 5, [31, 0] + [16] * 22)
    feed_packet(model, packet_of(1, 0, [exact], step=1057))
    feed_packet(model, packet_of(1, 0, [over, over], seq=1, step=1058))
    assert model.prbs[0].comps[:4] == [32767, -32767, -1057, 1057]
    assert not model.prbs[0].saturated
    assert model.prbs[1].comps[:3] == [32767, -32768, 1058]
    assert model.prbs[1].saturated and model.prbs[2].saturated
    counts = model.counts()
    assert counts["dl_saturated"] == 2
    assert counts[method_counter(METHOD_MOD)] == 3


def test_every_header_byte_decides_width():
    for header in range(256):
        method, param = header >> 4, header & 0xF
        want = None
        if method == 0 and param == 0:
            want = 16
        elif 1 <= method <= 4 and param <= 9:
            want = (8, 9, 12, 14)[method - 1]
        elif method in (5, 6):
            want = (8, 10)[method - 5]
        elif method == 7 and 1 <= param <= 5:
            want = param
        assert field_width(header, 100) == want
        assert field_width(header, 0) == (None if method == 7 else want)


# =============================================================================
# Packet errors
# =============================================================================

def good_records(rng, count, step=0):
    return [pass_record(list(rng.integers(-32768, 32768, PRB_COMPS))) for _ in range(count)]


def test_bad_headers(rng):
    model = RuDownlink()
    feed_packet(model, packet_of(0, 10, good_records(rng, 2), count=0))
    feed_packet(model, packet_of(0, 200, good_records(rng, 2), count=74))
    feed_packet(model, packet_of(0, 0, [])[:5])
    model.push_beat(0, 0, 1, 10)
    assert events(model) == ["dl_bad_header"] * 4
    assert model.prbs == []
    feed_packet(model, packet_of(0, 200, good_records(rng, 73), count=73))
    assert len(model.prbs) == 73
    assert [p.error for p in model.packets] == ["dl_bad_header"] * 4 + [None]


@pytest.mark.parametrize("header", [h for h in range(256)
                                    if field_width(h, 300) is None] + ["step0"])
def test_undefined_record(rng, header):
    model = RuDownlink()
    step = 300
    if header == "step0":
        header, step = 0x73, 0
    bad = bytes([header]) + bytes(30)
    data = packet_of(2, 5, [good_records(rng, 1)[0], bad, good_records(rng, 1)[0]],
                     step=step)
    feed_packet(model, data, cycle=100)
    assert events(model) == ["dl_bad_record", "dl_fill", "dl_fill"]
    assert [p.fill for p in model.prbs] == [False, True, True]
    assert model.prbs[2].last and model.prbs[0].first
    # the header byte of record 1 is byte 55, in the second beat
    assert [p.ready_cycle for p in model.prbs[1:]] == [101, 101]


def test_short_packets(rng):
    records = good_records(rng, 3)
    model = RuDownlink()
    feed_packet(model, packet_of(3, 0, records, seq=0)[:6 + 49 + 20])
    feed_packet(model, packet_of(3, 0, records, seq=1)[:6], cycle=10)
    feed_packet(model, packet_of(3, 0, records, seq=2)[:6 + 98], cycle=20)
    assert events(model) == ["dl_fill"] * 6 + ["dl_short"] * 3
    assert [p.fill for p in model.prbs] == [False, True, True, True, True, True,
                                            False, False, True]
    assert model.counts()["dl_sections"] == 3


def test_long_packets(rng):
    model = RuDownlink()
    records = good_records(rng, 2)
    feed_packet(model, packet_of(3, 0, records) + b"\x00")
    feed_packet(model, packet_of(3, 0, records, seq=1) + bytes(70))
    assert events(model) == ["dl_long", "dl_long"]
    assert len(model.prbs) == 4 and not any(p.fill for p in model.prbs)


def test_tkeep_not_contiguous(rng):
    records = good_records(rng, 3)
    full = packet_of(4, 0, records)
    beats = split_beats(full)
    model = RuDownlink()

    # first beat
    model.push_beat(beats[0][0], 0xFFFF_FFFD, 0, 0)
    model.push_beat(beats[1][0], beats[1][1], 1, 1)
    # header split over a good partial beat and a broken one
    part = split_beats(full, [3])
    model.push_beat(part[0][0], part[0][1], 0, 2)
    model.push_beat(part[1][0], 0x0000_FF0F, 1, 3)
    assert events(model) == ["dl_tkeep", "dl_tkeep"]
    assert model.prbs == []

    # inside the records: the rest is filled, counted in DL_TKEEP only
    model.push_beat(beats[0][0], beats[0][1], 0, 4)
    model.push_beat(beats[1][0], beats[1][1], 0, 5)
    model.push_beat(beats[2][0], 0x8000_0000, 0, 6)
    model.push_beat(beats[3][0], beats[3][1], 0, 7)
    model.push_beat(beats[4][0], beats[4][1], 1, 8)
    assert events(model) == ["dl_fill", "dl_fill"] + ["dl_tkeep"] * 3
    assert [p.fill for p in model.prbs] == [False, True, True]
    assert [p.ready_cycle for p in model.prbs] == [5, 6, 6]

    # after the last record, with TLAST on the broken beat
    done = split_beats(packet_of(4, 0, records, seq=1), [32, 32, 32, 32, 25])
    for number, (tdata, tkeep, _) in enumerate(done):
        model.push_beat(tdata, tkeep, 0, 10 + number)
    model.push_beat(0, 0x0, 0, 20)
    assert model.packets[-1].error is None
    model.push_beat(0, 0x5, 1, 21)
    assert model.packets[-1].error == "dl_tkeep"
    assert len(model.prbs) == 6 and not model.in_packet


def test_first_error_in_byte_order_counts_alone(rng):
    model = RuDownlink()
    records = good_records(rng, 2)
    data = packet_of(5, 0, [records[0], bytes([0xF0]) + bytes(48)])
    beats = split_beats(data)
    for number, (tdata, tkeep, _) in enumerate(beats):
        model.push_beat(tdata, tkeep, 0, number)
    model.push_beat(0, 0x6, 0, 10)
    model.push_beat(0, 0x1, 1, 11)
    data = packet_of(5, 0, records, seq=1) + bytes(40)
    for number, (tdata, tkeep, _) in enumerate(split_beats(data)):
        model.push_beat(tdata, tkeep, 0, 20 + number)
    model.push_beat(0, 0x6, 1, 30)
    assert events(model) == ["dl_bad_record", "dl_fill", "dl_long"]
    assert [p.error for p in model.packets] == ["dl_bad_record", "dl_long"]


def test_empty_beats_inside_a_packet(rng):
    data = packet_of(6, 0, good_records(rng, 2))
    plain = feed_packet(RuDownlink(), data)
    empty = feed_packet(RuDownlink(), data, [0, 3, 0, 0, 40 % 32, 0, 32, 0])
    assert [p.comps for p in empty.prbs] == [p.comps for p in plain.prbs]
    assert events(empty) == []
    assert keep_count(0) == 0 and keep_count(0xFFFF_FFFF) == 32
    assert keep_count(0x2) is None


# =============================================================================
# Sequence numbers
# =============================================================================

def test_sequence_numbers(rng):
    model = RuDownlink()
    record = good_records(rng, 1)
    for stream, seq in ((0, 500), (0, 501), (1, 7), (0, 503), (1, 8), (0, 504)):
        feed_packet(model, packet_of(stream, 0, record, seq=seq))
    assert events(model) == ["dl_seq_gap"]

    # a bad header changes nothing, and the numbers wrap
    feed_packet(model, packet_of(0, 0, record, seq=9, count=0))
    feed_packet(model, packet_of(0, 0, record, seq=505))
    feed_packet(model, packet_of(2, 0, record, seq=1023))
    feed_packet(model, packet_of(2, 0, record, seq=0))
    assert events(model) == ["dl_bad_header", "dl_seq_gap"]

    # a gap in a packet that is short later counts both
    feed_packet(model, packet_of(2, 0, record + record, seq=5)[:60])
    assert events(model).count("dl_seq_gap") == 2 and "dl_short" in events(model)

    fresh = RuDownlink()
    feed_packet(fresh, packet_of(0, 0, record, seq=77))
    assert events(fresh) == []


# =============================================================================
# Beats, cycles and sizes
# =============================================================================

def test_eight_records_in_one_beat():
    model = RuDownlink()
    records = [record_bytes(METHOD_MOD, 1, [i % 2] * 24) for i in range(8)]
    data = packet_of(7, 100, records, step=9)
    beats = split_beats(data, [6, 32])
    assert len(beats) == 2 and beats[1][1] == 0xFFFF_FFFF
    for number, beat in enumerate(beats):
        model.push_beat(*beat, 40 + number)
    assert [p.ready_cycle for p in model.prbs] == [41] * 8
    assert model.prbs[1].comps == [9] * 24 and model.prbs[0].comps == [-9] * 24


def test_ready_cycle_is_the_completing_beat(rng):
    model = RuDownlink()
    data = packet_of(8, 0, good_records(rng, 3))
    feed_packet(model, data, cycle=0)
    # records end at bytes 54, 103 and 152: beats 1, 3 and 4
    assert [p.ready_cycle for p in model.prbs] == [1, 3, 4]


def test_one_and_273_prb_sections(rng):
    model = RuDownlink()
    feed_packet(model, packet_of(9, 272, good_records(rng, 1)))
    mu = [record_bytes(METHOD_MULAW10, 3, list(rng.integers(0, 1024, 24)))
          for _ in range(273)]
    feed_packet(model, packet_of(9, 0, mu, seq=1))
    assert len(model.prbs) == 274
    assert model.prbs[0].first and model.prbs[0].last
    assert [p.prb for p in model.prbs[1:]] == list(range(273))
    assert model.prbs[-1].last and not model.prbs[-2].last
    assert events(model) == []


def test_output_beats_and_comparison(rng):
    model = RuDownlink()
    feed_packet(model, packet_of(10, 20, good_records(rng, 2), seq=99))
    beats = [DlBeat(*beat, valid_cycle=5 + n, cycle=5 + n)
             for n, beat in enumerate(model.expected_beats())]
    assert unpack_dl_user(beats[0].tuser) == {"mark": 1, "stream": 10, "prb": 20,
                                              "seq": 99, "fill": 0}
    assert unpack_dl_user(beats[1].tuser)["mark"] == 0 and beats[3].tlast == 1
    assert compare_beats(model.prbs, beats) == []
    broken = list(beats)
    broken[2] = DlBeat(beats[2].tdata ^ 1, beats[2].tuser, 0)
    assert len(compare_beats(model.prbs, broken)) == 1
    assert compare_beats(model.prbs, beats[:3])
    assert compare_beats(model.prbs, beats[:3], complete=False) == []
    assert latencies(model.prbs, beats) == [5 - 1, 7 - 6]


# =============================================================================
# Registers
# =============================================================================

def test_register_values():
    default = reset_values(RuConfig.DEFAULT)
    assert default[CTRL] == 0x0200_0003
    assert default[0x014] == 4 | 128 << 4 | 8 << 16
    assert config_value(RuConfig.SMALL) == 2 | 16 << 4 | 4 << 16
    assert ctrl_reset(RuConfig.SMALL) == 0x0040_0003
    assert config_value(RuConfig.MEDIUM) == 3 | 64 << 4 | 6 << 16
    assert ctrl_reset(RuConfig.MEDIUM) == 0x012C_0000
    assert is_mapped(RuConfig.MEDIUM, 0x294) and not is_mapped(RuConfig.MEDIUM, 0x2A0)
    assert all(is_mapped(RuConfig.DEFAULT, a) for a in DL_COUNTERS.values())
    assert is_mapped(RuConfig.DEFAULT, 0x2B4) and not is_mapped(RuConfig.SMALL, 0x280)
    assert not is_mapped(RuConfig.DEFAULT, 0x258) and not is_mapped(RuConfig.DEFAULT, 0x018)
    assert write_result(CTRL, 0x0200_0003, 0xFFFF_FFFF, 0x4) == 0x02FF_0003
    assert write_result(CTRL, 0x0200_0003, 0x0000_0004, 0x1) == 0x0200_0000
    assert write_result(IRQ_ENABLE, 0, 0xFFFF_FFFF, 0xF) == 0x01FF_FF00
    assert CTRL_RW_MASK & 0x4 == 0


def test_block_model_has_both_halves():
    from .ru_model import RuModel
    model = RuModel(RuConfig.SMALL)
    assert model.downlink.cfg == RuConfig.SMALL
    assert model.uplink.cfg.sources == RuConfig.SMALL.sources
    assert model.uplink.cfg.window_reset == RuConfig.SMALL.window_reset
