# =============================================================================
# test_txw_disable.py : requests queued while releases stay disabled
# =============================================================================

import cocotb

from model import txw_model
from scaled_common import CFG, SECOND, pulses, read_status, start, watchdog

DISABLED_SECONDS = 5


@cocotb.test(**watchdog((DISABLED_SECONDS + 2) * SECOND + 4_000))
async def test_disabled_seconds(dut):
    """TXW-1: CTRL.ENABLE clear for five seconds, more than P/2, with
    requests of a DROP and a SEND class queued: every one ends dropped
    late and none is sent, then releases resume after the enable."""
    env = await start(dut, (DISABLED_SECONDS + 2) * SECOND + 4_000)
    edges = pulses(env, env.cycle + 40, 200, DISABLED_SECONDS + 2)
    alignment = edges[0] + 6
    frame = CFG.frame_start(200, 0)
    await env.until(alignment + 20)
    await env.set_class(0, open_advance=300, close_advance=100, enable=1, late_send=0)
    await env.set_class(1, open_advance=300, close_advance=100, enable=1, late_send=1)
    await env.set_enable(0)
    disabled_at = env.cycle

    queued = []
    for step in range(1, 7):
        for window_class in (0, 1):
            for _ in range(5):
                queued.append(env.make_request((frame + step) % CFG.sfn_frames, 0, 0, 0,
                                               window_class))
    env.source.extend(queued)
    await env.quiet(cycles=16)

    errors = []
    level = [await env.read_data(txw_model.class_reg(c, txw_model.LEVEL)) for c in (0, 1)]
    if level != [30, 30]:
        errors.append(f"LEVEL {level} with 30 requests of each class queued")
    await env.until(disabled_at + DISABLED_SECONDS * SECOND)
    level = [await env.read_data(txw_model.class_reg(c, txw_model.LEVEL)) for c in (0, 1)]
    if level != [0, 0]:
        errors.append(f"LEVEL {level} after five disabled seconds")
    await env.set_enable(1)
    enabled_at = env.cycle

    # Releases resume
    current = CFG.time_fields(env.time_model().now(env.cycle)).frame
    fresh = [env.make_request((current + 2) % CFG.sfn_frames, 0, 0, 0, c) for c in (0, 1)]
    env.source.extend(fresh)
    await env.until(enabled_at + 3 * CFG.frame)
    status = await read_status(env)
    board = await env.finish(log=dut._log)

    fates = {record.tdata: record.fate for record in board.records}
    wrong = [fates[tdata] for tdata in queued if fates[tdata] != "dropped_late"]
    if wrong:
        errors.append(f"{len(wrong)} queued requests not dropped late: {sorted(set(wrong))}")
    if any(fates[tdata] != "released" for tdata in fresh):
        errors.append(f"requests after the enable ended {[fates[t] for t in fresh]}")
    if not status & txw_model.STATUS_LATE or status & txw_model.STATUS_TIME_JUMP:
        errors.append(f"STATUS {status:#06x} after the disabled seconds")
    assert not errors, "\n".join(errors)
