# =============================================================================
# test_ru_medium_counters.py : 16-bit uplink counters wrapping in traffic
# =============================================================================

import cocotb

from tb import ru_regs
from tb.ru_ul_env import RuEnv, watchdog

PRBS      = 273
SECTIONS  = 121
CYCLES    = 72_000


@cocotb.test(**watchdog(CYCLES))
async def test_beat_counter_wraps(dut):
    """121 sections of 273 PRBs at full load, 66,066 output beats: UL_BEATS
    wraps past 65535 and reads the count modulo 2^16, every other counter
    matches the model, and STATS_CLEAR then clears them all."""
    env = RuEnv(dut, seed=71, max_cycles=CYCLES)
    await env.start()
    modulo = 1 << env.cfg.counter_w
    plan = [env.section(PRBS, env.full_mask, shift=int(env.rng.integers(0, 3)), start_prb=0)
            for _ in range(SECTIONS)]
    for section in plan:
        env.send_desc(section.desc)
    for source in range(env.cfg.sources):
        env.send_beats(source, [beat for section in plan for beat in section.beats[source]])
    await env.drain(limit=CYCLES - 2_000)
    result = await env.finish(log=dut._log)

    errors = []
    beats = 2 * PRBS * SECTIONS
    if result.counters["ul_beats"] != (beats, beats) or beats < modulo:
        errors.append(f"model counts {result.counters['ul_beats']} beats, the test meant "
                      f"{beats}, above {modulo}")
    read = await env.read_data(ru_regs.UL_COUNTERS["ul_beats"])
    if read != beats % modulo:
        errors.append(f"UL_BEATS reads {read}, expected {beats} modulo {modulo}, "
                      f"{beats % modulo}")

    await env.stats_clear()
    left = {name: value for name, value in (await env.read_counters()).items() if value}
    if left:
        errors.append(f"counters after STATS_CLEAR: {left}")
    assert not errors, "\n".join(errors)
