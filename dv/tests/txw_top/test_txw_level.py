# =============================================================================
# test_txw_level.py : LEVEL bounds after pushes, pops and a flush
# =============================================================================

import cocotb

from model import txw_model
from txw_common import locked_env, set_window, symbol, watchdog

BURST = 8
FLUSHED = 6
READ_CYCLES = 3
BOUND = 4


def level_reg(window_class):
    return txw_model.class_reg(window_class, txw_model.LEVEL)


async def reads_at(env, window_class, captures):
    """Back-to-back LEVEL reads whose first access cycles are the given
    cycles. Returns {capture cycle: value}."""
    tasks = [cocotb.start_soon(env.apb.read(level_reg(window_class), at=capture - 1))
             for capture in captures]
    values = {}
    for capture, task in zip(captures, tasks):
        result = await task
        if result.capture != capture:
            raise AssertionError(f"LEVEL read captured cycle {result.capture}, wanted {capture}")
        values[capture] = result.data
    return values


def check_bounds(values, entered, left, errors, label):
    """LEVEL in cycle x must count every request transferred at or before
    x - 4 and not presented before x + 5, and no request transferred at or
    after x or presented at or before x."""
    for cycle, value in values.items():
        low = sum(1 for transfer, shown in zip(entered, left)
                  if transfer <= cycle - BOUND and shown >= cycle + BOUND + 1)
        high = sum(1 for transfer, shown in zip(entered, left)
                   if transfer < cycle and shown > cycle)
        if not low <= value <= high:
            errors.append(f"{label}: LEVEL reads {value} in cycle {cycle}, expected "
                          f"{low} to {high}")


def transfer_cycles(env, sent):
    cycles = {tdata: cycle for cycle, tdata in env.source.transfers}
    return [cycles[tdata] for tdata in sent]


def beat_cycles(env, sent):
    cycles = {beat.tdata: beat.first for beat in env.sink.beats}
    return [cycles.get(tdata) for tdata in sent]


@cocotb.test(**watchdog(9_000))
async def test_level_bound(dut):
    """A lone request, a burst of eight and six flushed requests: LEVEL
    counts a request from 4 cycles after its transfer at the latest, until
    at least 5 cycles before it is presented, and not once it is presented
    or flushed."""
    env, time = await locked_env(dut, 9_000)
    errors = []
    opening = env.cycle + 600
    burst_opening = opening + 1_200
    await set_window(env, time, 0, symbol(3), opening)
    await set_window(env, time, 1, symbol(3), burst_opening)
    await set_window(env, time, 2, symbol(8), burst_opening + 4_000)

    # Lone request, sampled in the cycles that bound its entry
    lone = env.request_at(symbol(3), 0)
    transfer = env.cycle + 20
    env.source.push(lone, at=transfer)
    captures = [transfer - 2 + READ_CYCLES * k for k in range(4)]
    values = await reads_at(env, 0, captures)
    if transfer_cycles(env, [lone]) != [transfer]:
        errors.append(f"lone request transferred in {transfer_cycles(env, [lone])}, "
                      f"planned {transfer}")
    check_bounds(values, [transfer], [opening], errors, "lone request entry")

    # Its presentation, planned for the opening cycle
    captures = [opening - BOUND - 1 + READ_CYCLES * k for k in range(4)]
    values = await reads_at(env, 0, captures)
    if beat_cycles(env, [lone]) != [opening]:
        errors.append(f"lone request presented in {beat_cycles(env, [lone])}, expected "
                      f"{opening}")
    check_bounds(values, [transfer], [opening], errors, "lone request exit")

    # Burst of one class, back to back in and out
    burst = [env.request_at(symbol(3), 1) for _ in range(BURST)]
    first = env.cycle + 20
    for index, tdata in enumerate(burst):
        env.source.push(tdata, at=first + index)
    captures = [first - 1 + READ_CYCLES * k for k in range(6)]
    values_in = await reads_at(env, 1, captures)
    entered = transfer_cycles(env, burst)
    if entered != [first + index for index in range(BURST)]:
        errors.append(f"burst transferred in cycles {entered}")
    if values_in[captures[-1]] != BURST:
        errors.append(f"LEVEL[1] reads {values_in[captures[-1]]} in cycle {captures[-1]}, "
                      f"expected {BURST}")
    captures = [burst_opening - BOUND - 1 + READ_CYCLES * k for k in range(6)]
    values_out = await reads_at(env, 1, captures)
    left = beat_cycles(env, burst)
    if left != [burst_opening + index for index in range(BURST)]:
        errors.append(f"burst presented in cycles {left}, expected from {burst_opening} "
                      f"one a cycle")
    if None in left:
        left = [cycle if cycle is not None else txw_model.NEVER for cycle in left]
    dut._log.info(f"burst LEVEL[1] in {values_in}, out {values_out}")
    check_bounds(values_in, entered, left, errors, "burst entry")
    check_bounds(values_out, entered, left, errors, "burst exit")
    if values_out[captures[-1]] != 0:
        errors.append(f"LEVEL[1] reads {values_out[captures[-1]]} after the burst left")

    # Requests removed by a flush
    held = [env.request_at(symbol(8), 2) for _ in range(FLUSHED)]
    env.source.extend(held)
    await env.quiet(cycles=16)
    flush = env.cycle + 20
    before = cocotb.start_soon(env.apb.read(level_reg(2), at=flush - BOUND - 2))
    command = cocotb.start_soon(env.write_at(flush, txw_model.CTRL,
                                             txw_model.CTRL_FLUSH | txw_model.CTRL_ENABLE))
    after = cocotb.start_soon(env.apb.read(level_reg(2), at=flush))
    before, _, after = await before, await command, await after
    if before.capture != flush - BOUND - 1 or after.capture != flush + 1:
        raise AssertionError(f"flush reads captured cycles {before.capture} and "
                             f"{after.capture}")
    if before.data != FLUSHED or after.data != 0:
        errors.append(f"LEVEL[2] reads {before.data} in cycle {before.capture} and "
                      f"{after.data} in cycle {after.capture} around the flush cycle "
                      f"{flush}, expected {FLUSHED} and 0")

    board = await env.finish(log=dut._log)
    fates = {record.tdata: record.fate for record in board.records}
    if [fates[tdata] for tdata in held] != ["flushed"] * FLUSHED:
        errors.append(f"held requests ended {[fates[tdata] for tdata in held]}")
    assert not errors, "\n".join(errors)
