# =============================================================================
# test_ru_ul_reset.py : reset in mid-traffic
# =============================================================================

import cocotb

from model.ru_dl_model import config_value, ctrl_reset
from tb import ru_regs
from tb.ru_ul_env import RuEnv, watchdog

CYCLES = 3_000


@cocotb.test(**watchdog(CYCLES))
async def test_reset_in_traffic(dut):
    """Reset with descriptors queued, sources in mid-section and an output
    beat waiting: outputs low in reset, nothing from before it after it,
    TREADYs high from the first edge, an APB read in the first cycle after
    release returning the reset value, then section tails that are counted
    unmarked, and good sections that arrive whole."""
    env = RuEnv(dut, seed=51, max_cycles=CYCLES, backpressure=0.6)
    await env.start()
    rng = env.rng
    for _ in range(30):
        env.send(env.section(int(rng.integers(1, 9)), int(rng.integers(1, env.full_mask + 1)),
                             shift=int(rng.integers(0, 3))), gaps=0.1)
    await env.wait_for(lambda: len(env.epoch_beats()) >= 20, 1_000, "output beats")
    env.out.hold = True
    await env.wait_for(lambda: (env.out.waiting and not env.desc.empty
                                and any(lane.current is not None for lane in env.src.lanes)),
                       400, "output beat waiting with sources held")

    errors = []
    await env.reset(cycles=5)
    release = env.cycle
    env.out.hold = False
    if not env.out.cut:
        errors.append("no output beat was waiting at the reset")

    # Reset values, with the first access starting in the first cycle after release
    first = await env.read(ru_regs.CTRL)
    ctrl = ctrl_reset(env.cfg)
    if first.cycle != release + 2 + first.waits:
        errors.append(f"first read completed in cycle {first.cycle}, release {release}")
    if first.data != ctrl or first.slverr:
        errors.append(f"CTRL reads {first.data:#x} (PSLVERR {first.slverr}) in the first "
                      f"cycle after reset, expected {ctrl:#x}")
    expected = {ru_regs.STATUS: 0x3, ru_regs.IRQ_ENABLE: 0,
                ru_regs.CONFIG: config_value(env.cfg),
                ru_regs.ID: ru_regs.ID_VALUE, ru_regs.UL_COUNTERS["ul_beats"]: 0,
                ru_regs.UL_COUNTERS["ul_sections"]: 0}
    for offset, value in expected.items():
        got = await env.read_data(offset)
        if got != value:
            errors.append(f"register {offset:#05x} reads {got:#x} after reset, expected "
                          f"{value:#x}")
    await env.enable_traffic()

    # The masters resume in mid-section, then send good sections
    tail = env.section(3, 0x3)
    for source in (0, 1):
        env.send_beats(source, tail.beats[source][2:])
    for _ in range(6):
        env.send(env.section(int(rng.integers(1, 5)), int(rng.integers(1, env.full_mask + 1)),
                             shift=int(rng.integers(0, 3))), gaps=0.1)
    env.send(env.section(1, env.full_mask))
    await env.drain()
    result = await env.finish(log=dut._log)
    if result.counters["unmarked[0]"] != (4, 4) or result.counters["unmarked[1]"] != (4, 4):
        errors.append(f"model counts unmarked {result.counters['unmarked[0]']} and "
                      f"{result.counters['unmarked[1]']}")
    assert not errors, "\n".join(errors)
