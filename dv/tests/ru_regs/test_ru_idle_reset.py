# =============================================================================
# test_ru_idle_reset.py : STATUS idle bits and the reset rules
# =============================================================================

import cocotb
import numpy as np

from model.ru_dl_model import (CTRL, IRQ_ENABLE, STATUS, STATUS_DL_IDLE, STATUS_UL_IDLE,
                               RuConfig, RuDownlink, reset_values)
from ru_regs_common import check_all_registers, good_packet, start, watchdog
from tb.ru_config import suite_config

CFG = suite_config(RuConfig)

# Cycles from a packet beat's transfer to a read's access phase that the idle
# bit may trail it by. The specification gives no figure; three cycles cover
# the port's own register, the idle register and the read data register.
IDLE_SLACK = 3


async def dl_idle(env):
    return (await env.read_data(STATUS)) & STATUS_DL_IDLE


# =============================================================================
# Idle
# =============================================================================

@cocotb.test(**watchdog(8_000))
async def test_idle_directed(dut):
    """DL_IDLE is 0 while a packet is open, during a discard and while
    output beats wait, and 1 again once everything is taken; UL_IDLE stays
    1 without uplink traffic."""
    env = await start(dut, CFG, seed=11)
    rng = np.random.default_rng(11)
    errors = []
    status = await env.read_data(STATUS)
    if status != STATUS_DL_IDLE | STATUS_UL_IDLE:
        errors.append(f"STATUS {status:#x} after reset, expected 0x3")

    # an open packet with its first beat taken and the source paused
    beats = env.beats_of(good_packet(env, rng, 0, 3))
    env.send(beats)
    env.pkt.paused = False
    await env.wait_for(lambda: len(env.pkt.accepted) >= 1, 100, "first beat")
    env.pkt.paused = True
    await env.cycles(40)
    if await dl_idle(env):
        errors.append("DL_IDLE set with a packet open")
    env.pkt.paused = False
    await env.drain()
    await env.cycles(IDLE_SLACK)
    if not await dl_idle(env):
        errors.append("DL_IDLE clear after the packet was sent")

    # a discard in progress
    beats = env.beats_of(env.hand_packet(1, [bytes(49)] * 4, seq=0, count=0))
    env.send(beats[:2])
    await env.wait_for(lambda: env.pkt.empty, 100, "discarded beats")
    await env.cycles(20)
    if await dl_idle(env):
        errors.append("DL_IDLE set during a discard")
    env.send(beats[2:])
    await env.drain()
    await env.cycles(IDLE_SLACK)
    if not await dl_idle(env):
        errors.append("DL_IDLE clear after the discard")

    # output beats waiting on TREADY after the packet's TLAST
    env.out.hold = True
    env.send(good_packet(env, rng, 2, 2))
    await env.wait_for(lambda: env.pkt.empty, 200, "packet taken")
    await env.cycles(30)
    if await dl_idle(env):
        errors.append("DL_IDLE set with output beats waiting")
    env.out.hold = False
    await env.drain()
    await env.cycles(IDLE_SLACK)
    status = await env.read_data(STATUS)
    if status & 0x3 != 0x3:
        errors.append(f"STATUS {status:#x} after everything was taken")
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(12_000))
async def test_idle_never_early(dut):
    """STATUS is read back to back during random traffic with backpressure.
    Every read that shows DL_IDLE finds, IDLE_SLACK cycles before it, no
    packet open and every PRB of the packets taken so far out of the block."""
    env = await start(dut, CFG, seed=12)
    env.out.set_backpressure(0.5)
    rng = np.random.default_rng(12)
    for _ in range(40):
        data = good_packet(env, rng, int(rng.integers(0, 16)), int(rng.integers(1, 4)))
        beats = env.beats_of(data, env.random_cuts(data, 0.2), gaps=0.5)
        if rng.random() < 0.3:
            beats[0].gap = int(rng.integers(20, 60))
        env.send(beats)
    reads = []
    while not env.pkt.empty or env.out.waiting or env.cycle < 200:
        result = await env.read(STATUS)
        reads.append((result.cycle, result.data))
    await env.drain()
    errors = []
    idle_reads = 0
    for cycle, data in reads:
        if not data & STATUS_UL_IDLE:
            errors.append(f"cycle {cycle}: UL_IDLE clear without uplink traffic")
        if not data & STATUS_DL_IDLE:
            continue
        idle_reads += 1
        edge = cycle - IDLE_SLACK
        accepted = [a for a in env.pkt.accepted if a.cycle <= edge]
        model = RuDownlink(CFG)
        for a in accepted:
            model.push_beat(a.item.tdata, a.item.tkeep, a.item.tlast, a.cycle)
        taken = sum(1 for beat in env.out.beats if beat.cycle < cycle)
        if model.in_packet or taken < 2 * len(model.prbs):
            opened = model.packets[-1].first_cycle if model.in_packet else None
            errors.append(f"cycle {cycle}: DL_IDLE set with "
                          + (f"the packet opened in cycle {opened} open (last beat taken "
                             f"in cycle {accepted[-1].cycle})" if opened is not None
                             else f"{2 * len(model.prbs) - taken} output beats to come"))
    dut._log.info(f"{len(reads)} STATUS reads, {idle_reads} with DL_IDLE")
    await env.finish(log=dut._log)
    assert idle_reads > 5 and len(reads) - idle_reads > 5
    assert not errors, "\n".join(errors[:20])


# =============================================================================
# Reset
# =============================================================================

@cocotb.test(**watchdog(10_000))
async def test_reset_rules(dut):
    """Ready and valid outputs low in reset, TREADY high from the first edge
    after the release, an APB access in the first cycle after it, and every
    register back at its reset value, after traffic, with DL_ENABLE clear
    and with output beats held, and for a one-cycle reset."""
    env = await start(dut, CFG, seed=13)
    rng = np.random.default_rng(13)
    errors = []
    for round_number, cycles in enumerate((4, 1, 3)):
        for stream in range(6):
            env.send(good_packet(env, rng, stream, 3) + (bytes(2) if stream == 2 else b""))
        await env.write(IRQ_ENABLE, 0x0000_7F00)
        if round_number == 1:
            env.out.hold = True
        await env.cycles(int(rng.integers(30, 80)))
        if round_number == 2:
            await env.set_dl_enable(False)
        await env.reset(cycles)
        env.out.hold = False
        first = await env.read(CTRL)
        if first.cycle != env.releases[-1] + 2:
            errors.append(f"round {round_number}: first read completed in cycle "
                          f"{first.cycle}, release in {env.releases[-1]}")
        errors += [f"round {round_number}: {text}"
                   for text in await check_all_registers(env, reset_values(CFG))]
        await env.enable_traffic()
    env.send(good_packet(env, rng, 0, 2))
    await env.drain()
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)
