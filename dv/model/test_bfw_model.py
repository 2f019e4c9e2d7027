# =============================================================================
# test_bfw_model.py : self-tests of the applicator reference model
# =============================================================================

import dataclasses
import json
import pathlib

import numpy as np
import pytest

from .bfw_model import (PRB_RES, BeamTable, BfwConfig, Descriptor, EpochLog, EpochModel,
                        Ingress, OutBeat, WeightPort, check_counters,
                        component_reference, expected_beats, pack_iq, pack_out_user,
                        prb_result, prb_sums, round_shift, sample_user, saturate,
                        unpack_iq, unpack_out_user, weight_beats)

DEFAULT = BfwConfig.DEFAULT
SMALL = BfwConfig.SMALL


# =============================================================================
# Arithmetic
# =============================================================================

@pytest.mark.parametrize("n", range(15, 31))
def test_round_ties_both_parities(n):
    half = 1 << (n - 1)
    for q in range(-6, 7):
        v = q * (1 << n) + half
        expected = q + 1 if q % 2 else q
        assert round_shift(v, n) == expected
        assert round_shift(np.array([v], dtype=np.int64), n)[0] == expected
        assert round_shift(v - 1, n) == q
        assert round_shift(v + 1, n) == q + 1


def test_round_matches_fraction():
    rng = np.random.default_rng(3)
    values = rng.integers(-(1 << 36), 1 << 36, size=4000, dtype=np.int64)
    for n in (15, 20, 30):
        got = round_shift(values, n)
        for v, r in zip(values[:400], got[:400]):
            exact = int(v) / (1 << n)
            assert abs(exact - int(r)) <= 0.5
            if abs(exact - int(r)) == 0.5:
                assert int(r) % 2 == 0


def test_saturation_bounds():
    assert saturate(32767) == (32767, False)
    assert saturate(32768) == (32767, True)
    assert saturate(-32768) == (-32768, False)
    assert saturate(-32769) == (-32768, True)
    clipped, flags = saturate(np.array([40000, -40000, 5], dtype=np.int64))
    assert list(clipped) == [32767, -32768, 5]
    assert list(flags) == [True, True, False]


def test_largest_products_exact():
    layers = 16
    x = np.full((layers, PRB_RES, 2), -32768, dtype=np.int64)
    w = np.full((layers, 4, 2), -32768, dtype=np.int64)
    sums = prb_sums(x, w)
    assert sums[0, 0, 0] == 0
    assert sums[0, 0, 1] == layers * 2 * (1 << 30)
    assert sums[0, 0, 1] == 1 << 35
    for shift in range(16):
        out, flags = prb_result(x, w, shift)
        expected = (1 << 35) >> (15 + shift)
        assert out[0, 0, 1] == min(expected, 32767)
        assert flags[0] == (expected > 32767)


def test_negative_saturation():
    x = np.zeros((16, PRB_RES, 2), dtype=np.int64)
    w = np.zeros((16, 2, 2), dtype=np.int64)
    x[...] = 32767
    w[..., 0] = -32768
    w[..., 1] = 32767
    for shift in range(5):
        out, flags = prb_result(x, w, shift)
        assert out[0, 0, 0] == -32768 and flags.all()
    out, flags = prb_result(x, w, 5)
    assert out[0, 0, 0] == -32767 and not flags.any()


def test_numpy_against_python_reference():
    rng = np.random.default_rng(5)
    for _ in range(40):
        layers = int(rng.integers(1, 17))
        shift = int(rng.integers(0, 16))
        x = rng.integers(-32768, 32768, size=(layers, PRB_RES, 2))
        w = rng.integers(-32768, 32768, size=(layers, 3, 2))
        if rng.random() < 0.3:
            x[...] = rng.choice([-32768, 32767], size=x.shape)
            w[...] = rng.choice([-32768, 32767], size=w.shape)
        out, flags = prb_result(x, w, shift)
        for re in range(PRB_RES):
            any_sat = False
            for antenna in range(3):
                value, sat = component_reference([tuple(x[l, re]) for l in range(layers)],
                                                 [tuple(w[l, antenna]) for l in range(layers)],
                                                 shift)
                assert tuple(out[re, antenna]) == value
                any_sat |= sat
            assert flags[re] == any_sat


def test_zero_weights_give_zero():
    x = np.random.default_rng(1).integers(-32768, 32768, size=(5, PRB_RES, 2))
    out, flags = prb_result(x, np.zeros((5, 8, 2), dtype=np.int64), 0)
    assert not out.any() and not flags.any()


# =============================================================================
# Packing
# =============================================================================

def test_descriptor_round_trip():
    rng = np.random.default_rng(7)
    for _ in range(200):
        desc = Descriptor(beams=tuple(int(b) for b in rng.integers(0, 256, 16)),
                          section_id=int(rng.integers(0, 1 << 16)), tag=int(rng.integers(0, 16)),
                          start_prb=int(rng.integers(0, 512)), prb_count=int(rng.integers(0, 512)),
                          layers=int(rng.integers(0, 32)), shift=int(rng.integers(0, 16)),
                          reserved=int(rng.integers(0, 1 << 17)))
        value = desc.pack()
        assert value < 1 << 192
        assert Descriptor.unpack(value) == desc


def test_descriptor_field_positions():
    desc = Descriptor(beams=(0x11, 0x22) + (0,) * 14, section_id=0xBEEF, tag=0xA,
                      start_prb=0x1FF, prb_count=0x155, layers=0x1F, shift=0xC)
    value = desc.pack()
    assert value & 0xFFFF == 0x2211
    assert (value >> 128) & 0xFFFF == 0xBEEF
    assert (value >> 144) & 0xF == 0xA
    assert (value >> 148) & 0x1FF == 0x1FF
    assert (value >> 157) & 0x1FF == 0x155
    assert (value >> 166) & 0x1F == 0x1F
    assert (value >> 171) & 0xF == 0xC


def test_descriptor_checks():
    assert Descriptor(layers=0, prb_count=5, start_prb=290).check(DEFAULT) == "dropped"
    assert Descriptor(layers=20, prb_count=0).check(DEFAULT) == "dropped"
    assert Descriptor(layers=0, prb_count=0).check(DEFAULT) == "dropped"
    assert Descriptor(layers=17, prb_count=1).check(DEFAULT) == "invalid"
    assert Descriptor(layers=16, prb_count=1).check(DEFAULT) == "valid"
    assert Descriptor(layers=1, start_prb=200, prb_count=74).check(DEFAULT) == "invalid"
    assert Descriptor(layers=1, start_prb=200, prb_count=73).check(DEFAULT) == "valid"
    narrow = BfwConfig(beams=10)
    assert Descriptor(beams=(3, 10) + (0,) * 14, layers=2).check(narrow) == "invalid"
    assert Descriptor(beams=(3, 9, 200) + (0,) * 13, layers=2).check(narrow) == "valid"


def test_iq_packing():
    values = np.array([[1, -1], [-32768, 32767], [0, 5]], dtype=np.int64)
    word = pack_iq(values)
    assert word & 0xFFFF == 1
    assert (word >> 16) & 0xFFFF == 0xFFFF
    assert (word >> 32) & 0xFFFF == 0x8000
    assert (word >> 48) & 0xFFFF == 0x7FFF
    assert (unpack_iq(word, 3) == values).all()


def test_out_user_and_weight_beats():
    user = pack_out_user(0x1234, 272, 11, 1)
    assert unpack_out_user(user) == {"section_id": 0x1234, "prb": 272, "re": 11,
                                     "saturated": 1, "reserved": 0}
    assert user >> 30 == 0
    row = np.arange(128).reshape(64, 2) - 64
    beats = weight_beats(row)
    assert len(beats) == 8
    assert (unpack_iq(beats[3], 8) == row[24:32]).all()


# =============================================================================
# Framing
# =============================================================================

def section_beats(desc, prbs=None, mark=True, tlast=True, seed=0):
    rng = np.random.default_rng(seed)
    count = desc.prb_count if prbs is None else prbs
    beats = []
    for index in range(2 * desc.layers * count):
        tdata = pack_iq(rng.integers(-32768, 32768, size=(6, 2)))
        beats.append([tdata, sample_user(mark and index == 0, desc.tag), 0])
    if beats and tlast:
        beats[-1][2] = 1
    return beats


def run(descs, sections, cfg=DEFAULT):
    ingress = Ingress(cfg)
    for desc in descs:
        ingress.push_descriptor(desc.pack())
    for beats in sections:
        for tdata, tuser, tlast in beats:
            ingress.push_beat(tdata, tuser, tlast)
    return ingress


def test_good_sections():
    descs = [Descriptor(tag=t, layers=t + 1, prb_count=2, start_prb=10 * t, section_id=t)
             for t in range(3)]
    ingress = run(descs, [section_beats(d, seed=i) for i, d in enumerate(descs)])
    assert [(job.section_id, job.prb, job.section_last) for job in ingress.jobs] == [
        (0, 0, False), (0, 1, True), (1, 10, False), (1, 11, True), (2, 20, False),
        (2, 21, True)]
    assert not any(ingress.counts.values())
    first = unpack_iq(section_beats(descs[1], seed=1)[3][0], 6)
    assert (ingress.jobs[2].samples[1, 6:12] == first).all()


def test_early_tlast_zero_fill():
    desc = Descriptor(layers=2, prb_count=4)
    beats = section_beats(desc, prbs=2)[:5]
    beats[-1][2] = 1
    ingress = run([desc], [beats])
    assert len(ingress.jobs) == 4 and ingress.counts["short"] == 1
    assert ingress.jobs[1].samples[0, :6].any()
    assert not ingress.jobs[1].samples[0, 6:].any() and not ingress.jobs[1].samples[1:].any()
    assert not ingress.jobs[2].samples.any() and not ingress.jobs[3].samples.any()
    assert ingress.jobs[3].section_last and not ingress.jobs[2].section_last


def test_mark_at_prb_boundary():
    """Count 4, L 2, beats 0 to 7 without TLAST, then a new mark."""
    first = Descriptor(tag=0, layers=2, prb_count=4, section_id=1)
    second = Descriptor(tag=1, layers=1, prb_count=1, section_id=2)
    beats = section_beats(first, prbs=2, tlast=False)
    ingress = run([first, second], [beats, section_beats(second)])
    assert [(job.section_id, job.section_last) for job in ingress.jobs] == [
        (1, False), (1, False), (1, False), (1, True), (2, True)]
    assert ingress.counts["short"] == 1 and ingress.counts["long"] == 0


def test_missing_tlast_long():
    first = Descriptor(tag=0, layers=1, prb_count=2, section_id=1)
    second = Descriptor(tag=1, layers=1, prb_count=1, section_id=2)
    beats = section_beats(first, prbs=3, tlast=True)
    ingress = run([first, second], [beats, section_beats(second)])
    assert len(ingress.jobs) == 3 and ingress.counts["long"] == 1
    assert ingress.counts["unmarked"] == 0
    ingress = run([first, second], [section_beats(first, tlast=False), section_beats(second)])
    assert len(ingress.jobs) == 3 and ingress.counts["long"] == 1


def test_unmarked_beats_counted():
    desc = Descriptor(tag=0, layers=1, prb_count=1)
    stray = section_beats(desc, prbs=2, mark=False)
    ingress = run([desc], [stray, section_beats(desc)])
    assert ingress.counts["unmarked"] == 4 and len(ingress.jobs) == 1


def test_invalid_and_dropped():
    dropped = Descriptor(tag=5, layers=0, prb_count=3, start_prb=290)
    invalid = Descriptor(tag=0, layers=17, prb_count=1)
    good = Descriptor(tag=1, layers=1, prb_count=1, section_id=9)
    invalid_beats = section_beats(Descriptor(tag=0, layers=17, prb_count=1))
    ingress = run([dropped, invalid, Descriptor(layers=20, prb_count=0), good],
                  [invalid_beats, section_beats(good)])
    assert ingress.counts["dropped"] == 2 and ingress.counts["invalid"] == 1
    assert [job.section_id for job in ingress.jobs] == [9]


def test_invalid_ends_at_next_mark():
    invalid = Descriptor(tag=0, layers=2, prb_count=100, start_prb=200)
    good = Descriptor(tag=1, layers=1, prb_count=1, section_id=3)
    beats = section_beats(invalid, prbs=1, tlast=False)
    ingress = run([invalid, good], [beats, section_beats(good)])
    assert ingress.counts["invalid"] == 1 and len(ingress.jobs) == 1


def test_tag_orphans():
    descs = [Descriptor(tag=t, layers=1, prb_count=1, section_id=t) for t in range(5)]
    sections = [section_beats(descs[0]), section_beats(descs[3])]
    ingress = run(descs[:4], sections)
    assert [job.section_id for job in ingress.jobs] == [0, 3]
    assert ingress.counts["orphan_desc"] == 2
    ingress = run([descs[1], descs[2]], [section_beats(descs[0]), section_beats(descs[1])])
    assert ingress.counts["orphan_sec"] == 1
    assert [job.section_id for job in ingress.jobs] == [1]


def test_marked_beat_waits_for_descriptor():
    desc = Descriptor(tag=3, layers=1, prb_count=1, section_id=4)
    ingress = Ingress(DEFAULT)
    for tdata, tuser, tlast in section_beats(desc):
        ingress.push_beat(tdata, tuser, tlast)
    assert ingress.waiting and not ingress.jobs
    ingress.push_descriptor(desc.pack())
    assert not ingress.waiting and len(ingress.jobs) == 1


@pytest.mark.parametrize("lost", [7, 8, 9])
def test_descriptors_lost_in_reset(lost):
    """Epoch after a reset that lost the descriptors of sections 1 to lost,
    the sample source resuming at section 1. Up to 8 lost sections are
    orphans; with 9 the tag distance is 7 and every section meets the
    descriptor 16 sections after its own."""
    descs = [Descriptor(tag=t % 16, layers=1, prb_count=1, section_id=t) for t in range(40)]
    ingress = Ingress(DEFAULT)
    for desc in descs[lost + 1:]:
        ingress.push_descriptor(desc.pack())
    for index, desc in enumerate(descs[1:24]):
        for tdata, tuser, tlast in section_beats(desc, seed=index):
            ingress.push_beat(tdata, tuser, tlast)
    paired = [job.section_id for job in ingress.jobs]
    if lost <= 8:
        assert ingress.counts["orphan_sec"] == lost and ingress.counts["orphan_desc"] == 0
        assert paired == list(range(lost + 1, 24))
    else:
        assert ingress.counts["orphan_sec"] == 0 and ingress.counts["orphan_desc"] == 7
        assert paired == list(range(17, 40))


# =============================================================================
# Weights and table
# =============================================================================

def transfer(cfg, beam, row):
    return [(data, beam, int(index == cfg.weight_beats - 1))
            for index, data in enumerate(weight_beats(row))]


def test_weight_framing():
    port = WeightPort(DEFAULT)
    row = np.ones((64, 2), dtype=np.int64)
    good = transfer(DEFAULT, 5, row)
    for beat in good:
        port.push_beat(*beat)
    early = good[:3]
    early[-1] = (early[-1][0], 5, 1)
    for beat in early:
        port.push_beat(*beat)
    changed = list(good)
    changed[4] = (changed[4][0], 6, 0)
    for beat in changed:
        port.push_beat(*beat)
    long = [(d, 7, 0) for d, _, _ in good] + [(0, 7, 0), (0, 7, 1)]
    for beat in long:
        port.push_beat(*beat)
    assert len(port.writes) == 1 and len(port.discards) == 3
    narrow = WeightPort(BfwConfig(beams=4))
    for beat in transfer(DEFAULT, 4, row):
        narrow.push_beat(*beat)
    assert not narrow.writes and len(narrow.discards) == 1


def test_table_states_and_clear():
    cfg = SMALL
    rows = [np.full((8, 2), value, dtype=np.int64) for value in (1, 2, 3)]
    port = WeightPort(cfg)
    for cycle, (beam, row) in zip((10, 20, 40), ((1, rows[0]), (1, rows[1]), (2, rows[2]))):
        for data, user, last in transfer(cfg, beam, row):
            port.push_beat(data, user, last, cycle)
    table = BeamTable(cfg, port.writes, clears=[30], ready_cycles=list(range(0, 100)))
    assert table.states == 5
    assert table.row(1, 0) is None
    assert (table.row(1, 1) == 1).all() and (table.row(1, 2) == 2).all()
    assert table.row(1, 3) is None and (table.row(2, 4) == 3).all()
    assert table.racing == 0
    assert [table.forced(cycle) for cycle in (10, 11, 20, 21, 30, 31, 40, 41)] == \
        [0, 1, 1, 2, 2, 3, 3, 4]

    # L = 1 reads events up to seven cycles before its first output, L = 16 up to 22
    assert table.possible(26, 1) == 1 and table.possible(27, 1) == 2
    assert table.possible(36, 1) == 2 and table.possible(37, 1) == 3
    assert table.possible(51, 16) == 2 and table.possible(52, 16) == 3


def test_write_racing_clear():
    cfg = SMALL
    port = WeightPort(cfg)
    for data, user, last in transfer(cfg, 3, np.ones((8, 2), dtype=np.int64)):
        port.push_beat(data, user, last, 50)
    table = BeamTable(cfg, port.writes, clears=[52], ready_cycles=[10, 49, 60])
    assert table.racing == 1 and table.events[0].racing
    assert table.forced(50) == 0 and table.forced(51) == 1
    assert table.forced(52) == 1 and table.forced(53) == 2
    written = BeamTable(cfg, port.writes, clears=[52], ready_cycles=[51])
    assert written.racing == 0


# =============================================================================
# Scoreboard
# =============================================================================

def scenario(seed=2, rewrite=8):
    """A section of three PRBs of two layers on beams 0 and 1, whose last
    sample beats come in cycles 4, 8 and 12, and a write of beam 1 whose
    last beat comes in cycle rewrite."""
    cfg = SMALL
    rng = np.random.default_rng(seed)
    descs = [Descriptor(tag=0, layers=2, beams=(0, 1) + (0,) * 14, prb_count=3, section_id=1,
                        shift=1)]
    log = EpochLog()
    log.descriptors.append((descs[0].pack(), 0))
    cycle = 0
    for tdata, tuser, tlast in section_beats(descs[0], seed=seed):
        cycle += 1
        log.samples.append((tdata, tuser, tlast, cycle))
    rows = {key: rng.integers(-32768, 32768, size=(8, 2)) for key in ("a", "b", "c")}
    for beam, key, at in ((0, "a", 0), (1, "b", 0), (1, "c", rewrite)):
        for data, user, last in transfer(cfg, beam, rows[key]):
            log.weights.append((data, user, last, at))
    return cfg, log, rows


def output_for(cfg, model, states, cycle=100):
    beats = []
    for job, state in zip(model.jobs, states):
        weights, _ = model.table.weights(job.beams, state)
        for data, user, last in expected_beats(cfg, job, weights):
            beats.append(OutBeat(data, user, last, cycle, cycle, 0))
            cycle += 1
    return beats


def test_scoreboard_old_or_new():
    cfg, log, _ = scenario()
    model = EpochModel(cfg, log)
    for states in ((2, 2, 3), (2, 3, 3), (3, 3, 3)):
        log.outputs = output_for(cfg, model, states)
        result = model.compare()
        assert not result.errors, (states, result.errors)


def test_scoreboard_rejects_backwards_and_mixed():
    cfg, log, rows = scenario()
    model = EpochModel(cfg, log)
    log.outputs = output_for(cfg, model, (3, 2, 3))
    assert model.compare().errors
    log.outputs = output_for(cfg, model, (2, 2, 3))
    job = model.jobs[1]
    mixed, _ = model.table.weights(job.beams, 2)
    half = expected_beats(cfg, job, mixed)
    mixed[1] = rows["c"]
    other = expected_beats(cfg, job, mixed)
    for re in range(6, 12):
        data, user, last = other[re]
        log.outputs[12 + re] = OutBeat(data, user, last, 200, 200, 0)
    assert half != other
    assert model.compare().errors


@pytest.mark.parametrize("rewrite", [5, 7, 8, 11])
def test_scoreboard_forced_new_weights(rewrite):
    """A write whose last beat comes one to seven cycles before a PRB's last
    sample beat must be seen by it."""
    cfg, log, _ = scenario(rewrite=rewrite)
    model = EpochModel(cfg, log)
    bound = [number for number, job in enumerate(model.jobs) if job.ready_cycle > rewrite]
    assert bound == ([1, 2] if rewrite < 8 else [2])
    log.outputs = output_for(cfg, model, (2, 2, 2))
    errors = model.compare().errors
    assert [error.split()[1] for error in errors] == [str(number) for number in bound]
    assert all("matches no table state from 3 to 3" in error for error in errors)
    log.outputs = output_for(cfg, model, (2, 2, 3))
    errors = model.compare().errors
    assert [error.split()[1] for error in errors] == ["1"] * (rewrite < 8)


def test_scoreboard_same_cycle_free():
    """A write in the cycle of the last sample beat may be seen or not."""
    cfg, log, _ = scenario(rewrite=12)
    model = EpochModel(cfg, log)
    for states in ((2, 2, 2), (2, 2, 3)):
        log.outputs = output_for(cfg, model, states)
        assert not model.compare().errors, states


def test_scoreboard_too_new_for_output():
    """A PRB of two layers whose first output beat is valid in cycle v can
    see no write after cycle v - 8."""
    cfg, log, _ = scenario()
    model = EpochModel(cfg, log)
    log.outputs = output_for(cfg, model, (3, 3, 3), cycle=16)
    assert not model.compare().errors
    log.outputs = output_for(cfg, model, (3, 3, 3), cycle=15)
    errors = model.compare().errors
    assert len(errors) == 1 and errors[0].startswith("PRB 0 ")
    log.outputs = output_for(cfg, model, (2, 3, 3), cycle=15)
    assert not model.compare().errors


def test_scoreboard_racing_write():
    """A write that races a clear is seen, or cleared with the rest, by a
    PRB that must see it. The state without it is refused."""
    cfg, log, _ = scenario(rewrite=6)
    log.clears.append(9)
    log.weight_ready[:] = [0, 1, 2]
    model = EpochModel(cfg, log)
    assert model.table.racing == 1
    for states in ((2, 3, 4), (2, 4, 4)):
        log.outputs = output_for(cfg, model, states)
        assert not model.compare().errors, states
    log.outputs = output_for(cfg, model, (2, 2, 4))
    errors = model.compare().errors
    assert len(errors) == 1 and errors[0].startswith("PRB 1 ")
    log.outputs = output_for(cfg, model, (2, 3, 3))
    errors = model.compare().errors
    assert len(errors) == 1 and errors[0].startswith("PRB 2 ")


def test_scoreboard_counts_and_order():
    cfg, log, _ = scenario()
    model = EpochModel(cfg, log)
    log.outputs = output_for(cfg, model, (2, 2, 3))
    del log.outputs[12:24]
    assert model.compare().errors
    log.outputs = output_for(cfg, model, (2, 2, 3))
    log.outputs[5], log.outputs[6] = log.outputs[6], log.outputs[5]
    assert model.compare().errors
    log.outputs = output_for(cfg, model, (2, 2, 3))[:30]
    assert not model.compare(complete=False).errors
    assert model.compare(complete=True).errors


def test_counter_ranges_and_wrap():
    cfg, log, _ = scenario()
    model = EpochModel(cfg, log)
    log.outputs = output_for(cfg, model, (2, 2, 3))
    ranges = model.counter_ranges()
    assert ranges["beats"] == (36, 36) and ranges["prbs"] == (3, 3)
    assert ranges["sections"] == (1, 1) and ranges["weights_written"] == (3, 3)
    assert ranges["unloaded"] == (0, 0)
    read = {name: low for name, (low, _) in ranges.items()}
    assert not check_counters(cfg, ranges, read)
    small = BfwConfig(antennas=8, counter_w=4)
    read["beats"] = 36 % 16
    assert not check_counters(small, ranges, read)
    read["beats"] = 35 % 16
    assert check_counters(small, ranges, read)


def test_unloaded_range():
    cfg, log, _ = scenario()
    log.weights[:] = [beat for beat in log.weights if beat[1] != 0]
    model = EpochModel(cfg, log)
    log.outputs = output_for(cfg, model, (1, 1, 2))
    ranges = model.counter_ranges()
    assert ranges["unloaded"] == (3, 3)


# =============================================================================
# Recorded output
# =============================================================================

# Epoch recorded by test_bfw_small_rewrite.test_small_rewrite_near_boundaries
# on both simulators, which wrote the same file
RECORD = pathlib.Path(__file__).resolve().parent.parent / "tests" / "cases" / "bfw_rewrite_record.json"


def recorded():
    record = json.loads(RECORD.read_text())
    cfg = BfwConfig(antennas=record["antennas"])
    return cfg, EpochLog.from_record(record["log"])


def named_states(error):
    """States that a scoreboard error says the PRB matches."""
    text = error.split("but matches states ")[1].split(";")[0]
    states = set()
    for run in text.split(", "):
        first, _, last = run.partition("-")
        states.update(range(int(first), int(last or first) + 1))
    return states


def test_recorded_output_passes():
    cfg, log = recorded()
    model = EpochModel(cfg, log)
    assert len(model.jobs) == 24 and len(log.outputs) == 24 * PRB_RES
    assert not model.compare().errors


def test_recorded_output_older_table_refused():
    """Each PRB of the recorded output whose lower bound holds a write that
    came 1 to 7 cycles before its last sample beat, given instead the output
    of the table just before that write: the scoreboard refuses that PRB and
    no other. The table it is given is no older than that of the PRB before,
    so only the write timing rule can refuse it."""
    cfg, log = recorded()
    model = EpochModel(cfg, log)
    matches = model.compare().matches
    table = model.table
    swapped = []
    for number, job in enumerate(model.jobs):
        low = table.forced(job.ready_cycle)
        previous = matches[number - 1].state if number else 0
        if not low or low - 1 < previous:
            continue
        if not 1 <= job.ready_cycle - table.cycles[low - 1] <= 7:
            continue
        weights, _ = table.weights(job.beams, low - 1)
        older = expected_beats(cfg, job, weights)
        part = slice(PRB_RES * number, PRB_RES * (number + 1))
        if older == [(beat.tdata, beat.tuser, beat.tlast) for beat in log.outputs[part]]:
            continue

        changed = dataclasses.replace(log, outputs=list(log.outputs))
        changed.outputs[part] = [dataclasses.replace(beat, tdata=data, tuser=user, tlast=last)
                                 for beat, (data, user, last) in zip(log.outputs[part], older)]
        errors = EpochModel(cfg, changed).compare().errors
        assert len(errors) == 1 and errors[0].startswith(f"PRB {number} "), errors
        assert low - 1 in named_states(errors[0])
        swapped.append(number)
    assert len(swapped) == 19, swapped
