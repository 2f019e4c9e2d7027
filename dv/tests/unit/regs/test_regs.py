# =============================================================================
# test_regs.py : register unit tests against the register model
# =============================================================================

import re
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge

import regs_model as rm

HEADER = Path(__file__).resolve().parents[4] / "sw" / "fhc_regs.h"

CLK_PS = 10_000
MAX_WAITS = 4

# Time of a rising edge, so that every cycle runs from one rising edge to the next
clock_phase = 0


def cycle_now():
    return (int(get_sim_time("ps")) - clock_phase) // CLK_PS


def timeout(cycles):
    return {"timeout_time": cycles * CLK_PS // 1000, "timeout_unit": "ns"}


# =============================================================================
# Bench
# =============================================================================


class Bench:
    """Drives the unit, logs every cycle's stimulus and checks by replay."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.err_log = {}
        self.stat_log = {}
        self.idle_log = {}
        self.write_log = {}
        self.reads = []
        self.samples = []
        self.start = None
        self.checks = 0

    async def start_clock_and_reset(self):
        d = self.dut
        d.rst_n.value = 0
        for name in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata",
                     "apb_pstrb", "apb_pprot", "err_evt", "stat_valid", "stat_stream",
                     "stat_category"):
            getattr(d, name).value = 0
        d.idle.value = 1
        Clock(d.clk, CLK_PS, unit="ps").start(start_high=False)
        await RisingEdge(d.clk)
        global clock_phase
        clock_phase = int(get_sim_time("ps")) % CLK_PS
        for _ in range(2):
            await RisingEdge(d.clk)
        # An access presented in reset must not complete
        d.apb_psel.value = 1
        d.apb_penable.value = 1
        await FallingEdge(d.clk)
        assert int(d.apb_pready.value) == 0, "PREADY high in reset"
        assert int(d.apb_pslverr.value) == 0, "PSLVERR high in reset"
        assert int(d.irq.value) == 0, "irq high in reset"
        await RisingEdge(d.clk)
        d.apb_psel.value = 0
        d.apb_penable.value = 0
        await RisingEdge(d.clk)
        d.rst_n.value = 1
        self.start = cycle_now()
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk)
            self.samples.append((cycle_now(), {
                "global_enable": int(d.global_enable.value),
                "stream_enable": int(d.stream_enable.value),
                "stream_budget": int(d.stream_budget.value),
                "flush_timeout": int(d.flush_timeout.value),
                "irq": int(d.irq.value),
            }))

    # -------------------------------------------------------------------------
    # APB master, called just after a rising edge
    # -------------------------------------------------------------------------

    async def access(self, addr, write, data=0, strb=0xF):
        d = self.dut
        d.apb_psel.value = 1
        d.apb_penable.value = 0
        d.apb_pwrite.value = int(write)
        d.apb_paddr.value = addr
        d.apb_pwdata.value = data if write else int(self.rng.integers(0, 1 << 32))
        d.apb_pstrb.value = strb if write else 0
        d.apb_pprot.value = int(self.rng.integers(0, 8))
        await RisingEdge(d.clk)
        first = cycle_now()
        d.apb_penable.value = 1
        waits = 0
        while True:
            await FallingEdge(d.clk)
            if int(d.apb_pready.value):
                rdata = int(d.apb_prdata.value)
                slverr = int(d.apb_pslverr.value)
                break
            assert int(d.apb_pslverr.value) == 0, "PSLVERR without PREADY"
            await RisingEdge(d.clk)
            waits += 1
            assert waits <= MAX_WAITS, f"no PREADY at 0x{addr:03x}"
        last = cycle_now()
        await RisingEdge(d.clk)
        d.apb_psel.value = 0
        d.apb_penable.value = 0
        if write:
            self.write_log[last] = (addr, data, strb)
        self.reads.append((first, last, addr, bool(write), rdata, slverr, waits))
        return rdata, slverr

    async def read(self, addr):
        rdata, _ = await self.access(addr, False)
        return rdata

    async def write(self, addr, data, strb=0xF):
        await self.access(addr, True, data, strb)

    # -------------------------------------------------------------------------
    # Event sources
    # -------------------------------------------------------------------------

    async def drive(self, schedule, first, last):
        """Drive schedule[cycle] = (err_bits, stat_event, idle) from first to last."""
        d = self.dut
        while cycle_now() < first:
            await RisingEdge(d.clk)
        while True:
            k = cycle_now()
            err_bits, stat_event, idle = schedule.get(k, (0, None, 1))
            d.err_evt.value = err_bits
            d.stat_valid.value = int(stat_event is not None)
            d.stat_stream.value = stat_event[0] if stat_event else 0
            d.stat_category.value = stat_event[1] if stat_event else 0
            d.idle.value = idle
            self.err_log[k] = err_bits
            self.idle_log[k] = idle
            if stat_event is not None:
                self.stat_log[k] = stat_event
            if k >= last:
                break
            await RisingEdge(d.clk)
        await RisingEdge(d.clk)
        d.err_evt.value = 0
        d.stat_valid.value = 0
        d.idle.value = 1

    def random_schedule(self, first, cycles, p_err, p_stat):
        schedule = {}
        previous_stat = False
        for k in range(first, first + cycles):
            err_bits = 0
            for i in range(rm.NUM_ERR):
                if self.rng.random() < p_err:
                    err_bits |= 1 << i
            stat_event = None
            if not previous_stat and self.rng.random() < p_stat:
                stat_event = (int(self.rng.integers(0, rm.NUM_STREAMS)),
                              int(self.rng.integers(0, rm.NUM_STAT)))
            previous_stat = stat_event is not None
            schedule[k] = (err_bits, stat_event, int(self.rng.integers(0, 2)))
        return schedule

    async def idle_cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    # -------------------------------------------------------------------------
    # Replay against the model
    # -------------------------------------------------------------------------

    def replay(self):
        """Step the model over every logged cycle and check every observation."""
        model = rm.RegModel()
        end = max([s[0] for s in self.samples] + [r[1] for r in self.reads]) + 2
        wanted = set()
        for first, last, *_ in self.reads:
            wanted.update(range(first - 1, last + 2))
        before = {}
        ctrl_before = {}
        for k in range(self.start, end + 1):
            ctrl_before[k] = (model.ctrl(), model.irq())
            if k in wanted:
                before[k] = {a: model.value(a, self.idle_log.get(k, 1))
                             for a in rm.mapped_addresses()}
            model.step(self.err_log.get(k, 0), self.stat_log.get(k), self.write_log.get(k))

        for k, seen in self.samples:
            if k < self.start or k not in ctrl_before:
                continue
            ctrl, irq = ctrl_before[k]
            for name, value in ctrl.items():
                assert seen[name] == value, f"cycle {k}: {name} 0x{seen[name]:x} != 0x{value:x}"
            assert seen["irq"] == irq, f"cycle {k}: irq {seen['irq']} != {irq}"
            self.checks += 1

        for first, last, addr, write, rdata, slverr, waits in self.reads:
            kind = rm.decode(addr)
            where = f"{'write' if write else 'read'} 0x{addr:03x} at cycle {last}"
            assert slverr == int(kind is None), f"{where}: PSLVERR {slverr}"
            expected_waits = int(not write and kind is not None and kind[0] == "stat")
            assert waits == expected_waits, f"{where}: {waits} wait states"
            self.checks += 2
            if write:
                continue
            if kind is None:
                assert rdata == 0, f"{where}: unmapped read gave 0x{rdata:08x}"
            elif kind[0] in ("err", "stat"):
                # Old or new: any value the counter held around the access
                allowed = {before[k][addr & 0xFFC] for k in range(first - 1, last + 2)}
                assert rdata in allowed, f"{where}: 0x{rdata:08x} not in {sorted(allowed)}"
            else:
                expected = before[last][addr & 0xFFC]
                assert rdata == expected, f"{where}: 0x{rdata:08x} != 0x{expected:08x}"
            self.checks += 1
        return model

    def finish(self):
        model = self.replay()
        assert self.checks > 0, "nothing was checked"
        self.dut._log.info("%d checks passed", self.checks)
        return model


async def new_bench(dut, seed):
    bench = Bench(dut, seed)
    await bench.start_clock_and_reset()
    return bench


# =============================================================================
# Tests
# =============================================================================


@cocotb.test(**timeout(2000))
async def test_reset_values(dut):
    """Every mapped register reads its reset value, from the first cycle after reset."""
    bench = await new_bench(dut, 11)
    reference = rm.RegModel()
    first = True
    for addr in rm.mapped_addresses():
        value = await bench.read(addr)
        if first:
            assert bench.reads[0][0] == bench.start + 1, "first access did not start after reset"
            first = False
        assert value == reference.value(addr, 1), f"0x{addr:03x} reset 0x{value:08x}"
    assert int(dut.global_enable.value) == 1
    assert int(dut.stream_enable.value) == 0xFFFF
    assert int(dut.stream_budget.value) == sum(12 << (5 * n) for n in range(16))
    assert int(dut.flush_timeout.value) == 8
    assert int(dut.irq.value) == 0
    bench.finish()


@cocotb.test(**timeout(4000))
async def test_access_types(dut):
    """Full-word writes to every mapped address, then read back."""
    bench = await new_bench(dut, 12)
    addresses = rm.mapped_addresses()
    for addr in addresses:
        data = int(bench.rng.integers(0, 1 << 32))
        if addr == rm.CTRL:
            data &= ~rm.CTRL_STATS_CLEAR
        await bench.write(addr, data)
    for addr in addresses:
        await bench.read(addr)
    assert await bench.read(rm.ID) == rm.ID_VALUE
    assert await bench.read(rm.VERSION) == rm.VERSION_VALUE
    await bench.write(rm.CTRL, 0xFFFF_FFFF)
    ctrl = await bench.read(rm.CTRL)
    assert ctrl == 0x0000_FF01, f"CTRL reads 0x{ctrl:08x}"
    bench.finish()


@cocotb.test(**timeout(6000))
async def test_byte_strobes(dut):
    """Random data with random PSTRB on every writable register."""
    bench = await new_bench(dut, 13)
    writable = [rm.CTRL, rm.IRQ_ENABLE] + [rm.cfg_addr(n) for n in range(rm.NUM_STREAMS)]
    for _ in range(300):
        addr = int(bench.rng.choice(writable))
        data = int(bench.rng.integers(0, 1 << 32))
        strb = int(bench.rng.integers(0, 16))
        await bench.write(addr, data, strb)
        await bench.read(addr)

    # Status bits set by errors, cleared a byte lane at a time
    for _ in range(20):
        k = cycle_now()
        bits = int(bench.rng.integers(1, 128))
        drive = cocotb.start_soon(bench.drive({k: (bits, None, 1)}, k, k))
        await drive
        await bench.read(rm.STATUS)
        await bench.write(rm.STATUS, int(bench.rng.integers(0, 1 << 32)),
                          int(bench.rng.integers(0, 16)))
        await bench.read(rm.STATUS)
    bench.finish()


@cocotb.test(**timeout(20000))
async def test_unmapped(dut):
    """Unmapped reads and writes set PSLVERR, read zero and change nothing."""
    bench = await new_bench(dut, 14)
    for addr in range(0, 0x1000, 4):
        await bench.read(addr | int(bench.rng.integers(0, 4)))
    for addr in range(0, 0x1000, 4):
        if rm.decode(addr) is None:
            await bench.write(addr, 0xFFFF_FFFF, 0xF)
    for addr in rm.mapped_addresses():
        await bench.read(addr)
    unmapped = sum(1 for a in range(0, 0x1000, 4) if rm.decode(a) is None)
    assert unmapped == 1024 - 108, f"{unmapped} unmapped words"
    bench.finish()


@cocotb.test(**timeout(30000))
async def test_counters_random(dut):
    """Random error and statistics events with concurrent reads, writes and clears."""
    bench = await new_bench(dut, 15)
    first = cycle_now() + 1
    cycles = 6000
    schedule = bench.random_schedule(first, cycles, 0.15, 0.45)
    drive = cocotb.start_soon(bench.drive(schedule, first, first + cycles - 1))
    counters = ([rm.err_addr(i) for i in range(rm.NUM_ERR)]
                + [rm.stat_addr(s, c) for s in range(rm.NUM_STREAMS) for c in range(rm.NUM_STAT)])
    clears = 0
    while cycle_now() < first + cycles - 20:
        choice = bench.rng.random()
        if choice < 0.8:
            await bench.read(int(bench.rng.choice(counters)))
        elif choice < 0.85 and clears < 3:
            await bench.write(rm.CTRL, 0x0000_0803)
            clears += 1
        elif choice < 0.92:
            await bench.write(rm.STATUS, int(bench.rng.integers(0, 128)) << 8)
        elif choice < 0.96:
            await bench.write(rm.IRQ_ENABLE, int(bench.rng.integers(0, 128)) << 8)
        else:
            await bench.read(rm.STATUS)
    await drive
    await bench.idle_cycles(3)
    for addr in counters + [rm.STATUS]:
        await bench.read(addr)
    model = bench.finish()
    assert clears == 3
    assert sum(model.counters()) > 100, "too few events counted to be a test"


@cocotb.test(**timeout(4000))
async def test_clear_collision(dut):
    """STATS_CLEAR against events a few cycles before, with and after the clear."""
    bench = await new_bench(dut, 16)
    for offset in range(-3, 4):
        # Some counts to clear
        k = cycle_now()
        pre = {k + 2 * j: (0x7F, (3, 1), 1) for j in range(4)}
        await cocotb.start_soon(bench.drive(pre, k, k + 7))

        # The clear's access phase is cycle setup + 1
        setup = cycle_now() + 4
        access = setup + 1
        event = {access + offset: (0x7F, (3, 1), 1)}
        drive = cocotb.start_soon(bench.drive(event, setup - 3, setup + 5))
        while cycle_now() < setup:
            await RisingEdge(dut.clk)
        await bench.write(rm.CTRL, 0x0000_0803)
        await drive
        await bench.idle_cycles(2)

        expected = 1 if offset > 0 else 0
        for i in range(rm.NUM_ERR):
            value = await bench.read(rm.err_addr(i))
            assert value == expected, f"offset {offset}: ERR {rm.ERR_NAMES[i]} = {value}"
        value = await bench.read(rm.stat_addr(3, 1))
        assert value == expected, f"offset {offset}: STAT_BFP[3] = {value}"
        status = await bench.read(rm.STATUS)
        assert status & rm.STATUS_ERRORS == rm.STATUS_ERRORS, "clear touched sticky bits"
    bench.finish()


@cocotb.test(**timeout(4000))
async def test_w1c_collision(dut):
    """An error in the cycle of its write 1 to clear keeps the sticky bit set."""
    bench = await new_bench(dut, 17)
    for _ in range(12):
        k = cycle_now()
        await cocotb.start_soon(bench.drive({k: (0x7F, None, 1)}, k, k))
        setup = cycle_now()
        keep = int(bench.rng.integers(0, 128))
        clear = int(bench.rng.integers(1, 128))
        drive = cocotb.start_soon(bench.drive({setup + 1: (keep, None, 1)}, setup, setup + 1))
        await bench.write(rm.STATUS, clear << 8)
        await drive
        status = await bench.read(rm.STATUS)
        expected = (0x7F & ~clear) | keep
        assert (status >> 8) & 0x7F == expected, \
            f"clear 0x{clear:02x} keep 0x{keep:02x}: STATUS 0x{status:08x}"
        await bench.write(rm.STATUS, 0x7F00)
    bench.finish()


@cocotb.test(**timeout(6000))
async def test_irq_per_bit(dut):
    """Each status bit raises irq only through its own enable."""
    bench = await new_bench(dut, 18)
    for i in range(rm.NUM_ERR):
        await bench.write(rm.STATUS, 0x7F00)
        await bench.write(rm.IRQ_ENABLE, 1 << (8 + i))
        others = 0x7F & ~(1 << i)
        k = cycle_now()
        await cocotb.start_soon(bench.drive({k: (others, None, 1)}, k, k))
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == 0, f"bit {i}: irq from other bits"

        await RisingEdge(dut.clk)
        k = cycle_now()
        await cocotb.start_soon(bench.drive({k: (1 << i, None, 1)}, k, k))
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == 1, f"bit {i}: no irq"

        await RisingEdge(dut.clk)
        await bench.write(rm.IRQ_ENABLE, 0)
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == 0, f"bit {i}: irq with enable clear"

        await RisingEdge(dut.clk)
        await bench.write(rm.IRQ_ENABLE, 0x7F00)
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == 1, f"bit {i}: irq lost"

        await RisingEdge(dut.clk)
        await bench.write(rm.STATUS, 0x7F00)
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == 0, f"bit {i}: irq after clear"
        await RisingEdge(dut.clk)
    bench.finish()


@cocotb.test(**timeout(6000))
async def test_ctrl_outputs(dut):
    """Control outputs follow CTRL and STREAM_CFG writes in the next cycle."""
    bench = await new_bench(dut, 19)
    for _ in range(200):
        if bench.rng.random() < 0.3:
            addr = rm.CTRL
            data = int(bench.rng.integers(0, 1 << 32)) & ~rm.CTRL_STATS_CLEAR
        else:
            addr = rm.cfg_addr(int(bench.rng.integers(0, rm.NUM_STREAMS)))
            data = int(bench.rng.integers(0, 1 << 32))
        await bench.write(addr, data, int(bench.rng.integers(1, 16)))
    await bench.idle_cycles(2)
    model = bench.finish()
    assert int(dut.stream_budget.value) == model.ctrl()["stream_budget"]
    assert int(dut.stream_enable.value) == model.ctrl()["stream_enable"]


@cocotb.test(**timeout(2000))
async def test_idle(dut):
    """STATUS.IDLE reads the idle input of the access cycle."""
    bench = await new_bench(dut, 20)
    for value in (0, 1, 0, 0, 1):
        dut.idle.value = value
        bench.idle_log.update({k: value for k in range(cycle_now(), cycle_now() + 4)})
        status = await bench.read(rm.STATUS)
        assert status & rm.STATUS_IDLE == value, f"IDLE {status & 1} with idle {value}"
    bench.finish()


# =============================================================================
# Software header
# =============================================================================


def load_header(path):
    """Evaluate the header's object-like and function-like macros in Python."""
    text = path.read_text()
    namespace = {}
    pattern = re.compile(r"^#define[ \t]+(FHC_\w+)(\(([\w ,]*)\))?[ \t]+(\S.*?)[ \t]*$", re.M)
    for name, _, params, body in pattern.findall(text):
        body = body.replace("(unsigned)", "")
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body)
        if params:
            namespace[name] = eval(f"lambda {params}: {body}", namespace)
        else:
            namespace[name] = eval(body, namespace)
    return namespace


@cocotb.test(**timeout(3000))
async def test_header(dut):
    """The software header agrees with the register map and with the reset values read."""
    h = load_header(HEADER)
    bench = await new_bench(dut, 21)

    fixed = {"ID": rm.ID, "VERSION": rm.VERSION, "CTRL": rm.CTRL, "STATUS": rm.STATUS,
             "IRQ_ENABLE": rm.IRQ_ENABLE}
    for name, addr in fixed.items():
        assert h[f"FHC_{name}_OFFSET"] == addr, name
    for i, name in enumerate(rm.ERR_NAMES):
        assert h[f"FHC_ERR_{name}_OFFSET"] == rm.err_addr(i) == h["FHC_ERR_OFFSET"](i), name
        assert h[f"FHC_STATUS_{name}_MASK"] == 1 << (8 + i) == 1 << h[f"FHC_STATUS_{name}_SHIFT"]
    for n in range(rm.NUM_STREAMS):
        assert h["FHC_STREAM_CFG_OFFSET"](n) == rm.cfg_addr(n)
        assert h["FHC_STREAM_CFG_ADDR"](0x4000, n) == 0x4000 + rm.cfg_addr(n)
        for c, name in enumerate(rm.STAT_NAMES):
            assert h[f"FHC_STAT_{name}"] == c
            assert h[f"FHC_STAT_{name}_OFFSET"](n) == rm.stat_addr(n, c) == h["FHC_STAT_OFFSET"](n, c)
            assert h["FHC_STAT_ADDR"](0x4000, n, c) == 0x4000 + rm.stat_addr(n, c)
    assert h["FHC_ID_VALUE"] == rm.ID_VALUE
    assert h["FHC_VERSION_VALUE"] == rm.VERSION_VALUE
    for field, mask in (("CTRL_ENABLE", rm.CTRL_ENABLE), ("CTRL_STATS_CLEAR", rm.CTRL_STATS_CLEAR),
                        ("CTRL_FLUSH_TIMEOUT", rm.CTRL_FLUSH_TIMEOUT), ("STATUS_IDLE", rm.STATUS_IDLE),
                        ("STATUS_ERRORS", rm.STATUS_ERRORS), ("IRQ_ENABLE", rm.STATUS_ERRORS),
                        ("STREAM_CFG_ENABLE", rm.STREAM_ENABLE),
                        ("STREAM_CFG_BUDGET", rm.STREAM_BUDGET)):
        assert h[f"FHC_{field}_MASK"] == mask, field
        assert mask >> h[f"FHC_{field}_SHIFT"] & 1, field

    resets = {h["FHC_ID_OFFSET"]: h["FHC_ID_VALUE"], h["FHC_VERSION_OFFSET"]: h["FHC_VERSION_VALUE"],
              h["FHC_CTRL_OFFSET"]: h["FHC_CTRL_RESET"], h["FHC_STATUS_OFFSET"]: h["FHC_STATUS_RESET"],
              h["FHC_IRQ_ENABLE_OFFSET"]: h["FHC_IRQ_ENABLE_RESET"]}
    resets.update({h["FHC_ERR_OFFSET"](i): h["FHC_COUNTER_RESET"] for i in range(h["FHC_NUM_ERRORS"])})
    for n in range(h["FHC_NUM_STREAMS"]):
        resets[h["FHC_STREAM_CFG_OFFSET"](n)] = h["FHC_STREAM_CFG_RESET"]
        for c in range(h["FHC_NUM_STAT"]):
            resets[h["FHC_STAT_OFFSET"](n, c)] = h["FHC_COUNTER_RESET"]
    assert sorted(resets) == rm.mapped_addresses(), "header and map list different registers"
    for addr, value in resets.items():
        rdata, slverr = await bench.access(addr, False)
        assert slverr == 0 and rdata == value, f"0x{addr:03x}: 0x{rdata:08x} != 0x{value:08x}"
    bench.finish()
