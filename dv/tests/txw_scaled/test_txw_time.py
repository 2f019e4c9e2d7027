# =============================================================================
# test_txw_time.py : PPS alignment, time counters, holdover and wrap
# =============================================================================

import cocotb
import numpy as np

from model import txw_model
from scaled_common import CFG, SECOND, first_high, pulses, read_status, start, watchdog


def check_load(env, alignment, frame, errors, label, locked_before=False):
    """Time outputs around a loading alignment cycle."""
    monitor = env.monitor
    seen = tuple(int(monitor[name][alignment]) for name in
                 ("time_valid", "sym_tick", "time_frame", "time_subframe", "time_slot",
                  "time_symbol"))
    if seen != (1, 1, frame, 0, 0, 0):
        errors.append(f"{label}: outputs in alignment cycle {alignment} are {seen}, "
                      f"expected (1, 1, {frame}, 0, 0, 0)")
    if monitor["time_valid"][alignment - 1] != int(locked_before):
        errors.append(f"{label}: time_valid {monitor['time_valid'][alignment - 1]} in cycle "
                      f"{alignment - 1}")


# =============================================================================
# Alignment latency and frame numbering
# =============================================================================

@cocotb.test(**watchdog(8_000))
async def test_pps_latency(dut):
    """Alignment cycle E + 6 + PPS_DELAY exactly, frame numbering from
    seconds and FRAME_OFFSET, and a second edge restarting the countdown."""
    env = await start(dut, 8_000)
    errors = []

    edge = env.cycle + 40
    env.pps.pulse(edge, 7)
    alignment = edge + 6
    await env.until(alignment + 40)
    check_load(env, alignment, 12, errors, "PPS_DELAY 0")

    cases = ((37, 3, 7, 15), (1, 0, 1029, 4), (250, 1021, 1000, 13), (5, 0, 0xFFFFFFFF, 12))
    for delay, offset, seconds, frame in cases:
        await env.write(txw_model.CTRL, txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
        await env.write(txw_model.PPS_DELAY, delay)
        await env.write(txw_model.FRAME_OFFSET, offset)
        edge = env.cycle + 40
        env.pps.pulse(edge, seconds)
        alignment = edge + 6 + delay
        await env.until(alignment + 20)
        check_load(env, alignment, frame, errors, f"PPS_DELAY {delay}, seconds {seconds}")
        low = await env.read_data(txw_model.TIME_LO)
        if low & 0x3FF != frame or not low >> 31:
            errors.append(f"TIME_LO {low:#010x} after lock to frame {frame}")
        if await env.read_data(txw_model.PPS_ERROR) != 0:
            errors.append("PPS_ERROR not zero after a loading alignment")

    # Second edge during the countdown
    await env.write(txw_model.CTRL, txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
    await env.write(txw_model.PPS_DELAY, 300)
    first = env.cycle + 40
    env.pps.pulse(first, 20)
    env.pps.pulse(first + 100, 21)
    await env.until(first + 100 + 6 + 300 + 20)
    if first_high(env.monitor["time_valid"], first, first + 406) is not None:
        errors.append("first edge aligned although a second edge restarted the countdown")
    check_load(env, first + 406, (21 * 4) % 16, errors, "restarted countdown")
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)


# =============================================================================
# Drift and symbol ticks
# =============================================================================

@cocotb.test(**watchdog(4 * SECOND + 4_000))
async def test_zero_drift(dut):
    """PPS every second exactly: zero phase error at every alignment, no
    event, and every sym_tick on its table cycle."""
    env = await start(dut, 4 * SECOND + 4_000)
    edges = pulses(env, env.cycle + 40, 100, 4)
    errors = []
    await env.write(txw_model.IRQ_ENABLE, txw_model.STATUS_STICKY)
    for edge in edges:
        await env.until(edge + 6 + 10)
        error = await env.read_data(txw_model.PPS_ERROR)
        if error != 0:
            errors.append(f"PPS_ERROR {error:#x} after the edge at {edge}")
    await env.cycles(500)

    alignment = edges[0] + 6
    ticks = np.flatnonzero(env.monitor["sym_tick"][:env.cycle + 1] == 1)
    want = [alignment + slot * CFG.slot + CFG.symbol_start(k) for slot in range(3)
            for k in range(14)]
    if list(ticks[:len(want)]) != want:
        errors.append(f"first sym_tick cycles {list(ticks[:6])}, expected {want[:6]}")
    span = np.count_nonzero((ticks >= alignment) & (ticks < edges[-1] + 6))
    if span != 3 * 1120:
        errors.append(f"{span} symbol ticks in three seconds, expected {3 * 1120}")
    status = await read_status(env)
    if status & txw_model.STATUS_STICKY or not status & txw_model.STATUS_LOCKED:
        errors.append(f"STATUS {status:#06x} after drift-free seconds")
    if first_high(env.monitor["irq"], alignment, env.cycle) is not None:
        errors.append("irq raised during drift-free seconds")
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)


# =============================================================================
# Jitter
# =============================================================================

@cocotb.test(**watchdog(8 * SECOND + 4_000))
async def test_pps_jitter(dut):
    """TXW-2: PPS edges jittered by one cycle either way for eight
    seconds, with requests queued: no step, no event, no flush, and the
    phase error of each edge in PPS_ERROR."""
    env = await start(dut, 8 * SECOND + 4_000)
    rng = np.random.default_rng(21)
    jitter = [0] + [int(value) for value in rng.integers(-1, 2, size=7)]
    if 1 not in jitter or -1 not in jitter:
        jitter[1], jitter[2] = 1, -1
    edges = pulses(env, env.cycle + 40, 500, 8, jitter)
    alignment = edges[0] + 6
    frame = CFG.frame_start(500, 0)
    await env.write(txw_model.IRQ_ENABLE, txw_model.STATUS_STICKY)
    await env.until(alignment + 20)

    # One request per frame, each opening 100 cycles early, in two batches
    await env.set_class(0, open_advance=100, close_advance=0)
    sent = [env.make_request((frame + k) % CFG.sfn_frames, 0, 0, 0, 0) for k in range(1, 8)]
    env.source.extend(sent)
    errors = []
    for index, edge in enumerate(edges):
        await env.after(edge + 6 + 10)
        if index == 3:
            batch = [env.make_request((frame + k) % CFG.sfn_frames, 0, 0, 0, 0)
                     for k in range(13, 20)]
            env.source.extend(batch)
            sent += batch
        error = await env.read_data(txw_model.PPS_ERROR)
        want = jitter[index] & 0xFFFFFFFF
        if error != want:
            errors.append(f"edge {index}: PPS_ERROR {error:#x}, expected {want:#x}")
    await env.cycles(200)
    status = await read_status(env)
    if status & txw_model.STATUS_STICKY:
        errors.append(f"STATUS {status:#06x}: an event was raised by one-cycle jitter")
    if first_high(env.monitor["irq"], alignment, env.cycle) is not None:
        errors.append("irq raised by one-cycle jitter")
    board = await env.finish(log=dut._log)
    model = board.time
    if model.time_jumps or len(model.segments) != 1:
        errors.append("model found a step in a jitter test")
    if [record.fate for record in board.records].count("released") != len(sent):
        errors.append("not every request released on time under jitter")
    assert not errors, "\n".join(errors)


# =============================================================================
# Step, holdover and resynchronization
# =============================================================================

@cocotb.test(**watchdog(4 * SECOND + 4_000))
async def test_time_step(dut):
    """A 5-cycle step in the PPS gives one TIME_JUMP, a reload and a flush
    of the queued requests; the next edge on the new phase is absorbed."""
    env = await start(dut, 4 * SECOND + 4_000)
    edges = pulses(env, env.cycle + 40, 30, 4, [0, 0, 5, 5])
    alignment = edges[0] + 6
    jump = edges[2] + 6
    frame = CFG.frame_start(30, 0)
    await env.write(txw_model.IRQ_ENABLE, txw_model.STATUS_TIME_JUMP)
    await env.until(alignment + 20)
    await env.set_class(0, open_advance=100, close_advance=0)

    # Requests due after the jump, queued half a second before it
    await env.until(alignment + 6 * CFG.frame)
    queued = [env.make_request((frame + 13) % CFG.sfn_frames, 0, 0, 0, 0) for _ in range(10)]
    env.source.extend(queued)
    await env.until(jump + 20)
    errors = []
    # The sticky bit, and irq with it, rises in the cycle after its event
    rise = first_high(env.monitor["irq"], alignment, env.cycle)
    if rise != jump + 1:
        errors.append(f"irq for TIME_JUMP rose in cycle {rise}, alignment cycle {jump}")
    if await env.read_data(txw_model.PPS_ERROR) != 5:
        errors.append("PPS_ERROR not 5 after the step")
    check_load(env, jump, CFG.frame_start(32, 0), errors, "time jump", locked_before=True)
    after = [env.make_request((frame + 10) % CFG.sfn_frames, 0, 0, 0, 0) for _ in range(3)]
    env.source.extend(after)
    await env.write(txw_model.STATUS, txw_model.STATUS_TIME_JUMP)
    await env.until(edges[3] + 6 + 200)
    status = await read_status(env)
    if status & txw_model.STATUS_TIME_JUMP:
        errors.append("TIME_JUMP raised again by an edge on the new phase")
    board = await env.finish(log=dut._log)
    fates = {record.tdata: record.fate for record in board.records}
    if [fates[tdata] for tdata in queued] != ["flushed"] * len(queued):
        errors.append("queued requests not flushed by the time jump")
    if [fates[tdata] for tdata in after] != ["released"] * len(after):
        errors.append("requests after the time jump not released")
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(7 * SECOND + 4_000))
async def test_holdover(dut):
    """Holdover and MISSING_PPS set exactly one second plus PPS_TOLERANCE
    plus one cycle after the last alignment, raised once, releases going
    on, cleared by the next edge; then an edge in the holdover cycle
    itself wins, and an edge one cycle later does not."""
    env = await start(dut, 7 * SECOND + 4_000)
    base = env.cycle + 40
    edges = [base, base + SECOND, base + 4 * SECOND]
    for edge in edges:
        env.pps.pulse(edge, 60 + (edge - base) // SECOND)
    alignment = base + 6
    last = edges[1] + 6
    entry = last + SECOND + 1 + 1
    frame = CFG.frame_start(60, 0)
    await env.write(txw_model.IRQ_ENABLE, txw_model.STATUS_MISSING_PPS)
    await env.until(alignment + 20)

    # Requests due during the holdover, queued at frame 6
    await env.set_class(0, open_advance=100, close_advance=0)
    await env.until(alignment + 6 * CFG.frame)
    during = [env.make_request((frame + 10 + k) % CFG.sfn_frames, 0, 0, 0, 0)
              for k in range(4)]
    env.source.extend(during)

    errors = []
    await env.until(entry + 40)
    rise = first_high(env.monitor["irq"], alignment, env.cycle)
    if rise != entry + 1:
        errors.append(f"irq for MISSING_PPS rose in cycle {rise}, expected {entry + 1}")
    status = await read_status(env)
    held = txw_model.STATUS_HOLDOVER | txw_model.STATUS_MISSING_PPS | txw_model.STATUS_LOCKED
    if status & held != held:
        errors.append(f"STATUS {status:#06x} in holdover")
    await env.write(txw_model.STATUS, txw_model.STATUS_MISSING_PPS)
    await env.until(edges[2] + 6 - 20)
    status = await read_status(env)
    if status & txw_model.STATUS_MISSING_PPS or not status & txw_model.STATUS_HOLDOVER:
        errors.append(f"STATUS {status:#06x} late in the holdover: MISSING_PPS raised again "
                      "or HOLDOVER cleared")
    await env.until(edges[2] + 6 + 20)
    status = await read_status(env)
    if status & (txw_model.STATUS_HOLDOVER | txw_model.STATUS_TIME_JUMP):
        errors.append(f"STATUS {status:#06x} after the edge that ends the holdover")

    # Edge aligning in the very cycle of the holdover entry
    await env.write(txw_model.PPS_TOLERANCE, 3)
    exit_alignment = edges[2] + 6
    race = exit_alignment + SECOND + 3 + 1
    env.pps.pulse(race - 6, 60 + 5)
    await env.until(race + 40)
    status = await read_status(env)
    if status & (txw_model.STATUS_HOLDOVER | txw_model.STATUS_MISSING_PPS):
        errors.append(f"STATUS {status:#06x}: holdover entered in the cycle of an alignment")
    if not status & txw_model.STATUS_TIME_JUMP or await env.read_data(txw_model.PPS_ERROR) != 4:
        errors.append("alignment in the holdover cycle not compared as usual (error 4)")

    # Edge aligning one cycle after the holdover cycle
    await env.write(txw_model.STATUS, txw_model.STATUS_STICKY)
    late_entry = race + SECOND + 3 + 1
    env.pps.pulse(late_entry + 1 - 6, 60 + 6)
    await env.until(late_entry + 40)
    status = await read_status(env)
    if not status & txw_model.STATUS_MISSING_PPS or status & txw_model.STATUS_HOLDOVER:
        errors.append(f"STATUS {status:#06x} after an alignment one cycle after the holdover "
                      f"cycle {late_entry}: MISSING_PPS must be set and HOLDOVER clear")
    rise = first_high(env.monitor["irq"], race + 40, env.cycle)
    if rise != late_entry + 1:
        errors.append(f"irq for MISSING_PPS rose in cycle {rise}, expected {late_entry + 1}")
    board = await env.finish(log=dut._log)
    if board.time.holdovers != [[entry, exit_alignment], [late_entry, late_entry + 1]]:
        errors.append(f"model holdovers {board.time.holdovers}")
    fates = [record.fate for record in board.records]
    if fates.count("released") != len(during):
        errors.append(f"requests due in the holdover ended {fates}")
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(2 * SECOND + 4_000))
async def test_resync(dut):
    """CTRL.RESYNC clears LOCKED in its effect cycle and flushes; requests
    meanwhile are dropped as unlocked; the next edge reloads off the old
    phase."""
    env = await start(dut, 2 * SECOND + 4_000)
    edge = env.cycle + 40
    env.pps.pulse(edge, 3)
    alignment = edge + 6
    frame = CFG.frame_start(3, 0)
    await env.until(alignment + 20)
    await env.set_class(0, open_advance=100, close_advance=0)
    queued = [env.make_request((frame + 2) % CFG.sfn_frames, 0, 0, 0, 0) for _ in range(5)]
    env.source.extend(queued)
    await env.cycles(40)
    effect = env.cycle + 10
    await env.until(effect - 2)
    await env.write_at(effect, txw_model.CTRL, txw_model.CTRL_RESYNC | txw_model.CTRL_ENABLE)
    dropped = [env.make_request((frame + 2) % CFG.sfn_frames, 0, 0, 0, 1) for _ in range(3)]
    env.source.extend(dropped)
    await env.cycles(40)
    errors = []
    valid = env.monitor["time_valid"]
    if valid[effect - 1] != 1 or valid[effect] != 0:
        errors.append(f"time_valid {valid[effect - 1]} then {valid[effect]} around the "
                      f"RESYNC effect cycle {effect}")
    if first_high(env.monitor["sym_tick"], effect, env.cycle) is not None:
        errors.append("sym_tick while unlocked")
    relock = edge + SECOND + 123
    env.pps.pulse(relock, 4)
    await env.until(relock + 6 + 20)
    check_load(env, relock + 6, CFG.frame_start(4, 0), errors, "relock")
    if await env.read_data(txw_model.PPS_ERROR) != 0:
        errors.append("PPS_ERROR not zero after the relock")
    board = await env.finish(log=dut._log)
    fates = {record.tdata: (record.verdict, record.fate) for record in board.records}
    if any(fates[tdata] != ("accepted", "flushed") for tdata in queued):
        errors.append("queued requests not flushed by RESYNC")
    if any(fates[tdata][0] != "unlocked" for tdata in dropped):
        errors.append("requests after RESYNC not dropped as unlocked")
    assert not errors, "\n".join(errors)


# =============================================================================
# SFN wrap
# =============================================================================

@cocotb.test(**watchdog(14_000))
async def test_sfn_wrap(dut):
    """Time and windows across the wrap of now from P - 1 to 0: frame 15
    to frame 0, windows opening before the wrap for targets after it, order
    across the wrap, a frame 15 target after frame 0 dropped for order, and
    frame 16 invalid."""
    env = await start(dut, 14_000)
    edge = env.cycle + 40
    await env.write(txw_model.FRAME_OFFSET, 2)
    env.pps.pulse(edge, 3)
    alignment = edge + 6
    frame = CFG.frame_start(3, 2)
    assert frame == 14
    await env.until(alignment + 20)
    await env.set_class(0, open_advance=100, close_advance=0)
    await env.set_class(1, open_advance=60, close_advance=10)
    period = CFG.period
    targets = [period - 208, 0, 228]
    fields = [CFG.time_fields(t) for t in targets]
    sent = [env.make_request(f.frame, f.subframe, f.slot, f.symbol, 0) for f in fields]
    straddle = env.make_request(0, 0, 0, 1, 1)
    backwards = env.make_request(15, 9, 1, 13, 0)
    beyond = env.make_request(CFG.sfn_frames, 0, 0, 0, 2)
    env.source.extend(sent + [straddle])
    await env.cycles(40)
    env.source.extend([backwards, beyond])
    wrap = alignment + period - frame * CFG.frame
    await env.until(wrap + 400)
    board = await env.finish(log=dut._log)

    errors = []
    index = {record.tdata: record for record in board.records}
    for target, tdata in zip(targets, sent):
        opening = alignment + (target - 100 - frame * CFG.frame) % period
        record = index[tdata]
        if record.beat is None or record.beat.first != opening:
            errors.append(f"target {target}: beat {record.beat}, expected in cycle {opening}")
    if index[straddle].fate != "released":
        errors.append(f"window across the wrap ended {index[straddle].fate}")
    if index[backwards].verdict != "order":
        errors.append("frame 15 target after frame 0 not dropped for order")
    if index[beyond].verdict != "invalid":
        errors.append("frame 16 not classified invalid by the model")
    frames = env.monitor["time_frame"]
    if frames[wrap - 1] != 15 or frames[wrap] != 0:
        errors.append(f"frame {frames[wrap - 1]} then {frames[wrap]} at the wrap")
    assert not errors, "\n".join(errors)
