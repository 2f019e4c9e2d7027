# =============================================================================
# test_ru_ul_random.py : random uplink traffic under backpressure
# =============================================================================

import cocotb

from model.ru_ul_model import UlDescriptor
from tb.ru_ul_env import FATES, RuEnv, send_plan, watchdog

FATE_WEIGHTS = (0.74, 0.05, 0.04, 0.03, 0.04, 0.03, 0.07)
WINDOW       = 200


def random_plan(env, count):
    rng = env.rng
    plan = []
    for _ in range(count):
        roll = rng.random()
        if roll < 0.04:
            kind = int(rng.integers(0, 4))
            full = env.full_mask
            desc = UlDescriptor(section_id=env.take_id(), tag=env.next_tag,
                                start_prb=[0, 200, 0, 0][kind], prb_count=[0, 100, 1, 1][kind],
                                mask=[full, full, 0, full][kind], shift=[0, 0, 0, 3][kind])
            env.send_desc(desc)
            continue
        prbs = int(rng.integers(20, 40)) if rng.random() < 0.05 else int(rng.integers(1, 7))
        section = env.section(prbs, int(rng.integers(1, env.full_mask + 1)),
                              shift=int(rng.integers(0, 3)))
        fates = {source: str(rng.choice(FATES, p=FATE_WEIGHTS)) for source in section.beats}
        plan.append((section, rng.random() >= 0.04, fates))
    return plan


async def late_episode(env, prbs=4):
    """A section whose second masked source comes after the section is
    complete, then its stale section is met by the next traffic."""
    rng = env.rng
    await env.drain(limit=6_000)
    late, other = (int(v) for v in rng.choice(env.cfg.sources, size=2, replace=False))
    section = env.section(prbs, (1 << late) | (1 << other))
    env.send(section, sources=(other,))
    env.send_beats(late, section.beats[late], first_gap=2 * WINDOW + 8 * prbs + 150)
    await env.wait_for(lambda: env.src.empty, 2_000, "late section")
    await env.cycles(60)


@cocotb.test(**watchdog(14_000))
async def test_random_traffic(dut):
    """Random sections (1 to 6 PRBs and some of 20 to 39, every mask and
    shift) with random source skew and idle gaps, 50% output backpressure,
    lost sections and descriptors, unmarked beats, short and long sections,
    invalid descriptors and two late sources: every output beat against the
    model, in order, then the counters."""
    env = RuEnv(dut, seed=41, max_cycles=14_000, backpressure=0.5)
    await env.start()
    await env.set_window(WINDOW)
    rng = env.rng
    for part in range(3):
        plan = random_plan(env, 50)
        for source in range(env.cfg.sources):
            first = [beat for section, _, _ in plan for beat in section.beats.get(source, [])]
            if first:
                first[0].gap = int(rng.integers(0, 100))
        send_plan(env, plan, gaps=0.1)

        # Every source closes its open section before the next part
        env.send(env.section(1, env.full_mask))
        if part < 2:
            await late_episode(env)
    await env.drain(limit=8_000)
    result = await env.finish(log=dut._log)
    shown = {name: value for name, value in result.counters.items() if value[1]}
    dut._log.info(f"model counters: {shown}")
    assert sum(result.counters[f"late[{source}]"][0]
               for source in range(env.cfg.sources)) == 2
