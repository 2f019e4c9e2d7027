# =============================================================================
# test_ru_idle_sweep.py : STATUS read swept across one bad transfer
# =============================================================================

from dataclasses import dataclass, field

import cocotb

from model.ru_dl_model import (DL_COUNTERS, METHODS, STATUS, STATUS_DL_IDLE, STATUS_STICKY,
                               STATUS_UL_IDLE, RuConfig, check_counters, counter_addresses,
                               method_counter, read_waits, section_header_bytes)
from model.ru_ul_model import RuConfig as UplinkConfig
from model.ru_ul_model import STICKY_OF, UlDescriptor
from model.ru_ul_model import check_counters as check_ul_counters
from tb import ru_regs
from tb.ru_config import suite_config
from tb.ru_dl_env import PktBeat, RuDlEnv, watchdog
from tb.ru_ul_env import RuEnv

CFG = suite_config(RuConfig)
UL_CFG = suite_config(UplinkConfig)

IDLE_BITS = STATUS_DL_IDLE | STATUS_UL_IDLE

# Access phase of the one STATUS read of a run, in cycles after T
SWEEP     = range(15)

# Cycles from the reset release to T, enough for a read set up in T - 1
LEAD      = 8

# Quiet output cycles before the settled registers of a run are read
QUIET     = 64

# First read that must show the downlink busy. Section 7.2 has DL_IDLE read 0
# from no later than the third cycle after the first beat of a packet is
# accepted, and makes no exception for a packet of one beat. The rule names a
# cycle in which the bit is 0, so the read whose access phase starts at T + 3
# must show DL_IDLE 0 even where the packet has ended by then.
DL_BUSY_BY = 3


# =============================================================================
# Sweep
# =============================================================================

@dataclass
class Run:
    k: int
    status: int = 0
    final: int = 0
    counters: dict = None
    counter_errors: list = field(default_factory=list)
    errors: list = field(default_factory=list)


def uplink_sticky(ranges, errors):
    """STATUS bits that the model's uplink counter ranges set."""
    value = 0
    for name, (low, high) in ranges.items():
        bit_name = STICKY_OF.get(name.split("[")[0])
        if bit_name is None:
            continue
        if low > 0:
            value |= 1 << ru_regs.STATUS_BITS[bit_name]
        elif high > 0:
            errors.append(f"the model leaves {name} at {low} to {high}")
    return value


def moved(counters):
    if counters is None:
        return "none"
    return {name: value for name, value in counters.items() if value}


async def read_counters(env, addresses, expected):
    """Every counter, those the model expects to move first."""
    order = sorted(addresses, key=lambda name: expected[name] == 0)
    return {name: await env.read_data(addresses[name]) for name in order}


async def sweep_read(env, k, send, accepted):
    """Resets the block, sends one transfer in cycle T and reads STATUS with
    the access phase in T + k. Returns the run."""
    # The environment checks TREADY in the cycle after every release, and a
    # reset asserted in that cycle would fail the check, so wait it out.
    await env.cycles(1)
    await env.reset()
    await env.enable_traffic()
    run = Run(k)
    start = env.cycle + LEAD
    read = cocotb.start_soon(env.apb.read_at(STATUS, start + k - 1))
    await env.until(start)
    send()
    result = await read

    taken = [item.cycle for item in accepted() if item.epoch == env.epoch]
    if taken != [start]:
        run.errors.append(f"transfer accepted in cycles {taken}, expected only T "
                          f"(cycle {start})")
    access = result.cycle - result.waits
    if access != start + k or result.waits != read_waits(STATUS):
        run.errors.append(f"STATUS access phase in T+{access - start} with {result.waits} "
                          f"wait states, expected T+{k} with {read_waits(STATUS)}")
    if result.slverr:
        run.errors.append("PSLVERR on the STATUS read")
    run.status = result.data
    return run


def judge(case, runs, idle_bit, busy_by=None):
    """Applies the idle rule to the reads of one sweep, in order of k. The
    runs are alike up to their read, so a read that shows the path busy
    tells that every run's path was busy then."""
    errors = []
    busy_seen = None
    idle_after_busy = False
    other_bit = IDLE_BITS & ~idle_bit
    for run in runs:
        where = f"{case}, read at T+{run.k}"
        errors += [f"{where}: {text}" for text in run.errors]
        if not run.status & other_bit:
            errors.append(f"{where}: STATUS {run.status:#010x} shows the other path busy")
        stray = run.status & STATUS_STICKY & ~run.final
        if stray:
            errors.append(f"{where}: STATUS {run.status:#010x} has sticky bits {stray:#x} "
                          "that the model never sets")
        if not run.status & idle_bit:
            busy_seen = run.k if busy_seen is None else busy_seen
            continue
        if busy_by is not None and run.k == busy_by:
            errors.append(f"{where}: STATUS {run.status:#010x} shows the path idle, "
                          "expected busy")
        settled = busy_seen is not None or (busy_by is not None and run.k >= busy_by)
        idle_after_busy = idle_after_busy or busy_seen is not None

        # Before the path can show busy, an idle read may still show the
        # block as it was before the transfer, with counters on the move.
        if not settled and run.status == IDLE_BITS and run.final != 0:
            continue
        if run.status != IDLE_BITS | run.final:
            errors.append(f"{where}: STATUS reads {run.status:#010x}, expected "
                          f"{IDLE_BITS | run.final:#010x}")
        errors += [f"{where}, counters read after it: {text}" for text in run.counter_errors]
    # A read falls in every cycle from T on, so a path busy for one cycle
    # shows it in some read.
    if busy_seen is None:
        errors.append(f"{case}: no read showed the path busy")
    elif not idle_after_busy:
        errors.append(f"{case}: the path stayed busy through T+{SWEEP[-1]}, so no read "
                      "after a busy one showed it idle")
    return errors


# =============================================================================
# Downlink
# =============================================================================

def dl_counter_addresses():
    names = list(DL_COUNTERS) + [method_counter(m) for m in range(METHODS)]
    addresses = counter_addresses(CFG)
    return {name: addresses[name] for name in names}


async def dl_settled(env, model, final):
    await env.drain(quiet=QUIET)
    errors = []
    status = await env.read_data(STATUS)
    if status != IDLE_BITS | final:
        errors.append(f"STATUS reads {status:#010x} once the block is quiet, expected "
                      f"{IDLE_BITS | final:#010x}")
    expected = model.counts()
    read = await read_counters(env, dl_counter_addresses(), expected)
    errors += check_counters(CFG, expected, read)
    return errors


async def dl_sweep(dut, case, beat):
    env = RuDlEnv(dut, cfg=CFG, seed=31, max_cycles=12_000)
    await env.start()
    runs = []
    settled = []
    for k in SWEEP:
        run = await sweep_read(env, k, lambda: env.send([PktBeat(*beat)]),
                               lambda: env.pkt.accepted)
        model = env.model()
        run.final = model.sticky()
        expected = model.counts()
        if run.status & STATUS_DL_IDLE:
            run.counters = await read_counters(env, dl_counter_addresses(), expected)
            run.counter_errors = check_counters(CFG, expected, run.counters)
        settled += [f"{case}, run T+{k}: {text}"
                    for text in await dl_settled(env, model, run.final)]
        dut._log.info(f"{case}: read at T+{k} STATUS {run.status:#010x}, model sticky "
                      f"{run.final:#x}, counters read after it {moved(run.counters)}")
        runs.append(run)
    errors = judge(case, runs, STATUS_DL_IDLE, DL_BUSY_BY) + settled
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)


def header_beat(data, tkeep):
    return (int.from_bytes(data, "little"), tkeep, 1)


@cocotb.test(**watchdog(12_000))
async def test_idle_sweep_short_header(dut):
    """A one-beat packet of 3 header bytes. Every read that shows DL_IDLE
    also shows BAD_HEADER, and the counters read after it are final."""
    data = section_header_bytes(0, 0, 1, 0, 0)[:3]
    await dl_sweep(dut, "short header", header_beat(data, 0x7))


@cocotb.test(**watchdog(12_000))
async def test_idle_sweep_count_zero(dut):
    """A one-beat packet holding only a header with prb_count 0."""
    data = section_header_bytes(0, 0, 0, 0, 0)
    await dl_sweep(dut, "prb_count 0", header_beat(data, 0x3F))


@cocotb.test(**watchdog(12_000))
async def test_idle_sweep_tkeep(dut):
    """A one-beat packet whose TKEEP has a hole in the header bytes."""
    data = section_header_bytes(0, 0, 1, 0, 0)
    await dl_sweep(dut, "TKEEP not contiguous", header_beat(data, 0x3B))


# =============================================================================
# Uplink
# =============================================================================

def ul_counter_addresses():
    addresses = dict(ru_regs.UL_COUNTERS)
    for source in range(UL_CFG.sources):
        for name in ru_regs.SOURCE_COUNTERS:
            addresses[f"{name}[{source}]"] = ru_regs.source_addr(source, name)
    return addresses


async def ul_settled(env, ranges, final):
    await env.drain(quiet=QUIET)
    errors = []
    status = await env.read_data(STATUS)
    if status != IDLE_BITS | final:
        errors.append(f"STATUS reads {status:#010x} once the block is quiet, expected "
                      f"{IDLE_BITS | final:#010x}")
    read = await read_counters(env, ul_counter_addresses(),
                               {name: high for name, (_, high) in ranges.items()})
    errors += check_ul_counters(UL_CFG, ranges, read)
    return errors


@cocotb.test(**watchdog(20_000))
async def test_idle_sweep_bad_shift(dut):
    """One uplink descriptor of shift 3. Every read that shows UL_IDLE after
    one that showed it busy also shows UL_INVALID, and the counters read
    after it are final."""
    case = "shift 3 descriptor"
    env = RuEnv(dut, cfg=UL_CFG, seed=32, max_cycles=20_000)
    await env.start()
    desc = UlDescriptor(section_id=0x0123, tag=0, start_prb=0, prb_count=1, mask=1, shift=3)
    runs = []
    settled = []
    for k in SWEEP:
        run = await sweep_read(env, k, lambda: env.send_desc(desc),
                               lambda: env.desc.accepted)
        result = env.model().run()
        run.final = uplink_sticky(result.counters, run.errors)
        if not result.exact or result.pending:
            run.errors.append("the model gives no single outcome for the descriptor")
        if run.status & STATUS_UL_IDLE:
            expected = {name: high for name, (_, high) in result.counters.items()}
            run.counters = await read_counters(env, ul_counter_addresses(), expected)
            run.counter_errors = check_ul_counters(UL_CFG, result.counters, run.counters)
        settled += [f"{case}, run T+{k}: {text}"
                    for text in await ul_settled(env, result.counters, run.final)]
        dut._log.info(f"{case}: read at T+{k} STATUS {run.status:#010x}, model sticky "
                      f"{run.final:#x}, counters read after it {moved(run.counters)}")
        runs.append(run)
    errors = judge(case, runs, STATUS_UL_IDLE) + settled
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)
