# =============================================================================
# test_txw_flush.py : flush written at every offset around a release
# =============================================================================

import cocotb

from model import txw_model
from txw_common import BASE, CFG, locked_env, records_of, set_window, symbol, watchdog

OFFSETS = range(-12, 5)
FAR = 100_000
FAR_TARGET = BASE + CFG.slot
LEAD = 40
SPACING = 120


async def sweep(env, time, stall, outcomes):
    """One flush per offset from the opening of a lone class 0 head, with
    a second class 0 request behind it, and class 1 and invalid requests
    reaching the intake just before the flush cycle. A class 2 request
    transferred in the flush cycle opens 30 cycles after it."""
    target = symbol(1)
    for offset in OFFSETS:
        opening = env.cycle + 70
        flush = opening + offset
        await set_window(env, time, 0, target, opening, opening + 3_000)
        await set_window(env, time, 2, target, flush + 30, flush + 3_000)
        if stall:
            env.sink.ready_pattern = lambda cycle, low=opening: not low <= cycle < low + 4
        head = env.request_at(target, 0)
        behind = env.request_at(target, 0)
        queued = env.request_at(FAR_TARGET, 1)
        invalid = env.make_request(0, 0, 0, 14, 1)
        spared = env.request_at(target, 2)
        env.source.push(head, at=opening - LEAD)
        env.source.push(behind)
        env.source.push(queued, at=flush - 2)
        env.source.push(invalid, at=flush - 1)
        env.source.push(spared, at=flush)
        await env.until(flush - 2)
        await env.write_at(flush, txw_model.CTRL, txw_model.CTRL_FLUSH | txw_model.CTRL_ENABLE)
        outcomes.append((offset, stall, opening, flush, head, behind, queued, invalid, spared))
        await env.until(max(opening, flush) + SPACING - 60)
    env.sink.ready_pattern = None


@cocotb.test(**watchdog(12_000))
async def test_flush_offsets(dut):
    """TXW-5: CTRL.FLUSH with its effect cycle at every offset from 12
    cycles before to 4 after a lone head's opening, with TREADY high and
    with TREADY low for 4 cycles from the opening. Counters balance
    exactly and nothing is presented after a flush unless it was presented
    before it."""
    env, time = await locked_env(dut, 12_000)
    await set_window(env, time, 1, FAR_TARGET, time.alignment + FAR)
    outcomes = []
    await sweep(env, time, False, outcomes)
    await sweep(env, time, True, outcomes)
    await env.write(txw_model.CTRL, txw_model.CTRL_FLUSH | txw_model.CTRL_ENABLE)
    await env.cycles(40)
    board = await env.finish(log=dut._log)

    errors = []
    for offset, stall, opening, flush, head, behind, queued, invalid, spared in outcomes:
        head_record, behind_record, queued_record, invalid_record, spared_record = \
            records_of(board, [head, behind, queued, invalid, spared])
        label = f"offset {offset:+d}{' stalled' if stall else ''}"
        if flush >= opening and (head_record, opening) not in board.openings:
            errors.append(f"{label}: exact-opening check not applied by the model to the head")
        want = "released" if flush >= opening else "flushed"
        if head_record.fate != want:
            errors.append(f"{label}: head ended {head_record.fate}, expected {want}")
        if not stall:
            want = "released" if flush >= opening + 1 else "flushed"
            if behind_record.fate != want:
                errors.append(f"{label}: second request ended {behind_record.fate}, "
                              f"expected {want}")
        if queued_record.fate != "flushed" or invalid_record.verdict != "invalid":
            errors.append(f"{label}: intake requests ended {queued_record.fate} and "
                          f"{invalid_record.verdict}")
        if spared_record.fate != "released":
            errors.append(f"{label}: request transferred in the flush cycle ended "
                          f"{spared_record.fate}")
    assert not errors, "\n".join(errors)
