# =============================================================================
# test_stats.py : statistics, error counters, sticky bits and enables
# =============================================================================

import cocotb
import numpy as np

from model import fhc_model, traffic
from tb import SectionMaker
from tb import apb
from tb.signals import read_bit

from regs_common import (CTRL_RESET, STATUS_IDLE, STATUS_STICKY, error_delta, fail_on,
                         model_errors, read_irq, start_env, unmarked_beats)

TIMEOUT_US = 100


# =============================================================================
# Helpers
# =============================================================================

def category_totals(stats):
    return [sum(row[category] for row in stats) for category in range(5)]


def budget_sensitive(prbs, mask, old, new):
    """Number of PRBs whose chosen candidate depends on the budget."""
    return sum(1 for x in prbs
               if fhc_model.compress_prb(x, mask, 0, 0, 0, old).cand
               != fhc_model.compress_prb(x, mask, 0, 0, 0, new).cand)


def section_beats(env, section):
    return sum(1 for a in env.iq.accepted if a.item.meta and a.item.meta[0] == section.uid)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_mixed_categories(dut):
    """Statistics and error counters match the model after mixed traffic in
    which all five categories and several errors occur."""
    env, checker = await start_env(dut, backpressure=0.2, seed=11)
    rng = np.random.default_rng(201)
    maker = SectionMaker()

    await env.set_stream(3, True, 4)
    await env.set_stream(12, True, 31)
    await env.set_stream(15, True, 20)
    sections = []
    for _ in range(3):
        sections += [
            maker.make(0, [traffic.qam_prb(rng, 2, 1000) for _ in range(4)],
                       mask=0x7F, qam_bits=2, step=1000),
            maker.make(5, [traffic.qam_prb(rng, 4, 700) for _ in range(3)]
                       + [traffic.qam_prb_off_by_one(rng, 4, 700)],
                       mask=0x7F, qam_bits=4, step=700, start_prb=100),
            maker.make(3, [traffic.gaussian_prb(rng, 2500) for _ in range(5)], mask=0x14),
            maker.make(7, [traffic.low_level_prb(rng, 8) for _ in range(3)], mask=0x7E),
            maker.make(9, [traffic.gaussian_prb(rng, 4000) for _ in range(3)], mask=0x00),
            maker.make(12, [traffic.gaussian_prb(rng, 8000) for _ in range(4)], mask=0x02),
            maker.make(15, [traffic.gaussian_prb(rng, 3000) for _ in range(6)], mask=0x6A),
            maker.make(7, [traffic.extreme_prb(rng) for _ in range(2)], mask=0x7E),
        ]
    sections.append(maker.make(9, [traffic.zero_prb()], mask=0x00, prb_count=3))
    sections.append(maker.make(3, [traffic.gaussian_prb(rng, 2500) for _ in range(3)],
                               mask=0x14, prb_count=2))
    sections.append(maker.make(5, [traffic.gaussian_prb(rng, 2500)], mask=0x01,
                               qam_bits=0, step=5))
    env.send_all(sections)
    env.iq.extend(unmarked_beats(rng, 3))
    await env.drain()

    final = checker.final
    totals = category_totals(final.stats)
    if not all(totals):
        raise AssertionError(f"stimulus does not reach every category: model totals {totals}")
    for name in ("short", "long", "invalid", "unmarked"):
        if not final.errors[name]:
            raise AssertionError(f"stimulus does not raise {name}: model {final.errors}")

    cases = await checker.compare_registers()
    cases += checker.compare()
    fail_on(cases, "counters and packets against the model")
    env.assert_clean()


ERROR_CASES = ("invalid", "invalid_count0", "disabled", "short", "long", "unmarked",
               "orphan_desc", "orphan_sec")


async def raise_error(env, maker, rng, case):
    """Sends a stimulus that raises exactly one ingress error."""
    prbs = [traffic.low_level_prb(rng, 12) for _ in range(3)]
    if case == "invalid":
        env.send(maker.make(1, prbs, start_prb=272, prb_count=3))
    elif case == "invalid_count0":
        env.send(maker.make(1, [], prb_count=0))
        env.send(maker.make(1, prbs))
    elif case == "disabled":
        await env.set_stream(6, False, 12)
        env.send(maker.make(6, prbs))
    elif case == "short":
        env.send(maker.make(1, prbs, prb_count=4))
    elif case == "long":
        env.send(maker.make(1, prbs, prb_count=2))
    elif case == "unmarked":
        env.iq.extend(unmarked_beats(rng, 1))
    elif case == "orphan_desc":
        lost = maker.make(1, prbs)
        env.desc.push(lost.desc_item())
        env.send(maker.make(1, prbs))
    elif case == "orphan_sec":
        early = maker.make(1, prbs)
        late = maker.make(1, prbs)
        env.desc.push(late.desc_item())
        env.iq.extend(early.beats)
        env.iq.extend(late.beats)
    await env.drain()
    if case == "disabled":
        await env.set_stream(6, True, 12)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_sticky_bits_and_irq(dut):
    """Every ingress error sets its sticky STATUS bit, W1C clears it and irq
    follows IRQ_ENABLE for every bit."""
    env, checker = await start_env(dut)
    rng = np.random.default_rng(202)
    maker = SectionMaker()
    cases = []

    for case in ERROR_CASES:
        name = case.replace("_count0", "")
        bit = 1 << apb.STATUS_BITS[name]
        before = model_errors(checker)
        await raise_error(env, maker, rng, case)
        delta = error_delta(before, model_errors(checker))
        if delta != {name: 1}:
            raise AssertionError(f"stimulus {case} gives model error counts {delta}")

        status = (await env.apb.read(apb.STATUS)).data
        if status != STATUS_IDLE | bit:
            cases.append(f"{case}: STATUS {status:#x}, expected {STATUS_IDLE | bit:#x}")
        count = (await env.apb.read(apb.ERROR_COUNTERS[name])).data
        if count != checker.final.errors[name]:
            cases.append(f"{case}: ERR_{name.upper()} {count}, model "
                         f"{checker.final.errors[name]}")

        for enable, want in ((0, 0), (bit, 1), (STATUS_STICKY & ~bit, 0), (STATUS_STICKY, 1)):
            await env.apb.write(apb.IRQ_ENABLE, enable)
            irq = await read_irq(env)
            if irq != want:
                cases.append(f"{case}: IRQ_ENABLE {enable:#x} with STATUS {status:#x}, "
                             f"irq {irq}, expected {want}")

        await env.apb.write(apb.STATUS, STATUS_STICKY & ~bit)
        status = (await env.apb.read(apb.STATUS)).data
        irq = await read_irq(env)
        if status != STATUS_IDLE | bit or irq != 1:
            cases.append(f"{case}: W1C of the other bits left STATUS {status:#x}, irq {irq}")
        await env.apb.write(apb.STATUS, bit)
        status = (await env.apb.read(apb.STATUS)).data
        irq = await read_irq(env)
        if status != STATUS_IDLE or irq != 0:
            cases.append(f"{case}: W1C of its bit left STATUS {status:#x}, irq {irq}")
        await env.apb.write(apb.IRQ_ENABLE, 0)

    cases += await checker.compare_registers()
    cases += checker.compare()
    fail_on(cases, "sticky bits and irq")
    env.assert_clean()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_budget_at_next_section(dut):
    """A budget write during a section applies from the stream's next
    section; the model reads the budget when the section starts."""
    env, checker = await start_env(dut)
    rng = np.random.default_rng(203)
    maker = SectionMaker()
    mask = 0x7E

    prbs = [traffic.gaussian_prb(rng, 3000) for _ in range(40)]
    following = [traffic.gaussian_prb(rng, 3000) for _ in range(20)]
    if budget_sensitive(prbs[10:], mask, 12, 22) < 5 or budget_sensitive(following, mask, 12, 22) < 5:
        raise AssertionError("stimulus does not depend on the budget")
    first = maker.make(2, prbs, mask=mask)
    env.send(first)
    env.send(maker.make(8, [traffic.gaussian_prb(rng, 3000) for _ in range(3)], mask=mask))
    env.send(maker.make(2, following, mask=mask))

    await env.wait_for(lambda: section_beats(env, first) >= 16, 2000, "mid-section point")
    result = await env.set_stream(2, True, 22)
    if section_beats(env, first) >= 2 * len(prbs):
        raise AssertionError(f"budget write at cycle {result.cycle} came after the section")
    await env.drain()

    final = checker.final
    budgets = [p.budget for p in final.packets if p.stream == 2]
    if budgets != [12, 22]:
        raise AssertionError(f"model budgets of stream 2 sections {budgets}")
    cases = checker.compare()
    cases += await checker.compare_registers()
    fail_on(cases, "budget write during a section")
    env.assert_clean()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_stream_disable_at_next_section(dut):
    """A stream enable cleared during a section lets that section finish and
    discards the stream's next one, counted as disabled."""
    env, checker = await start_env(dut)
    rng = np.random.default_rng(204)
    maker = SectionMaker()

    first = maker.make(4, [traffic.gaussian_prb(rng, 2000) for _ in range(30)], mask=0x02)
    env.send(first)
    env.send(maker.make(10, [traffic.gaussian_prb(rng, 2000) for _ in range(2)], mask=0x02))
    env.send(maker.make(4, [traffic.gaussian_prb(rng, 2000) for _ in range(4)], mask=0x02))
    await env.wait_for(lambda: section_beats(env, first) >= 10, 2000, "mid-section point")
    await env.set_stream(4, False, 12)
    await env.drain()
    await env.set_stream(4, True, 12)
    env.send(maker.make(4, [traffic.gaussian_prb(rng, 2000) for _ in range(2)], mask=0x02))
    await env.drain()

    final = checker.final
    seqs = [p.seq for p in final.packets if p.stream == 4]
    if final.errors["disabled"] != 1 or seqs != [0, 1] or len(final.packets[0].prbs) != 30:
        raise AssertionError(f"model: disabled {final.errors['disabled']}, stream 4 "
                             f"sequence numbers {seqs}")
    cases = checker.compare()
    cases += await checker.compare_registers()
    status = (await env.apb.read(apb.STATUS)).data
    if status != STATUS_IDLE | 1 << apb.STATUS_BITS["disabled"]:
        cases.append(f"STATUS {status:#x} after a disabled section")
    fail_on(cases, "stream enable cleared during a section")
    env.assert_clean()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_global_enable_mid_section(dut):
    """CTRL.ENABLE cleared during a section: the section completes, stray
    beats are still discarded, the next section waits with at most two beats
    in the input buffer and traffic resumes when the enable is set."""
    env, checker = await start_env(dut)
    rng = np.random.default_rng(205)
    maker = SectionMaker()
    cases = []

    first = maker.make(1, [traffic.gaussian_prb(rng, 2000) for _ in range(20)], mask=0x04)
    second = maker.make(1, [traffic.gaussian_prb(rng, 2000) for _ in range(5)], mask=0x04)
    env.send(first)
    env.desc.push(second.desc_item())
    env.iq.extend(unmarked_beats(rng, 2))
    env.iq.extend(second.beats)
    env.send(maker.make(6, [traffic.gaussian_prb(rng, 2000) for _ in range(3)], mask=0x04))

    await env.wait_for(lambda: section_beats(env, first) >= 8, 2000, "mid-section point")
    cleared = await env.set_global_enable(False)
    await env.wait_for(lambda: section_beats(env, first) == 40, 200,
                       "rest of the open section")

    # the next section waits: at most two of its beats enter the input buffer
    await env.cycles(120)
    taken = [a for a in env.iq.accepted if a.item.meta and a.item.meta[0] == second.uid]
    held = [cycle for cycle, item in env.iq.stalls
            if cycle > cleared.cycle and item.meta and item.meta[0] == second.uid]
    unmarked_taken = sum(1 for a in env.iq.accepted if a.item.meta is None)
    if len(taken) > 2:
        cases.append(f"{len(taken)} beats of the next section taken with CTRL.ENABLE clear "
                     f"(write done at cycle {cleared.cycle}), the first at cycle "
                     f"{taken[0].cycle} with TUSER {taken[0].item.tuser:#x}")
    if len(held) < 100:
        cases.append(f"next section stalled in only {len(held)} cycles with ENABLE clear")
    status = (await env.apb.read(apb.STATUS)).data
    if status & 1:
        cases.append(f"STATUS {status:#x}: IDLE set while the next section waits")
    if unmarked_taken != 2:
        cases.append(f"{unmarked_taken} of the 2 stray beats were taken with ENABLE clear")
    if read_bit(env.dut.s_axis_iq_tready) != 0:
        cases.append("s_axis_iq_tready high while a marked beat waits for ENABLE")
    ctrl = (await env.apb.read(apb.CTRL)).data
    if ctrl != CTRL_RESET & ~1:
        cases.append(f"CTRL {ctrl:#x} with ENABLE cleared")
    delivered = len(env.egress.packets)

    await env.set_global_enable(True)
    await env.drain()
    if delivered != 1:
        cases.append(f"{delivered} packets delivered while ENABLE was clear, expected 1")
    final = checker.final
    if len(final.packets) != 3 or final.errors["unmarked"] != 2:
        raise AssertionError(f"model: {len(final.packets)} packets, errors {final.errors}")
    cases += checker.compare()
    cases += await checker.compare_registers()
    fail_on(cases, "global enable cleared during a section")
    env.assert_clean()
