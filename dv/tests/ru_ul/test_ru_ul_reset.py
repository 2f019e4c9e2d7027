# =============================================================================
# test_ru_ul_reset.py : reset in mid-traffic
# =============================================================================

import cocotb

from model.ru_dl_model import (DlBeat, RuDownlink, compare_beats, config_value, ctrl_reset,
                               record_bytes, section_header_bytes, split_beats)
from tb import ru_regs
from tb.ru_ul_env import PktBeat, RuEnv, watchdog

CYCLES      = 3_000
HOLD_CYCLES = 60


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


@cocotb.test(**watchdog(CYCLES))
async def test_enables_after_reset_in_traffic(dut):
    """Reset in mid-traffic with a descriptor, its source beats and a
    packet queued from the release and a CTRL read in the first cycle after
    it. The source ports take beats at once. The descriptor and packet
    ports follow the reset values of the enables: with an enable set the
    port takes its transfer at once, with it clear the port holds TREADY
    low until the enables are written. The section and the packet then
    match the models."""
    env = RuEnv(dut, seed=52, max_cycles=CYCLES, backpressure=0.3)
    env.expect_downlink = True
    await env.start()
    rng = env.rng
    for _ in range(12):
        env.send(env.section(int(rng.integers(1, 6)), int(rng.integers(1, env.full_mask + 1)),
                             shift=int(rng.integers(0, 3))), gaps=0.1)
    await env.wait_for(lambda: len(env.epoch_beats()) >= 10, 1_000, "output beats")

    errors = []
    await env.reset(cycles=3)
    release = env.cycle
    section = env.section(4, env.full_mask, shift=1)
    env.send(section)
    records = [record_bytes(0, 0, [int(v) for v in rng.integers(0, 65536, 24)])
               for _ in range(3)]
    packet = section_header_bytes(5, 10, len(records), 0, 0) + b"".join(records)
    env.pkt.extend([PktBeat(*beat) for beat in split_beats(packet)])

    first = await env.read(ru_regs.CTRL)
    if first.cycle != release + 2 + first.waits or first.data != ctrl_reset(env.cfg):
        errors.append(f"CTRL read completed in cycle {first.cycle} (release {release}) with "
                      f"{first.data:#010x}, expected {ctrl_reset(env.cfg):#010x}")
    await env.until(release + HOLD_CYCLES)

    # Every port against the reset value of its enable
    taken = {"descriptor": [a.cycle for a in env.desc.accepted if a.epoch == env.epoch],
             "packet": [a.cycle for a in env.pkt.accepted if a.epoch == env.epoch]}
    enabled = {"descriptor": env.cfg.ul_enable_reset, "packet": env.cfg.dl_enable_reset}
    for name, cycles in taken.items():
        if enabled[name] and (not cycles or cycles[0] > release + 4):
            errors.append(f"{name} port with its enable set at reset: first transfer "
                          f"{cycles[:1]}, release in cycle {release}")
        if not enabled[name] and cycles:
            errors.append(f"{name} port took a transfer in cycle {cycles[0]} with its "
                          f"enable clear at reset (release in cycle {release})")
    for source in range(env.cfg.sources):
        accepted = [a.cycle for a in env.accepted(source)]
        if len(accepted) != section.length or accepted[0] != release + 1:
            errors.append(f"source {source}: {len(accepted)} of {section.length} beats taken "
                          f"with nothing popped, the first in cycle "
                          f"{accepted[:1]}, release in cycle {release}")

    await env.enable_traffic()
    await env.drain()
    result = await env.finish(log=dut._log)
    if len(result.sections) != 1 or result.sections[0].absent:
        errors.append(f"model sections {[s.absent for s in result.sections]}, expected one "
                      "with every source paired")

    # The packet of the new epoch against the downlink model
    model = RuDownlink(env.cfg)
    for accepted in env.pkt.accepted:
        if accepted.epoch == env.epoch:
            model.push_beat(accepted.item.tdata, accepted.item.tkeep, accepted.item.tlast,
                            accepted.cycle)
    observed = [DlBeat(tdata, tuser, tlast, cycle, cycle, epoch)
                for tdata, tuser, tlast, cycle, epoch in env.dl.beats if epoch == env.epoch]
    errors += [f"downlink: {text}" for text in compare_beats(model.prbs, observed)]
    if len(model.prbs) != len(records):
        errors.append(f"downlink model expects {len(model.prbs)} PRBs, the packet has "
                      f"{len(records)}")
    assert not errors, "\n".join(errors)
