# =============================================================================
# test_bfw_idle_window.py : STATUS.IDLE read in every cycle of a PRB
# =============================================================================

import dataclasses

import cocotb

from model.bfw_model import STATUS, STATUS_IDLE, BfwConfig
from tb.bfw_checks import check_section, load_rows, raise_errors, random_rows
from tb.bfw_env import BfwEnv, watchdog

CFG     = dataclasses.replace(BfwConfig.DEFAULT, beams=40)
CYCLES  = 8_000
OFFSETS = range(8)
LAYERS  = (1, 2)

# Cycles from the descriptor transfer before IDLE must read 0
SETTLE = 4


async def poll_status(env, reads, running):
    while running[0]:
        result = await env.read(STATUS)
        reads.append((result.cycle, result.data))


@cocotb.test(**watchdog(CYCLES))
async def test_idle_through_prb(dut):
    """One-PRB sections alone in the block, their samples sent 0 to 7
    cycles after the descriptor, with STATUS read back to back: IDLE is 0
    in every read from shortly after the descriptor transfer up to the
    last output beat."""
    env = BfwEnv(dut, cfg=CFG, seed=72, max_cycles=CYCLES)
    await env.start()
    rows = await load_rows(env, random_rows(env, (0, 1)))
    errors = []
    checked = 0

    for layers in LAYERS:
        for offset in OFFSETS:
            await env.drain(quiet=24)
            section = env.section(layers, 1, beams=[0, 1][:layers], shift=9)
            reads = []
            running = [True]
            poller = cocotb.start_soon(poll_status(env, reads, running))
            await env.cycles(int(env.rng.integers(0, 3)))

            env.send_descriptor(section.desc)
            await env.wait_for(lambda: env.desc.empty, 100, "descriptor")
            await env.cycles(offset)
            env.send_beats(section.beats)
            await env.drain(quiet=24)
            running[0] = False
            await poller

            errors += check_section(env, section, rows)
            first = [a.cycle for a in env.desc.accepted
                     if a.item.tdata == section.desc.pack()][-1] + SETTLE
            last = env.out.beats[-1].cycle
            inside = [(cycle, data) for cycle, data in reads if first <= cycle <= last]
            checked += len(inside)
            for cycle, data in inside:
                if data & STATUS_IDLE:
                    errors.append(f"L={layers} offset {offset}: IDLE read 1 in cycle {cycle}, "
                                  f"section in flight from {first - SETTLE} to {last}")

    dut._log.info(f"{checked} STATUS reads inside the sections")
    assert checked > 0, "no STATUS read fell inside a section"
    raise_errors(errors)
    await env.finish(log=dut._log)
