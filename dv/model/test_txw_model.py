# =============================================================================
# test_txw_model.py : self-tests of the scheduler reference model
# =============================================================================

import numpy as np
import pytest

from .txw_model import (CLOSE_ADVANCE, CLASS_CFG, CTRL, CTRL_FLUSH, CTRL_RESYNC,
                        FRAME_OFFSET, OPEN_ADVANCE, PPS_DELAY, PPS_TOLERANCE,
                        PpsEdge, RegisterWrite, ReleaseBeat, ResetSpan, TxwConfig,
                        TxwRegisters, TxwRequest, TxwScoreboard, TxwTimeModel,
                        class_reg, detect_pps_edges, register_map, request_for_time)

DEFAULT = TxwConfig.DEFAULT
SCALED = TxwConfig.SCALED
BOOT = [ResetSpan(-4, -1)]


def time_model(cfg, edges, writes=(), end=200_000, resets=BOOT):
    registers = TxwRegisters(cfg, list(writes), resets)
    return TxwTimeModel(cfg, registers, edges, end), registers


# =============================================================================
# Periods and symbol table
# =============================================================================

def test_default_periods():
    assert DEFAULT.sym0_cycles == 13_344
    assert DEFAULT.sym_cycles == 13_152
    assert DEFAULT.slot == 184_320
    assert DEFAULT.subframe == 368_640
    assert DEFAULT.frame == 3_686_400
    assert DEFAULT.second == 368_640_000
    assert DEFAULT.period == 3_774_873_600
    assert DEFAULT.period < 2 ** 32
    assert DEFAULT.pps_latency == 6


def test_scaled_periods():
    assert SCALED.slot == 228
    assert SCALED.frame == 4_560
    assert SCALED.second == 18_240
    assert SCALED.period == 72_960


def test_symbol_starts():
    starts = [DEFAULT.symbol_start(k) for k in range(14)]
    assert starts[:3] == [0, 13_344, 26_496]
    assert starts[13] == 171_168
    assert starts[13] + DEFAULT.sym_cycles == DEFAULT.slot
    assert [SCALED.symbol_start(k) for k in (0, 1, 2, 13)] == [0, 20, 36, 212]
    with pytest.raises(ValueError):
        DEFAULT.symbol_start(14)


def test_target_and_fields_agree():
    cfg = SCALED
    for now in range(0, cfg.period, 37):
        fields = cfg.time_fields(now)
        rebuilt = cfg.target(fields.frame, fields.subframe, fields.slot, fields.symbol)
        assert rebuilt + fields.cycle == now
    array = cfg.time_fields_array(np.arange(cfg.period))
    assert int(array.symbol.max()) == 13
    assert int(np.count_nonzero(array.cycle == 0)) == 14 * 2 * 10 * 16
    assert DEFAULT.target(1023, 9, 1, 13) == DEFAULT.period - DEFAULT.sym_cycles


def test_request_layout():
    request = TxwRequest(payload=0x123, frame=1023, subframe=9, slot=1, symbol=13,
                         window_class=3, reserved=0x2A5)
    tdata = request.pack()
    assert tdata >> 96 & 0x3FF == 1023
    assert tdata >> 106 & 0xF == 9
    assert tdata >> 110 & 0x3 == 1
    assert tdata >> 112 & 0xF == 13
    assert tdata >> 116 & 0x3 == 3
    assert tdata >> 118 == 0x2A5
    assert TxwRequest.unpack(tdata) == request
    assert request_for_time(SCALED, SCALED.target(3, 4, 1, 2), 1, 7).symbol == 2


# =============================================================================
# Wrap rules
# =============================================================================

def test_reached_passed_at_wrap():
    cfg = SCALED
    period, half = cfg.period, cfg.half
    assert cfg.reached(5, 5) and not cfg.passed(5, 5)
    assert cfg.passed(6, 5)
    assert cfg.reached(3, period - 2) and cfg.passed(3, period - 2)
    assert not cfg.reached(period - 2, 3)
    assert cfg.reached(half - 1, 0) and not cfg.reached(half, 0)


def test_earlier_and_fold():
    cfg = SCALED
    period, half = cfg.period, cfg.half
    assert cfg.earlier(period - 1, 0)
    assert not cfg.earlier(0, period - 1)
    assert not cfg.earlier(7, 7)
    assert cfg.earlier(0, half - 1) and not cfg.earlier(0, half)
    assert cfg.fold(-1) == -1 and cfg.fold(period - 1) == -1
    assert cfg.fold(half) == -half and cfg.fold(half - 1) == half - 1


def test_txw1_review_figures():
    cfg = DEFAULT
    close = 36_850_848
    later = 36_000_000 + 6 * cfg.second
    assert later - close > cfg.half
    assert not cfg.passed(later, close)
    assert cfg.passed(close + 1, close)


def test_txw3_review_figures():
    cfg = DEFAULT
    assert (990 - 1_000) % cfg.period == 3_774_873_590
    assert cfg.earlier(990, 1_100)
    assert cfg.earlier(990, 1_000 + 5_000)
    assert not cfg.earlier(1_100, 990)


# =============================================================================
# Alignment, lock and holdover
# =============================================================================

def test_lock_from_one_edge():
    cfg = DEFAULT
    frame = cfg.frame_start(1000, 0)
    assert frame == 672
    model, _ = time_model(cfg, [PpsEdge(100, 1000)], end=1000)
    assert not model.locked(105)
    assert model.locked(106)
    assert model.now(106) == 672 * cfg.frame
    assert model.now(107) == 672 * cfg.frame + 1
    assert model.fields(106) == (672, 0, 0, 0, 0)
    outputs = model.expected_outputs(100, 120)
    assert list(outputs["sym_tick"][:8]) == [0, 0, 0, 0, 0, 0, 1, 0]


def test_pps_delay_frame_offset_and_seconds_bits():
    cfg = SCALED
    writes = [RegisterWrite(10, PPS_DELAY, 100), RegisterWrite(10, FRAME_OFFSET, 3)]
    model, _ = time_model(cfg, [PpsEdge(50, 7)], writes, end=1000)
    assert model.alignments[0].cycle == 50 + 6 + 100
    assert model.alignments[0].frame == (7 * 4 + 3) % 16
    assert cfg.frame_start(1024 + 5, 0) == cfg.frame_start(5, 0)


def test_jittered_edges_absorb():
    cfg = SCALED
    jitter = [0, 1, -1, 0, 1, 1, -1, -1, 0, 1]
    edges = [PpsEdge(100 + i * cfg.second + j, 40 + i) for i, j in enumerate(jitter)]
    model, _ = time_model(cfg, edges, end=edges[-1].edge + 100)
    kinds = [a.kind for a in model.alignments]
    assert kinds == ["lock"] + ["absorb"] * 9
    assert [a.error for a in model.alignments] == jitter
    assert model.time_jumps == [] and model.holdovers == []
    assert len(model.segments) == 1


def test_five_cycle_step_jumps_and_flushes():
    cfg = SCALED
    edges = [PpsEdge(100, 1), PpsEdge(100 + cfg.second + 5, 2)]
    model, _ = time_model(cfg, edges, end=40_000)
    jump = model.alignments[1]
    assert jump.kind == "jump" and jump.error == 5
    assert model.time_jumps == [jump.cycle] and jump.cycle in model.flushes
    assert model.now(jump.cycle) == jump.frame * cfg.frame
    assert model.now(jump.cycle - 1) == (jump.frame * cfg.frame + 4) % cfg.period


def test_holdover_entry_and_exit():
    cfg = SCALED
    first = PpsEdge(100, 1)
    align = 106
    late = PpsEdge(100 + 3 * cfg.second, 4)
    model, _ = time_model(cfg, [first, late], end=late.edge + cfg.second)
    entry = align + cfg.second + 1 + 1
    assert model.holdovers == [[entry, late.edge + 6]]
    assert not model.holdover(entry - 1) and model.holdover(entry)
    assert not model.holdover(late.edge + 6)
    assert model.alignments[1].kind == "absorb"


def test_holdover_race_goes_to_alignment():
    cfg = SCALED
    align = 106
    entry = align + cfg.second + 2
    edges = [PpsEdge(100, 1), PpsEdge(entry - 6, 2)]
    model, _ = time_model(cfg, edges, end=entry + 1_000)
    assert model.holdovers == []
    assert model.alignments[1].error == 2 and model.alignments[1].kind == "jump"
    edges = [PpsEdge(100, 1), PpsEdge(entry - 6 - 1, 2)]
    model, _ = time_model(cfg, edges, end=entry + 1_000)
    assert model.holdovers == [] and model.alignments[1].kind == "absorb"
    edges = [PpsEdge(100, 1), PpsEdge(entry - 6 + 1, 2)]
    model, _ = time_model(cfg, edges, end=entry + 1_000)
    assert model.holdovers == [[entry, entry + 1]]


def first_holdover(alignment, second, tolerance_at):
    """Holdover cycle by the rule, cycle by cycle."""
    cycle = alignment + 1
    while cycle - alignment <= second + tolerance_at(cycle - 2):
        cycle += 1
    return cycle


def test_holdover_tolerance_lowered_late():
    cfg = SCALED
    align = 106
    effect = align + cfg.second + 100
    writes = [RegisterWrite(0, PPS_TOLERANCE, 300), RegisterWrite(effect, PPS_TOLERANCE, 1)]
    model, _ = time_model(cfg, [PpsEdge(100, 1)], writes, end=align + 2 * cfg.second)
    entry = first_holdover(align, cfg.second, lambda cycle: 300 if cycle < effect else 1)
    assert entry == effect + 2
    assert model.holdover_cycle(align) == entry
    assert model.holdovers == [[entry, None]]
    assert not model.holdover(entry - 1) and model.holdover(entry)

    # The value in force one second after the alignment would place it here
    assert entry != align + cfg.second + 300 + 1


def test_holdover_tolerance_raised_around_entry():
    cfg = SCALED
    align = 106
    base = align + cfg.second
    for effect in range(base - 3, base + 6):
        writes = [RegisterWrite(effect, PPS_TOLERANCE, 10)]
        model, _ = time_model(cfg, [PpsEdge(100, 1)], writes, end=base + 5_000)
        entry = first_holdover(align, cfg.second, lambda cycle: 1 if cycle < effect else 10)
        assert entry == (base + 2 if effect > base else base + 11)
        assert model.holdovers == [[entry, None]]


def test_holdover_stays_after_tolerance_raised():
    cfg = SCALED
    align = 106
    entry = align + cfg.second + 2
    writes = [RegisterWrite(entry + 1, PPS_TOLERANCE, 1_000)]
    late = PpsEdge(align + cfg.second + 1_500 - 6, 2)
    model, _ = time_model(cfg, [PpsEdge(100, 1), late], writes, end=late.edge + 1_000)
    assert model.holdovers == [[entry, late.edge + 6]]
    assert model.holdover(entry + 1_100) and not model.holdover(late.edge + 6)
    assert model.alignments[1].kind == "jump" and model.alignments[1].error == 1_500


def test_holdover_tolerance_random_writes():
    cfg = SCALED
    rng = np.random.default_rng(7)
    align = 106
    base = align + cfg.second
    for _ in range(200):
        count = int(rng.integers(1, 5))
        cycles = sorted(int(c) for c in rng.integers(base - 40, base + 60, count))
        values = [int(v) for v in rng.integers(0, 50, count)]
        writes = [RegisterWrite(c, PPS_TOLERANCE, v) for c, v in zip(cycles, values)]

        def tolerance_at(cycle):
            value = 1
            for write in writes:
                if write.cycle <= cycle:
                    value = write.data
            return value

        model, _ = time_model(cfg, [PpsEdge(100, 1)], writes, end=base + 1_000)
        entry = first_holdover(align, cfg.second, tolerance_at)
        assert model.holdovers == [[entry, None]]


def test_guarded_tolerance_splits_alignment_and_holdover():
    cfg = SCALED
    align = 106
    base = align + cfg.second
    edges = [PpsEdge(100, 1), PpsEdge(base + 5 - 6, 2)]
    for effect, entered in ((base, False), (base + 1, True)):
        writes = [RegisterWrite(effect, PPS_TOLERANCE, 10)]
        model, registers = time_model(cfg, edges, writes, end=base + 1_000)
        moved = TxwRegisters(cfg, [RegisterWrite(base + 6, PPS_TOLERANCE, 10)], BOOT)
        other = TxwTimeModel(cfg, registers, edges, base + 1_000, settings=moved)
        assert model.holdovers == other.holdovers
        assert model.holdovers == ([[base + 2, base + 5]] if entered else [])
        assert model.alignments[1].kind == "absorb" and model.alignments[1].error == 5
        assert other.alignments[1].kind == "jump" and other.alignments[1].error == 5
        assert model.time_jumps == [] and other.time_jumps == [base + 5]
        assert model.now(base + 5) == other.now(base + 5) + 5


def test_restarted_countdown():
    cfg = SCALED
    writes = [RegisterWrite(0, PPS_DELAY, 500)]
    model, _ = time_model(cfg, [PpsEdge(100, 1), PpsEdge(300, 9)], writes, end=5_000)
    assert [a.edge for a in model.alignments] == [300]
    assert model.alignments[0].cycle == 806


def test_resync_unlocks_and_relocks():
    cfg = SCALED
    writes = [RegisterWrite(5_000, CTRL, CTRL_RESYNC | 1)]
    edges = [PpsEdge(100, 1), PpsEdge(100 + cfg.second, 2)]
    model, _ = time_model(cfg, edges, writes, end=40_000)
    assert model.locked(4_999) and not model.locked(5_000)
    assert 5_000 in model.flushes
    assert [a.kind for a in model.alignments] == ["lock", "lock"]
    assert model.locked(100 + cfg.second + 6)


def test_pps_high_through_reset_is_not_an_edge():
    cfg = SCALED
    resets = [ResetSpan(0, 10)]
    edges = detect_pps_edges(cfg, [(5, 1), (40, 0), (60, 1)], [(0, 3)], resets)
    assert edges == [PpsEdge(61, 3)]
    edges = detect_pps_edges(cfg, [(11, 1)], [(0, 3)], resets)
    assert edges == [PpsEdge(12, 3)]


# =============================================================================
# Requests
# =============================================================================

def locked_setup(cfg, writes=(), end=4_000):
    model, registers = time_model(cfg, [PpsEdge(94, 0)], writes, end=end)
    assert model.alignments[0].cycle == 100 and model.now(100) == 0
    return model, registers


def scoreboard(cfg, model, registers, transfers, beats, end, ready=None):
    tvalid = np.zeros(end + 1, dtype=np.int8)
    for beat in beats:
        last = beat.taken if beat.taken is not None else end
        tvalid[beat.first:last + 1] = 1
    tready = np.ones(end + 1, dtype=np.int8) if ready is None else ready
    board = TxwScoreboard(cfg, model, registers, transfers, beats, tvalid, tready, end)
    board.run()
    return board


def test_classification_rules():
    cfg = SCALED
    writes = [RegisterWrite(30, class_reg(1, CLASS_CFG), 0), RegisterWrite(400, CTRL,
                                                                            CTRL_FLUSH | 1)]
    model, registers = locked_setup(cfg, writes)
    target = cfg.target(0, 2, 0, 0)
    transfers = [
        (50, TxwRequest(1, 0, 2, 0, 0, 0).pack()),
        (200, TxwRequest(2, 0, 10, 0, 0, 0).pack()),
        (201, TxwRequest(3, 0, 2, 0, 14, 0).pack()),
        (202, TxwRequest(4, 0, 2, 0, 0, 1).pack()),
        (203, TxwRequest(5, 0, 2, 0, 0, 0).pack()),
        (204, TxwRequest(6, 0, 1, 0, 0, 0).pack()),
        (400, TxwRequest(7, 0, 1, 0, 0, 0).pack()),
        (401, TxwRequest(8, 0, 0, 0, 0, 0).pack()),
    ]
    board = scoreboard(cfg, model, registers, transfers, [], 4_000)
    verdicts = [record.verdict for record in board.records]
    assert verdicts == ["unlocked", "invalid", "invalid", "invalid", "accepted", "order",
                        "accepted", "order"]
    assert board.records[4].target == target
    assert board.records[4].fate == "flushed" and board.records[4].flush == 400
    assert board.records[6].fate == "dropped_late"
    counters = board.expected_counters()
    assert counters["invalid"] == (3, 3) and counters["order"] == (2, 2)
    assert counters["unlocked"] == (1, 1)
    assert counters["flushed0"] == (1, 1) and counters["dropped_late0"] == (1, 1)


def test_exact_opening_and_late_flag():
    cfg = SCALED
    writes = [RegisterWrite(10, class_reg(0, OPEN_ADVANCE), 150),
              RegisterWrite(10, class_reg(0, CLOSE_ADVANCE), 100)]
    model, registers = locked_setup(cfg, writes)
    target = cfg.target(0, 2, 0, 0)
    opening = 100 + target - 150
    tdata = TxwRequest(1, 0, 2, 0, 0, 0).pack()
    good = scoreboard(cfg, model, registers, [(200, tdata)],
                      [ReleaseBeat(opening, opening, tdata, 0)], 4_000)
    assert good.errors == [] and len(good.openings) == 1
    early = scoreboard(cfg, model, registers, [(200, tdata)],
                       [ReleaseBeat(opening - 1, opening - 1, tdata, 0)], 4_000)
    assert any("early" in error for error in early.errors)
    slow = scoreboard(cfg, model, registers, [(200, tdata)],
                      [ReleaseBeat(opening + 1, opening + 1, tdata, 0)], 4_000)
    assert any("should rise" in error for error in slow.errors)
    close = 100 + target - 100
    flag = scoreboard(cfg, model, registers, [(200, tdata)],
                      [ReleaseBeat(close + 1, close + 1, tdata, 0)], 4_000)
    assert any("TUSER 0, expected 1" in error for error in flag.errors)


def test_flush_after_presentation_and_loss():
    cfg = SCALED
    writes = [RegisterWrite(10, class_reg(0, OPEN_ADVANCE), 150),
              RegisterWrite(10, class_reg(0, CLOSE_ADVANCE), 0)]
    target = cfg.target(0, 2, 0, 0)
    opening = 100 + target - 150
    model, registers = locked_setup(cfg, writes + [RegisterWrite(opening, CTRL,
                                                                 CTRL_FLUSH | 1)])
    first = TxwRequest(1, 0, 2, 0, 0, 0).pack()
    second = TxwRequest(2, 0, 2, 0, 0, 0).pack()
    board = scoreboard(cfg, model, registers, [(200, first), (201, second)],
                       [ReleaseBeat(opening, opening, first, 0)], 4_000)
    assert board.errors == []
    assert [r.fate for r in board.records] == ["released", "flushed"]
    bad = scoreboard(cfg, model, registers, [(200, first), (201, second)],
                     [ReleaseBeat(opening, opening, first, 0),
                      ReleaseBeat(opening + 1, opening + 1, second, 0)], 4_000)
    assert any("after the flush" in error for error in bad.errors)


def test_late_send_arbitration_txw3():
    cfg = SCALED
    writes = [RegisterWrite(10, class_reg(0, CLASS_CFG), 3),
              RegisterWrite(10, class_reg(0, OPEN_ADVANCE), 2_000),
              RegisterWrite(10, class_reg(0, CLOSE_ADVANCE), 1_000),
              RegisterWrite(10, class_reg(1, OPEN_ADVANCE), 2_000),
              RegisterWrite(10, CTRL, 0), RegisterWrite(988, CTRL, 1)]
    model, registers = locked_setup(cfg, writes)
    late_target = cfg.target(0, 1, 0, 0)
    late = TxwRequest(1, 0, 1, 0, 0, 0).pack()
    late_close = late_target - 1_000
    assert 100 + late_close < 1_000
    on_time = [TxwRequest(10 + i, 0, 2, 0, 0, 1).pack() for i in range(8)]
    transfers = [(300 + i, tdata) for i, tdata in enumerate(on_time)] + [(970, late)]
    beats = [ReleaseBeat(990 + 2 * i, 990 + 2 * i, tdata, 0) for i, tdata in
             enumerate(on_time)]
    board = scoreboard(cfg, model, registers, transfers, beats + [
        ReleaseBeat(1_006, 1_006, late, 1)], 1_400)
    assert [error for error in board.errors if "presented while request 8" in error] \
        == board.errors and board.errors
    beats = [ReleaseBeat(990, 990, on_time[0], 0), ReleaseBeat(992, 992, on_time[1], 0),
             ReleaseBeat(994, 994, late, 1)]
    beats += [ReleaseBeat(996 + 2 * i, 996 + 2 * i, tdata, 0) for i, tdata in
              enumerate(on_time[2:])]
    ready = np.zeros(1_401, dtype=np.int8)
    ready[np.arange(990, 1_010, 2)] = 1
    board = scoreboard(cfg, model, registers, transfers, beats, 1_400, ready)
    assert board.errors == []


def test_txw1_disabled_requests_end_dropped():
    cfg = SCALED
    writes = [RegisterWrite(10, class_reg(0, OPEN_ADVANCE), 400),
              RegisterWrite(10, class_reg(0, CLOSE_ADVANCE), 300),
              RegisterWrite(150, CTRL, 0),
              RegisterWrite(150 + 6 * cfg.second, CTRL, 1)]
    edges = [PpsEdge(94 + i * cfg.second, i) for i in range(8)]
    registers = TxwRegisters(cfg, writes, BOOT)
    end = 150 + 6 * cfg.second + 2_000
    model = TxwTimeModel(cfg, registers, edges, end)
    tdata = TxwRequest(1, 0, 1, 0, 0, 0).pack()
    board = scoreboard(cfg, model, registers, [(200, tdata)], [], end)
    assert board.errors == [] and board.records[0].fate == "dropped_late"
    resent = end - 1_000
    assert not cfg.passed(model.now(resent), board.records[0].close)
    bad = scoreboard(cfg, model, registers, [(200, tdata)],
                     [ReleaseBeat(resent, resent, tdata, 0)], end)
    assert bad.errors


def test_idle_rule_and_unique_payloads():
    cfg = SCALED
    writes = [RegisterWrite(10, class_reg(0, OPEN_ADVANCE), 1_000)]
    model, registers = locked_setup(cfg, writes)
    first = TxwRequest(1, 0, 1, 0, 0, 0).pack()
    second = TxwRequest(2, 0, 1, 0, 0, 0).pack()
    board = scoreboard(cfg, model, registers, [(120, first), (121, second)],
                       [ReleaseBeat(120 + 7, 127, first, 0),
                        ReleaseBeat(140, 140, second, 0)], 3_000)
    assert any("nothing presented" in error for error in board.errors)
    with pytest.raises(ValueError):
        scoreboard(cfg, model, registers, [(120, first), (121, first)], [], 3_000)


def test_register_map_table():
    regs = register_map(DEFAULT)
    assert regs[0x000].reset == 0x54585731
    assert regs[0x02C].reset == 4 | 64 << 8
    assert regs[0x108 + 32 * 3].reset == 1
    assert 0x100 + 32 * 4 not in regs
    assert len(regs) == 15 + 4 * 8
