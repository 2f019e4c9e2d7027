# =============================================================================
# test_ru_regs_small.py : registers of the test size
# =============================================================================

import pathlib
import sys

import cocotb
import numpy as np

from model.ru_dl_model import SOURCE_BASE, SOURCE_COUNTERS, SOURCE_STRIDE, RuConfig, \
    reset_values
# The helpers live with the suite of the shipped size, one folder up
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))

from ru_regs_common import check_all_registers, good_packet, start, unmapped, watchdog

CFG = RuConfig.SMALL


@cocotb.test(**watchdog(4_000))
async def test_small_reset_values_and_absent_sources(dut):
    """CONFIG and CTRL of the test size, and PSLVERR with zero data on every
    per-source counter of sources 2 and 3, which are absent."""
    env = await start(dut, CFG)
    errors = await check_all_registers(env, reset_values(CFG))
    for source in (2, 3):
        for index, name in enumerate(SOURCE_COUNTERS):
            address = SOURCE_BASE + SOURCE_STRIDE * source + 4 * index
            read = await env.read(address)
            write = await env.write(address, 0xFFFF_FFFF)
            if not read.slverr or read.data or not write.slverr:
                errors.append(f"UL_{name.upper()}[{source}] at {address:#05x}: read PSLVERR "
                              f"{read.slverr} data {read.data:#x}, write PSLVERR "
                              f"{write.slverr}")
    for address in unmapped(CFG):
        read = await env.read(address)
        if not read.slverr or read.data:
            errors.append(f"{address:#05x}: PSLVERR {read.slverr} data {read.data:#x}")
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(10_000))
async def test_counters_wrap(dut):
    """Counters of 4 bits wrap: more than 16 sections, fills and records of
    one method, compared modulo 16."""
    env = await start(dut, CFG, seed=2)
    env.out.set_backpressure(0.3)
    rng = np.random.default_rng(2)
    for number in range(21):
        data = good_packet(env, rng, number % 16, 1)
        env.send(data if number % 3 else data[:40])
    await env.drain()
    model = await env.finish(log=dut._log)
    counts = model.counts()
    assert counts["dl_sections"] == 21 and counts["dl_fill"] == 7
    assert counts["dl_method0"] == 14
