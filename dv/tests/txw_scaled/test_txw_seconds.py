# =============================================================================
# test_txw_seconds.py : whole-second steps of the PPS seconds value
# =============================================================================

import cocotb

from model import txw_model
from scaled_common import CFG, SECOND, first_high, read_status, start, watchdog

SECONDS = 100
QUEUED = 6
FOLLOWING = 3
ADVANCE = 100
STEP = CFG.frames_per_second * CFG.frame


def frame_of(seconds):
    return CFG.frame_start(seconds, 0)


def rises(array, first, last):
    """Cycles in first to last at which a monitor array goes from 0 to 1."""
    return [cycle for cycle in range(first, last + 1)
            if array[cycle] == 1 and array[cycle - 1] == 0]


def check_load(env, alignment, frame, errors, label):
    monitor = env.monitor
    seen = tuple(int(monitor[name][alignment]) for name in
                 ("time_valid", "sym_tick", "time_frame", "time_subframe", "time_slot",
                  "time_symbol"))
    if seen != (1, 1, frame, 0, 0, 0):
        errors.append(f"{label}: outputs in alignment cycle {alignment} are {seen}, "
                      f"expected (1, 1, {frame}, 0, 0, 0)")


async def check_step(env, jump, window_class, queued, sign, errors, label):
    """Reload, flush count, PPS_ERROR and TIME_JUMP of one whole-second step."""
    await env.until(jump + 20)
    alignment = env.time_model().alignment_before(jump)
    if alignment is None or alignment.cycle != jump or alignment.kind != "jump":
        errors.append(f"{label}: model alignment at cycle {jump} is {alignment}")
        return
    if alignment.error != sign * STEP:
        errors.append(f"{label}: model phase error {alignment.error}, test plan "
                      f"{sign * STEP}")
    check_load(env, jump, alignment.frame, errors, label)

    irq = env.monitor["irq"]
    if irq[jump] != 0 or irq[jump + 1] != 1:
        errors.append(f"{label}: irq {irq[jump]} in alignment cycle {jump} and "
                      f"{irq[jump + 1]} in the cycle after, expected 0 then 1")
    error = await env.read_data(txw_model.PPS_ERROR)
    if error != alignment.error & 0xFFFFFFFF:
        errors.append(f"{label}: PPS_ERROR {error:#010x}, expected "
                      f"{alignment.error & 0xFFFFFFFF:#010x} ({alignment.error})")
    flushed = await env.read_data(txw_model.class_reg(window_class, txw_model.FLUSHED))
    if flushed != len(queued):
        errors.append(f"{label}: FLUSHED[{window_class}] reads {flushed}, "
                      f"expected {len(queued)}")
    level = await env.read_data(txw_model.class_reg(window_class, txw_model.LEVEL))
    if level != 0:
        errors.append(f"{label}: LEVEL[{window_class}] reads {level} after the flush")
    status = await read_status(env)
    if status & txw_model.STATUS_STICKY != txw_model.STATUS_TIME_JUMP:
        errors.append(f"{label}: STATUS {status:#06x}, expected TIME_JUMP alone")
    await env.write(txw_model.STATUS, txw_model.STATUS_TIME_JUMP)


# =============================================================================
# Whole-second steps
# =============================================================================

@cocotb.test(**watchdog(5 * SECOND + 4_000))
async def test_seconds_step(dut):
    """PPS on time every second, but tai_seconds one ahead at the third
    edge and one behind at the fifth. The frame to load is then
    frames_per_second frames off, a phase error of one second, which is a
    time jump with its reload and flush. A fold into half a second would
    see no error at all."""
    env = await start(dut, 5 * SECOND + 4_000)
    await env.write(txw_model.IRQ_ENABLE, txw_model.STATUS_TIME_JUMP)

    # Edges on time, seconds counting 100, 101, 103, 104, 104, 105
    base = env.cycle + 40
    seconds = [SECONDS, SECONDS + 1, SECONDS + 3, SECONDS + 4, SECONDS + 4, SECONDS + 5]
    edges = [base + index * SECOND for index in range(len(seconds))]
    for edge, value in zip(edges, seconds):
        env.pps.pulse(edge, value)
    alignments = [edge + CFG.pps_latency for edge in edges]
    forward, backward = alignments[2], alignments[4]
    await env.until(alignments[0] + 20)
    for window_class in (0, 1):
        await env.set_class(window_class, open_advance=ADVANCE, close_advance=0)
    errors = []

    # Requests due one frame after the forward step, queued two frames ahead
    await env.until(forward - 2 * CFG.frame)
    due = (frame_of(SECONDS + 2) + 1) % CFG.sfn_frames
    ahead = [env.make_request(due, 0, 0, 0, 0) for _ in range(QUEUED)]
    env.source.extend(ahead)
    await env.until(forward - CFG.frame)
    level = await env.read_data(txw_model.class_reg(0, txw_model.LEVEL))
    if level != QUEUED:
        errors.append(f"LEVEL[0] reads {level} before the forward step, expected {QUEUED}")
    status = await read_status(env)
    if status & txw_model.STATUS_STICKY:
        errors.append(f"STATUS {status:#06x} before the forward step")
    await check_step(env, forward, 0, ahead, -1, errors, "forward step")
    due = (frame_of(SECONDS + 3) + 1) % CFG.sfn_frames
    after_forward = [env.make_request(due, 0, 0, 0, 0) for _ in range(FOLLOWING)]
    env.source.extend(after_forward)

    # Class 1 requests due one frame after the backward step
    await env.until(backward - 2 * CFG.frame)
    status = await read_status(env)
    if status & txw_model.STATUS_STICKY:
        errors.append(f"STATUS {status:#06x} after the edge on the new phase")
    due = (frame_of(SECONDS + 5) + 1) % CFG.sfn_frames
    behind = [env.make_request(due, 0, 0, 0, 1) for _ in range(QUEUED)]
    env.source.extend(behind)
    await env.until(backward - CFG.frame)
    level = await env.read_data(txw_model.class_reg(1, txw_model.LEVEL))
    if level != QUEUED:
        errors.append(f"LEVEL[1] reads {level} before the backward step, expected {QUEUED}")
    await check_step(env, backward, 1, behind, 1, errors, "backward step")
    due = (frame_of(SECONDS + 4) + 1) % CFG.sfn_frames
    after_backward = [env.make_request(due, 0, 0, 0, 1) for _ in range(FOLLOWING)]
    env.source.extend(after_backward)

    # Last edge on the new phase
    await env.until(alignments[5] + 200)
    status = await read_status(env)
    if status & txw_model.STATUS_STICKY:
        errors.append(f"STATUS {status:#06x} after the last edge")
    if await env.read_data(txw_model.PPS_ERROR) != 0:
        errors.append("PPS_ERROR not zero after an edge on the new phase")
    board = await env.finish(log=dut._log)

    model = board.time
    kinds = [alignment.kind for alignment in model.alignments]
    if kinds != ["lock", "absorb", "jump", "absorb", "jump", "absorb"]:
        errors.append(f"model alignments {kinds}")
    if model.time_jumps != [forward, backward]:
        errors.append(f"model time jumps {model.time_jumps}, expected {[forward, backward]}")
    irq_rises = rises(env.monitor["irq"], alignments[0], env.cycle)
    if irq_rises != [forward + 1, backward + 1]:
        errors.append(f"irq rose in cycles {irq_rises}, expected {[forward + 1, backward + 1]}")
    if first_high(env.monitor["time_valid"], alignments[0], env.cycle) != alignments[0] or \
            (env.monitor["time_valid"][alignments[0]:env.cycle + 1] != 1).any():
        errors.append("time_valid fell after the lock")
    fates = {record.tdata: record.fate for record in board.records}
    if [fates[tdata] for tdata in ahead + behind] != ["flushed"] * (2 * QUEUED):
        errors.append(f"queued requests ended {[fates[t] for t in ahead + behind]}")
    if [fates[tdata] for tdata in after_forward + after_backward] != \
            ["released"] * (2 * FOLLOWING):
        errors.append("requests after the steps not released on time")
    assert not errors, "\n".join(errors)
