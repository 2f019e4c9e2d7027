# =============================================================================
# test_txw_release.py : lock, release timing, order, late and drop cases
# =============================================================================

import cocotb

from model import txw_model
from model.txw_model import TxwRequest
from tb.txw_env import TxwEnv
from txw_common import (CFG, FRAME, SECONDS, LockTime, locked_env, read_status,
                        records_of, set_window, symbol, watchdog)

FRAME_EARLY = 3

# =============================================================================
# Lock and first releases
# =============================================================================


@cocotb.test(**watchdog(6_000))
async def test_lock_and_release(dut):
    """Lock from one PPS with the default configuration, then requests for
    the next symbols of every class, their windows opening 1,000 cycles on."""
    env, time = await locked_env(dut, 6_000)
    align = time.alignment
    errors = []

    status = await read_status(env)
    if not status & txw_model.STATUS_LOCKED or await env.read_data(txw_model.PPS_ERROR) != 0:
        errors.append(f"STATUS {status:#x} or PPS_ERROR wrong after the lock")
    low = await env.read(txw_model.TIME_LO)
    high = await env.read_data(txw_model.TIME_HI)
    now = time.now(low.capture)
    fields = CFG.time_fields(now)
    want = (fields.frame | fields.subframe << 10 | fields.slot << 14 | fields.symbol << 16
            | 1 << 31)
    if low.data != want or high != now:
        errors.append(f"time snapshot of cycle {low.capture}: TIME_LO {low.data:#010x} "
                      f"TIME_HI {high}, expected {want:#010x} and {now}")

    openings = [align + 1_000 + 300 * c for c in range(4)]
    targets = [symbol(c + 1) for c in range(4)]
    for c in range(4):
        await set_window(env, time, c, targets[c], openings[c])
    sent = {c: [env.request_at(targets[c], c) for _ in range(5)] for c in range(4)}
    for c in range(4):
        env.source.extend(sent[c])
    await env.quiet(cycles=8)
    for c in range(4):
        level = await env.read_data(txw_model.class_reg(c, txw_model.LEVEL))
        if level != 5:
            errors.append(f"LEVEL[{c}] reads {level} with five requests queued")
    status = await read_status(env)
    if status & txw_model.STATUS_IDLE:
        errors.append("STATUS.IDLE set with requests queued")

    await env.until(openings[-1] + 100)
    if not await read_status(env) & txw_model.STATUS_IDLE:
        errors.append("STATUS.IDLE clear after every request left")
    board = await env.finish(log=dut._log)
    for c in range(4):
        for offset, record in enumerate(records_of(board, sent[c])):
            beat = record.beat
            if beat is None or beat.first != openings[c] + offset or beat.tuser:
                errors.append(f"class {c} request {offset}: beat {beat}, expected in cycle "
                              f"{openings[c] + offset} on time")
    assert not errors, "\n".join(errors)


# =============================================================================
# Exact opening and late entry
# =============================================================================

@cocotb.test(**watchdog(6_000))
async def test_exact_opening(dut):
    """A lone head rises on TVALID in exactly the cycle its window opens,
    and a request entering an open window leaves within 8 cycles."""
    env, time = await locked_env(dut, 6_000)
    align = time.alignment
    target = symbol(1)
    openings = [align + 400 + 200 * c + 3 * c for c in range(4)]
    for c in range(4):
        await set_window(env, time, c, target, openings[c])
    lone = [env.request_at(target, c) for c in range(4)]
    for c in range(4):
        env.source.push(lone[c], at=openings[c] - 60 + 10 * c)
    await env.until(openings[-1] + 100)

    entry = env.request_at(target, 2)
    entry_at = env.cycle + 5
    env.source.push(entry, at=entry_at)
    await env.until(entry_at + 60)
    board = await env.finish(log=dut._log)

    errors = []
    for c, record in enumerate(records_of(board, lone)):
        checked = [opening for item, opening in board.openings if item is record]
        if checked != [openings[c]]:
            errors.append(f"class {c}: exact-opening check not applied by the model ({checked})")
    record = records_of(board, [entry])[0]
    if record not in board.late_entries:
        errors.append("late-entry request not covered by the model's late-entry check")
    if record.beat is None or not record.cycle < record.beat.first <= record.cycle + 8:
        errors.append(f"late entry transferred in cycle {record.cycle}, beat {record.beat}")
    assert not errors, "\n".join(errors)


# =============================================================================
# Burst release and intake rate
# =============================================================================

@cocotb.test(**watchdog(8_000))
async def test_burst_and_intake(dut):
    """TXW-4: 64 requests of one class opening together leave in 64
    consecutive cycles; the intake takes one request a cycle; the stream
    stalls after 64 to 68 requests of one full class."""
    env, time = await locked_env(dut, 8_000)
    target = symbol(1)
    errors = []

    # Burst of one class
    start = env.cycle + 40
    opening = burst_opening = start + 64 + 40
    await set_window(env, time, 0, target, opening)
    burst = [env.request_at(target, 0) for _ in range(64)]
    env.source.push(burst[0], at=start)
    env.source.extend(burst[1:])
    await env.until(opening + 100)
    cycles = [cycle for cycle, _ in env.source.transfers[-64:]]
    if cycles != list(range(start, start + 64)):
        errors.append(f"burst intake not one a cycle: cycles {cycles[0]} to {cycles[-1]}, "
                      f"{len(env.source.stalls)} stalls")

    # Four classes round robin
    start = env.cycle + 60
    opening = start + 240 + 40
    for c in range(4):
        await set_window(env, time, c, target, opening)
    mixed = [env.request_at(target, index % 4) for index in range(240)]
    env.source.push(mixed[0], at=start)
    env.source.extend(mixed[1:])
    await env.until(opening + 400)
    cycles = [cycle for cycle, _ in env.source.transfers[-240:]]
    if cycles != list(range(start, start + 240)):
        errors.append("intake of four classes not one request a cycle")

    # One class filled past its depth
    start = env.cycle + 60
    opening = start + 400
    await set_window(env, time, 2, target, opening)
    await set_window(env, time, 3, target, opening)
    fill = [env.request_at(target, 2) for _ in range(72)]
    behind = [env.request_at(target, 3) for _ in range(4)]
    stalls_before = len(env.source.stalls)
    env.source.push(fill[0], at=start)
    env.source.extend(fill[1:] + behind)
    await env.until(start + 300)
    new_stalls = env.source.stalls[stalls_before:]
    taken = [cycle for cycle, _ in env.source.transfers if cycle >= start]
    if not new_stalls:
        errors.append("request stream never stalled with 72 requests of one class queued")
    else:
        accepted = len([cycle for cycle in taken if cycle < new_stalls[0]])
        if not CFG.queue_depth <= accepted <= CFG.queue_depth + 4:
            errors.append(f"{accepted} requests accepted before the first stall, expected "
                          f"{CFG.queue_depth} to {CFG.queue_depth + 4}")
        if len(taken) > CFG.queue_depth + 4:
            errors.append(f"{len(taken)} requests taken while the class was full")
    level = await env.read_data(txw_model.class_reg(2, txw_model.LEVEL))
    if level != CFG.queue_depth:
        errors.append(f"LEVEL[2] reads {level} with the queue full")
    await env.until(opening + 400)
    board = await env.finish(log=dut._log)

    burst_records = records_of(board, burst)
    if (burst_records[0], burst_opening) not in board.openings:
        errors.append("exact-opening check not applied by the model to the burst head")
    for offset, record in enumerate(burst_records):
        beat = record.beat
        if beat is None or beat.first != burst_opening + offset or beat.taken != beat.first:
            errors.append(f"burst request {offset}: beat {beat}, expected in cycle "
                          f"{burst_opening + offset}")
            break
    order = [record.window_class for record in sorted(records_of(board, mixed),
                                                        key=lambda r: r.beat.first)]
    if order != sorted(order):
        errors.append("equal close times not released lowest class first")
    assert not errors, "\n".join(errors)


# =============================================================================
# Late SEND head against on-time heads
# =============================================================================

@cocotb.test(**watchdog(6_000))
async def test_late_send_ranks_first(dut):
    """TXW-3: a late SEND head of class 0 goes before 64 on-time heads of
    class 1 under 50% TREADY, and the next class 0 request, due soon,
    leaves on time."""
    env, time = await locked_env(dut, 6_000, backpressure=0.5, seed=3)
    target = symbol(1)
    start = env.cycle + 40
    opening = start + 64 + 30
    await set_window(env, time, 1, target, opening, closing=opening + 5_000)
    await env.set_class(0, enable=1, late_send=1)
    queued = [env.request_at(target, 1) for _ in range(64)]
    env.source.push(queued[0], at=start)
    env.source.extend(queued[1:])

    await env.until(opening + 20)
    closing = env.cycle - 500
    await set_window(env, time, 0, target, closing - 100, closing)
    late = env.request_at(target, 0)
    env.source.push(late, gap=10)
    await env.wait_for(lambda: env.source.empty, 100, "late request transfer")
    await env.cycles(10)
    due = env.cycle + 40
    await set_window(env, time, 0, target, env.cycle - 1_000, due)
    soon = env.request_at(target, 0)
    env.source.push(soon, gap=10)
    await env.until(opening + 400)
    board = await env.finish(log=dut._log)

    errors = []
    late_record, soon_record = records_of(board, [late, soon])
    last_class1 = max(record.beat.first for record in records_of(board, queued))
    if late_record.beat is None or late_record.beat.tuser != 1:
        errors.append(f"late SEND head beat {late_record.beat}, expected TUSER 1")
    elif late_record.beat.first > last_class1:
        errors.append("late SEND head left after every on-time head of class 1")
    if soon_record.beat is None or soon_record.beat.tuser != 0:
        errors.append(f"next class 0 request beat {soon_record.beat}, expected on time")
    elif soon_record.beat.first > last_class1:
        errors.append("next class 0 request waited for every class 1 head")
    assert not errors, "\n".join(errors)


# =============================================================================
# Late requests
# =============================================================================

@cocotb.test(**watchdog(8_000))
async def test_late_drop_and_send(dut):
    """Late requests of DROP and SEND classes: late on arrival, empty
    windows, closes passing while disabled or behind a stopped stream."""
    env, time = await locked_env(dut, 8_000)
    target = symbol(1)
    errors = []
    await env.set_class(0, enable=1, late_send=0)
    await env.set_class(1, enable=1, late_send=1)
    await env.set_class(2, enable=1, late_send=0)
    await env.set_class(3, enable=1, late_send=1)

    # Late on arrival
    closing = env.cycle - 200
    await set_window(env, time, 0, target, closing - 300, closing)
    await set_window(env, time, 1, target, closing - 300, closing)
    arrival = [env.request_at(target, c) for _ in range(3) for c in (0, 1)]
    env.source.extend(arrival)
    await env.quiet(cycles=40)

    # Empty windows, opening one cycle after the close
    closing = env.cycle + 300
    for c in (2, 3):
        close = time.advance(target, closing)
        await env.set_class(c, open_advance=close - 1, close_advance=close)
    empty = [env.request_at(target, c) for _ in range(3) for c in (2, 3)]
    env.source.extend(empty)
    await env.until(closing + 60)

    # Closes passing while CTRL.ENABLE is clear
    await env.set_enable(0)
    opening = env.cycle + 40
    for c in (0, 1):
        await set_window(env, time, c, target, opening, opening + 100)
    disabled = [env.request_at(target, c) for _ in range(4) for c in (0, 1)]
    env.source.extend(disabled)
    await env.until(opening + 300)
    await env.set_enable(1)
    await env.cycles(40)

    # Closes passing behind a stopped stream
    stop = env.cycle + 20
    opening = stop + 30
    env.sink.ready_pattern = lambda cycle: not stop <= cycle < opening + 120
    await set_window(env, time, 1, target, opening, opening + 10)
    stopped = [env.request_at(target, 1) for _ in range(6)]
    env.source.extend(stopped)
    await env.until(opening + 200)
    env.sink.ready_pattern = None
    status = await read_status(env)
    board = await env.finish(log=dut._log)

    fates = {record.tdata: (record.fate, record.beat) for record in board.records}
    for tdata in arrival + empty:
        request = TxwRequest.unpack(tdata)
        want = "released_late" if request.window_class in (1, 3) else "dropped_late"
        if fates[tdata][0] != want:
            errors.append(f"class {request.window_class} late request ended "
                          f"{fates[tdata][0]}, expected {want}")
    for tdata in disabled:
        if fates[tdata][0] != "dropped_late":
            errors.append(f"request closing while disabled ended {fates[tdata][0]}")
    stopped_fates = [fates[tdata][0] for tdata in stopped]
    if stopped_fates[0] != "released" or "released_late" not in stopped_fates:
        errors.append(f"requests behind the stopped stream ended {stopped_fates}")
    if not status & txw_model.STATUS_LATE:
        errors.append("STATUS.LATE clear after late requests")
    assert not errors, "\n".join(errors)


# =============================================================================
# Intake drops
# =============================================================================

@cocotb.test(**watchdog(6_000))
async def test_intake_drops(dut):
    """Invalid, unlocked and out-of-order requests with their counters,
    sticky bits, W1C, irq and STATS_CLEAR."""
    env = TxwEnv(dut, CFG, max_cycles=6_000)
    await env.start()
    errors = []
    await env.write(txw_model.IRQ_ENABLE, txw_model.STATUS_UNLOCKED)

    # Unlocked, and invalid before anything else
    early = [env.make_request(FRAME_EARLY, 0, 0, 1, c) for c in range(3)]
    early.append(env.make_request(FRAME_EARLY, 0, 0, 14, 0))
    env.source.extend(early)
    await env.quiet(cycles=8)
    status = await read_status(env)
    want = txw_model.STATUS_UNLOCKED | txw_model.STATUS_INVALID
    if status & txw_model.STATUS_STICKY != want:
        errors.append(f"STATUS {status:#06x} after unlocked and invalid requests")
    if env.monitor["irq"][env.cycle] != 1:
        errors.append("irq low with STATUS.UNLOCKED enabled")
    await env.write(txw_model.STATUS, txw_model.STATUS_UNLOCKED)
    await env.cycles(2)
    status = await read_status(env)
    if status & txw_model.STATUS_STICKY != txw_model.STATUS_INVALID:
        errors.append(f"STATUS {status:#06x} after W1C of UNLOCKED")
    if env.monitor["irq"][env.cycle] != 0:
        errors.append("irq high after its only enabled bit was cleared")
    await env.write(txw_model.STATUS, txw_model.STATUS_INVALID)

    time = LockTime(await env.lock(SECONDS))

    # Invalid fields and a disabled class
    await env.set_class(3, enable=0)
    bad = [env.make_request(FRAME_EARLY + 1, subframe, 0, 0, 0) for subframe in (10, 15)]
    bad += [env.make_request(FRAME_EARLY + 1, 0, slot, 0, 1) for slot in (2, 3)]
    bad += [env.make_request(FRAME_EARLY + 1, 0, 0, sym, 2) for sym in (14, 15)]
    bad += [env.make_request(FRAME_EARLY + 1, 0, 0, 1, 3)]
    env.source.extend(bad)
    await env.quiet(cycles=8)
    await env.set_class(3, enable=1)

    # Order within a class, and after a flush
    opening = env.cycle + 200
    for c in (0, 1):
        await set_window(env, time, c, symbol(3), opening, opening + 2_000)
    ordered = [env.make_request(FRAME, 0, 0, 3, 0), env.make_request(FRAME, 0, 0, 2, 0),
               env.make_request(FRAME, 0, 0, 3, 0),
               env.make_request(FRAME, 0, 0, 1, 1), env.make_request(FRAME, 0, 0, 3, 1),
               env.make_request(FRAME, 0, 0, 2, 1)]
    env.source.extend(ordered)
    await env.quiet(cycles=8)
    await env.write(txw_model.CTRL, txw_model.CTRL_FLUSH | txw_model.CTRL_ENABLE)
    after = [env.make_request(FRAME, 0, 0, 3, 0, reserved=0x3FF),
             env.make_request(FRAME, 0, 0, 2, 0), env.make_request(FRAME, 0, 0, 3, 0)]
    env.source.extend(after)
    await env.until(opening + 300)
    status = await read_status(env)
    board = await env.finish(log=dut._log)

    verdicts = [record.verdict for record in records_of(board, early + bad + ordered + after)]
    want = ["unlocked"] * 3 + ["invalid"] * 8 + ["accepted", "order", "accepted",
                                                 "accepted", "accepted", "order",
                                                 "accepted", "order", "accepted"]
    if verdicts != want:
        errors.append(f"model verdicts {verdicts} differ from the test's plan")
    certain, possible = board.sticky_events()
    sticky = {name for name, bit in txw_model.STICKY_BITS.items() if status & bit}
    if not certain <= sticky <= possible:
        errors.append(f"sticky bits {sorted(sticky)}, expected {sorted(certain)}")
    reserved = records_of(board, [after[0]])[0]
    if reserved.fate != "released":
        errors.append(f"request with reserved bits set ended {reserved.fate}")

    # Statistics clear keeps the sticky bits
    await env.write(txw_model.CTRL, txw_model.CTRL_STATS_CLEAR | txw_model.CTRL_ENABLE)
    counters = await env.read_counters()
    if any(counters.values()):
        errors.append(f"counters after STATS_CLEAR: {counters}")
    if await read_status(env) & txw_model.STATUS_STICKY != status & txw_model.STATUS_STICKY:
        errors.append("STATS_CLEAR changed the sticky bits")
    assert not errors, "\n".join(errors)


# =============================================================================
# Enable
# =============================================================================

@cocotb.test(**watchdog(6_000))
async def test_enable_toggles(dut):
    """CTRL.ENABLE cleared and set while heads of a DROP and a SEND class
    wait under 50% TREADY: nothing is presented after the clearing write's
    effect cycle, closes passing while disabled drop, and the first request
    after the setting write comes within 4 cycles."""
    env, time = await locked_env(dut, 6_000, backpressure=0.5, seed=5)
    target = symbol(1)
    await env.set_class(1, enable=1, late_send=1)
    opening = env.cycle + 120
    await set_window(env, time, 0, target, opening, opening + 150)
    await set_window(env, time, 1, target, opening, opening + 400)
    sent = [env.request_at(target, index % 2) for index in range(80)]
    env.source.extend(sent)

    toggles = [(opening + 20, 0), (opening + 60, 1), (opening + 62, 0), (opening + 200, 1),
               (opening + 230, 0), (opening + 420, 1)]
    for effect, value in toggles:
        await env.until(effect - 2)
        await env.write_at(effect, txw_model.CTRL, value, strb=1)
    env.sink.set_backpressure(0.0)
    await env.until(opening + 600)
    board = await env.finish(log=dut._log)

    errors = []
    beats = sorted(record.beat.first for record in board.records if record.beat)
    for (cleared, _), (restored, _) in zip(toggles[0::2], toggles[1::2]):
        inside = [cycle for cycle in beats if cleared < cycle < restored]
        if inside:
            errors.append(f"beats presented in cycles {inside[:5]} while disabled from "
                          f"{cleared} to {restored}")
    late = [record for record in board.records if record.fate == "dropped_late"]
    if not late:
        errors.append("no request dropped late while disabled")
    assert not errors, "\n".join(errors)
