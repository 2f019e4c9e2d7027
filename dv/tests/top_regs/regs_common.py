# =============================================================================
# regs_common.py : register map values and reset helpers for the suite
# =============================================================================

import cocotb
from cocotb.triggers import Timer

from model import fhc_model
from tb import FhcEnv
from tb import apb
from tb.axis import IqBeat
from tb.checker import ModelChecker
from tb.env import RESET_CYCLES
from tb.signals import read_bit

# =============================================================================
# Register map
# =============================================================================

CTRL_RESET       = 0x0000_0801
STATUS_RESET     = 0x0000_0001
STREAM_CFG_RESET = 0x0000_0C01
CTRL_MASK        = 0x0000_FF01
IRQ_ENABLE_MASK  = 0x0000_7F00
STREAM_CFG_MASK  = 0x0000_1F01
STATUS_STICKY    = 0x0000_7F00
STATUS_IDLE      = 0x0000_0001
STATS_CLEAR      = 0x0000_0002

STREAMS = range(fhc_model.NUM_STREAMS)
CATEGORIES = range(len(apb.STAT_NAMES))


def stat_addresses():
    return [apb.stat_addr(stream, category) for stream in STREAMS for category in CATEGORIES]


def reset_values():
    """Address and reset value of every mapped register."""
    values = {
        apb.ID:         apb.ID_VALUE,
        apb.VERSION:    apb.VERSION_VALUE,
        apb.CTRL:       CTRL_RESET,
        apb.STATUS:     STATUS_RESET,
        apb.IRQ_ENABLE: 0,
    }
    for address in apb.ERROR_COUNTERS.values():
        values[address] = 0
    for stream in STREAMS:
        values[apb.stream_cfg(stream)] = STREAM_CFG_RESET
    for address in stat_addresses():
        values[address] = 0
    return values


def register_name(address):
    fixed = {apb.ID: "ID", apb.VERSION: "VERSION", apb.CTRL: "CTRL",
             apb.STATUS: "STATUS", apb.IRQ_ENABLE: "IRQ_ENABLE"}
    if address in fixed:
        return fixed[address]
    for name, value in apb.ERROR_COUNTERS.items():
        if value == address:
            return f"ERR_{name.upper()}"
    if apb.STREAM_CFG <= address < apb.STREAM_CFG + 64:
        return f"STREAM_CFG[{(address - apb.STREAM_CFG) // 4}]"
    if address >= apb.STAT_BASE:
        stream, offset = divmod(address - apb.STAT_BASE, 32)
        if offset // 4 < len(apb.STAT_NAMES):
            return f"STAT_{apb.STAT_NAMES[offset // 4].upper()}[{stream}]"
    return f"{address:#05x}"


def expected_waits(address):
    return 1 if address >= apb.STAT_BASE else 0


# =============================================================================
# Environment
# =============================================================================

async def start_env(dut, backpressure=0.0, seed=1, max_cycles=40_000):
    # Hold rst_n high for the first picosecond so that the asynchronous reset
    # sees a falling edge even when the simulator starts it at 0.
    dut.rst_n.value = 1
    await Timer(1, unit="ps")
    env = FhcEnv(dut, backpressure=backpressure, seed=seed, max_cycles=max_cycles)
    await env.start()
    return env, ModelChecker(env)


async def snapshot(env, addresses):
    """Reads every address and returns {address: ApbResult}."""
    return {address: await env.apb.read(address) for address in addresses}


def compare_snapshot(results, expected, check_waits=True):
    """Mismatch lines between read results and expected values."""
    cases = []
    for address, want in expected.items():
        got = results[address]
        name = register_name(address)
        if got.data != want:
            cases.append(f"{name} ({address:#05x}): expected {want:#010x}, got {got.data:#010x}")
        if got.slverr:
            cases.append(f"{name} ({address:#05x}): PSLVERR set on a mapped register")
        if check_waits and got.waits != expected_waits(address):
            cases.append(f"{name} ({address:#05x}): {got.waits} wait states, expected "
                         f"{expected_waits(address)}")
    return cases


async def read_irq(env, settle=3):
    """Samples irq a few cycles after the last register write."""
    await env.cycles(settle)
    return read_bit(env.dut.irq)


def fail_on(cases, what):
    if cases:
        shown = "\n  ".join(cases[:40])
        more = f"\n  ... {len(cases) - 40} more" if len(cases) > 40 else ""
        raise AssertionError(f"{what}: {len(cases)} cases\n  {shown}{more}")


# =============================================================================
# Reset with work queued for the first cycle after it
# =============================================================================

async def reset_and_queue(env, queue_work, cycles=RESET_CYCLES, resume=False):
    """Resets the block and, while rst_n is low, lets queue_work put items on
    the masters so that they are offered in the first cycle after the
    release. Returns the cycle number of the first rising edge after the
    release; the first transfer can be taken at the next one."""
    task = cocotb.start_soon(env.reset(cycles=cycles, resume=resume))
    await env.wait_for(lambda: env.in_reset, 8, "reset start")
    queue_work()
    await task
    return env.cycle


# =============================================================================
# Stimulus helpers
# =============================================================================

def unmarked_beats(rng, count, last=True):
    beats = []
    for number in range(count):
        prb = fhc_model.components_to_beat(
            [int(v) for v in rng.integers(-1000, 1000, fhc_model.BEAT_COMPS)])
        beats.append(IqBeat(prb, 0, int(last and number == count - 1)))
    return beats


def error_delta(before, after):
    return {name: after[name] - before[name] for name in after if after[name] != before[name]}


def model_errors(checker):
    checker.epochs = []
    return dict(checker.replay()[-1].errors)
