# =============================================================================
# test_txw_status.py : IDLE, W1C, STATS_CLEAR and reset in traffic
# =============================================================================

import cocotb

from model import txw_model
from tb.txw_env import TxwEnv
from txw_common import (CFG, SECONDS, LockTime, locked_env, read_status, records_of,
                        set_window, symbol, watchdog)

READ_END = 120
HOLD = 40
CLEAR_OFFSETS = (-4, -3, -2, -1, 0, 1, 2, 3)
FAR = 50_000


async def read_loop(env, offset, last, log):
    """Reads one register back to back until the capture passes last,
    logging (first access cycle, data)."""
    while env.cycle < last:
        result = await env.read(offset)
        log.append((result.capture, result.data))


# =============================================================================
# IDLE over a request's life
# =============================================================================

@cocotb.test(**watchdog(4_000))
async def test_idle_lifetime(dut):
    """A lone request transferred 300 cycles before its window opens, with
    TREADY low from before the opening for 40 cycles. STATUS is read back to
    back throughout: IDLE reads 0 in every read from the cycle after the
    transfer to the handshake, and 1 before the transfer and after the
    handshake. The read in the transfer cycle itself is not checked, as
    the request is then still on the bus."""
    env, time = await locked_env(dut, 4_000)
    target = symbol(1)
    opening = env.cycle + 500
    await set_window(env, time, 0, target, opening, opening + 2_000)
    env.sink.ready_pattern = lambda cycle: not opening - 5 <= cycle < opening + HOLD
    lone = env.request_at(target, 0)
    env.source.push(lone, at=opening - 300)
    reads = []
    await read_loop(env, txw_model.STATUS, opening + READ_END, reads)
    env.sink.ready_pattern = None
    board = await env.finish(log=dut._log)

    errors = []
    record = records_of(board, [lone])[0]
    beat = record.beat
    if beat is None or beat.taken is None:
        raise AssertionError(f"lone request never completed: {beat}")
    if beat.first != opening or beat.taken != opening + HOLD:
        errors.append(f"beat presented in cycle {beat.first} and taken in {beat.taken}, "
                      f"expected {opening} and {opening + HOLD}")
    held = [(cycle, data) for cycle, data in reads if record.cycle < cycle <= beat.taken]
    empty = [(cycle, data) for cycle, data in reads
             if cycle < record.cycle or cycle > beat.taken]
    on_stream = [cycle for cycle, _ in held if cycle >= beat.first]
    if len(held) < 100 or len(on_stream) < 10 or len(empty) < 10:
        errors.append(f"too few reads: {len(held)} with the request held, "
                      f"{len(on_stream)} of them on the stream, {len(empty)} empty")
    wrong = [cycle for cycle, data in held if data & txw_model.STATUS_IDLE]
    if wrong:
        errors.append(f"IDLE reads 1 in cycles {wrong[:8]} ({len(wrong)} reads) while the "
                      f"request transferred in cycle {record.cycle} was held until "
                      f"cycle {beat.taken}")
    wrong = [cycle for cycle, data in empty if not data & txw_model.STATUS_IDLE]
    if wrong:
        errors.append(f"IDLE reads 0 in cycles {wrong[:8]} with nothing held")
    unlocked = [cycle for cycle, data in reads if not data & txw_model.STATUS_LOCKED]
    if unlocked:
        errors.append(f"LOCKED reads 0 in cycles {unlocked[:8]}")
    assert not errors, "\n".join(errors)


# =============================================================================
# W1C against a new event
# =============================================================================

def sticky_expected(cycle, preset, event, effect):
    """TIME_JUMP bit in a cycle, for an event in cycle event and a W1C whose
    effect cycle is effect. An event shows from the cycle after it, and a
    W1C in the event's own cycle loses."""
    value = preset
    if cycle >= effect:
        value = 0
    if cycle >= event + 1 and not (cycle >= effect > event + 1):
        value = 1
    return value


@cocotb.test(**watchdog(8_000))
async def test_w1c_against_event(dut):
    """STATUS.TIME_JUMP cleared by a W1C whose access phase is one cycle
    before, in and one cycle after a time jump's alignment cycle, with the
    bit set or clear beforehand. irq, enabled for TIME_JUMP alone, shows
    the bit in every cycle."""
    env, _ = await locked_env(dut, 8_000)
    await env.write(txw_model.IRQ_ENABLE, txw_model.STATUS_TIME_JUMP)
    irq = env.monitor["irq"]
    errors = []

    # First jump sets the bit
    edge = env.cycle + 40
    env.pps.pulse(edge, SECONDS)
    jump = edge + CFG.pps_latency
    await env.until(jump + 20)
    if (irq[jump], irq[jump + 1]) != (0, 1):
        errors.append(f"first jump: irq {irq[jump]} then {irq[jump + 1]} in cycles {jump} "
                      "and after, expected 0 then 1")

    trials = ((-1, 1), (0, 1), (1, 1), (0, 0))
    for offset, preset in trials:
        if not preset:
            await env.write(txw_model.STATUS, txw_model.STATUS_TIME_JUMP)
        edge = env.cycle + 60
        env.pps.pulse(edge, SECONDS)
        jump = edge + CFG.pps_latency
        effect = jump + offset + 1
        await env.until(effect - 10)
        await env.write_at(effect, txw_model.STATUS, txw_model.STATUS_TIME_JUMP)
        await env.until(jump + 20)
        label = f"W1C access phase at jump {offset:+d}, bit {'set' if preset else 'clear'} before"
        if env.time_model().time_jumps[-1] != jump:
            errors.append(f"{label}: model has no jump in cycle {jump}")
        seen = [int(irq[cycle]) for cycle in range(jump - 3, jump + 6)]
        want = [sticky_expected(cycle, preset, jump, effect)
                for cycle in range(jump - 3, jump + 6)]
        if seen != want:
            errors.append(f"{label}: irq in cycles {jump - 3} to {jump + 5} is {seen}, "
                          f"expected {want}")
        status = await read_status(env)
        if bool(status & txw_model.STATUS_TIME_JUMP) != bool(want[-1]):
            errors.append(f"{label}: STATUS {status:#06x} after the trial")
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)


# =============================================================================
# STATS_CLEAR against an increment
# =============================================================================

@cocotb.test(**watchdog(10_000))
async def test_stats_clear_increment(dut):
    """STATS_CLEAR with one invalid request transferred at an offset of -4
    to +3 cycles from the clear's access phase, after an earlier invalid
    request that was already counted. The cycle in which DROP_INVALID
    counts a request is not given, so the checks are those that follow
    from the rules alone: the earlier request is gone, a request transferred
    in or after the effect cycle is counted, the outcome does not fall as
    the offset grows, and the sticky bit is untouched. The count must also
    agree with the INVALID event, whose bit shows one cycle after it
    (irq enabled for INVALID): counted exactly when that event falls in or
    after the effect cycle."""
    env, _ = await locked_env(dut, 10_000)
    await env.write(txw_model.IRQ_ENABLE, txw_model.STATUS_INVALID)
    irq = env.monitor["irq"]
    errors = []
    outcomes = []
    for offset in CLEAR_OFFSETS:
        access = env.cycle + 300
        earlier = env.make_request(0, 0, 0, 14, 0)
        env.source.push(earlier, at=access - 200)
        await env.until(access - 60)
        before = await env.read_data(txw_model.DROP_INVALID)
        if before == 0:
            errors.append(f"offset {offset:+d}: DROP_INVALID still 0 140 cycles after an "
                          "invalid transfer")
        cleared = await env.write(txw_model.STATUS, txw_model.STATUS_INVALID)

        probe = env.make_request(0, 0, 0, 15, 1)
        env.source.push(probe, at=access + offset)
        await env.write_at(access + 1, txw_model.CTRL,
                           txw_model.CTRL_STATS_CLEAR | txw_model.CTRL_ENABLE)
        await env.until(access + 40)
        count = await env.read_data(txw_model.DROP_INVALID)
        status = await read_status(env)
        transfer = next((cycle for cycle, tdata in env.source.transfers if tdata == probe),
                        None)
        label = f"offset {offset:+d} (transfer {transfer}, access phase {access})"
        if transfer != access + offset:
            raise AssertionError(f"{label}: probe not transferred in its cycle")
        if (irq[cleared.effect:transfer + 1] != 0).any():
            errors.append(f"{label}: STATUS.INVALID set between its W1C and the probe")
        if count not in (0, 1):
            errors.append(f"{label}: DROP_INVALID reads {count} after the clear")
        if transfer >= access + 1 and count != 1:
            errors.append(f"{label}: request transferred in or after the effect cycle not "
                          f"counted (DROP_INVALID {count})")
        if not status & txw_model.STATUS_INVALID:
            errors.append(f"{label}: STATUS.INVALID clear after the probe")
        window = irq[cleared.effect + 1:access + 40]
        if (window[1:] < window[:-1]).any():
            errors.append(f"{label}: STATUS.INVALID fell without a W1C")
        rise = next((cycle for cycle in range(cleared.effect, access + 40) if irq[cycle] == 1),
                    None)
        if rise is None:
            errors.append(f"{label}: INVALID event of the probe never shown")
        elif count != int(rise - 1 >= access + 1):
            errors.append(f"{label}: INVALID event in cycle {rise - 1}, shown from {rise}, "
                          f"but DROP_INVALID reads {count}")
        outcomes.append(count)
    if any(later < earlier for earlier, later in zip(outcomes, outcomes[1:])):
        errors.append(f"counts {outcomes} fall as the offset grows")
    dut._log.info(f"DROP_INVALID after the clear by offset: "
                  f"{dict(zip(CLEAR_OFFSETS, outcomes))}")

    # Quiet clear so that the model's counter check starts from zero
    await env.write(txw_model.CTRL, txw_model.CTRL_STATS_CLEAR | txw_model.CTRL_ENABLE)
    await env.cycles(10)
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)


# =============================================================================
# Reset in mid-traffic
# =============================================================================

async def good_traffic(env, seconds, count=40):
    """Locks, opens a window for every class and sends count requests,
    waiting until every one has left. Returns the tdata list."""
    await env.cycles(20)
    alignment = await env.lock(seconds)
    time = LockTime(alignment, CFG.frame_start(seconds, 0) * CFG.frame)
    target = time.origin + CFG.symbol_start(2)
    opening = env.cycle + 150
    for c in range(4):
        await set_window(env, time, c, target, opening + 20 * c, opening + 1_500)
    sent = [env.request_at(target, index % 4) for index in range(count)]
    env.source.extend(sent)
    await env.until(opening + 200)
    await env.quiet(cycles=20)
    return time, target, sent


async def after_reset(env, errors, label):
    """APB access in the first cycle after the reset, then the registers
    that must be back at reset."""
    release = env.resets[-1].release
    first = await env.read(txw_model.STATUS)
    if first.setup != release + 1:
        errors.append(f"{label}: first access set up in cycle {first.setup}, expected "
                      f"{release + 1}")
    if first.data != txw_model.STATUS_IDLE or first.slverr:
        errors.append(f"{label}: STATUS reads {first.data:#06x} in the first access after "
                      f"reset, PSLVERR {first.slverr}")
    for c in range(CFG.num_classes):
        level = await env.read_data(txw_model.class_reg(c, txw_model.LEVEL))
        if level:
            errors.append(f"{label}: LEVEL[{c}] reads {level} after reset")
    counters = await env.read_counters()
    if any(counters.values()):
        errors.append(f"{label}: counters after reset {counters}")


@cocotb.test(**watchdog(12_000))
async def test_reset_points(dut):
    """Reset with requests queued, with a beat held on the release stream,
    and with requests stalled in the intake behind a full queue. Each is
    followed by an APB access in the first cycle after reset and good
    traffic that must be released whole and counted, with nothing from
    before the reset seen after it."""
    env = TxwEnv(dut, CFG, seed=17, max_cycles=12_000)
    await env.start()
    errors = []
    reads = []
    good = []
    before = []
    seconds = SECONDS

    # Queued requests
    time, target, sent = await good_traffic(env, seconds)
    good.append(sent)
    far = env.cycle + FAR
    for c in range(4):
        await set_window(env, time, c, target + CFG.slot, far, far + 1_000)
    queued = [env.request_at(target + CFG.slot, index % 4) for index in range(24)]
    env.source.extend(queued)
    await env.quiet(cycles=20)
    levels = [await env.read_data(txw_model.class_reg(c, txw_model.LEVEL)) for c in range(4)]
    if levels != [6] * 4:
        errors.append(f"queued point: LEVEL {levels} before the reset")
    reads.append(await env.read_counters())
    before.append(set(tdata for _, tdata in env.source.transfers))
    await env.reset(cycles=5)
    await after_reset(env, errors, "queued point")

    # Beat held on the release stream
    seconds += 1
    time, target, sent = await good_traffic(env, seconds)
    good.append(sent)
    env.sink.ready_pattern = lambda cycle: False
    opening = env.cycle + 100
    await set_window(env, time, 1, target + CFG.slot, opening, opening + 2_000)
    held = [env.request_at(target + CFG.slot, 1) for _ in range(6)]
    env.source.extend(held)
    await env.wait_for(lambda: env.sink.waiting, 400, "beat held on the release stream")
    await env.cycles(10)
    reads.append(await env.read_counters())
    before.append(set(tdata for _, tdata in env.source.transfers))
    cut_before = len(env.sink.cut)
    await env.reset(cycles=5)
    env.sink.ready_pattern = None
    if len(env.sink.cut) != cut_before + 1:
        errors.append("held point: no beat was on the release stream at the reset")
    await after_reset(env, errors, "held point")

    # Requests stalled in the intake behind a full class 2 queue
    seconds += 1
    time, target, sent = await good_traffic(env, seconds)
    good.append(sent)
    far = env.cycle + FAR
    await set_window(env, time, 2, target + CFG.slot, far, far + 1_000)
    await set_window(env, time, 3, target + CFG.slot, far, far + 1_000)
    stalls = len(env.source.stalls)
    stuck = [env.request_at(target + CFG.slot, 2) for _ in range(CFG.queue_depth + 8)]
    stuck += [env.request_at(target + CFG.slot, 3) for _ in range(4)]
    env.source.extend(stuck)
    await env.wait_for(lambda: len(env.source.stalls) > stalls + 10, 400, "intake stall")
    if env.source.current is None:
        errors.append("intake point: request bus not stalled at the reset")
    reads.append(await env.read_counters())
    before.append(set(tdata for _, tdata in env.source.transfers))
    await env.reset(cycles=5)
    await after_reset(env, errors, "intake point")

    # Good traffic in the last epoch
    seconds += 1
    _, _, sent = await good_traffic(env, seconds)
    good.append(sent)
    board = await env.finish(log=dut._log)

    for epoch, read in enumerate(reads):
        errors += [f"epoch {epoch}: {text}" for text in board.check_counters(read, epoch)]
    for index, sent in enumerate(good):
        fates = [record.fate for record in records_of(board, sent)]
        if fates != ["released"] * len(sent):
            errors.append(f"good traffic of epoch {index} ended {sorted(set(fates))}")
    for index, span in enumerate(env.resets[1:]):
        stale = [beat for beat in env.sink.beats
                 if beat.first > span.release and beat.tdata in before[index]]
        if stale:
            errors.append(f"reset {index + 1}: {len(stale)} requests from before it "
                          f"released after it, first in cycle {stale[0].first}")
    assert not errors, "\n".join(errors)
