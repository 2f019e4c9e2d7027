# =============================================================================
# test_txw_regs.py : scheduler register unit tests against the register model
# =============================================================================

import re
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge

import txw_regs_model as rm

HEADER = Path(__file__).resolve().parents[4] / "sw" / "fhc_txw_regs.h"

CLK_PS = 10_000
MAX_WAITS = 4
UNITS = {"default": rm.DEFAULT_CFG, "custom": rm.CUSTOM_CFG}
CTRL_FIELDS = ["enable", "flush", "resync", "pps_delay", "frame_offset", "pps_tolerance",
               "class_enable", "late_send", "open_advance", "close_advance"]
EVENT_KEYS = ["time_jump", "missing_pps", "error_valid", "error", "invalid", "order",
              "unlocked", "released", "released_late", "dropped_late", "time_flush"]

# Time of a rising edge, so that every cycle runs from one rising edge to the next
clock_phase = 0


def cycle_now():
    return (int(get_sim_time("ps")) - clock_phase) // CLK_PS


def timeout(cycles):
    return {"timeout_time": cycles * CLK_PS // 1000, "timeout_unit": "ns"}


def time_fields(k):
    """Time inputs of cycle k: every field changes from one cycle to the next."""
    h = (k * 0x9E37_79B1 + 0x0123_4567) & rm.MASK32
    return {"now": h, "frame": (h >> 3) & 0x3FF, "subframe": (h >> 13) % 10,
            "slot": (h >> 17) & 1, "symbol": (h >> 18) % 14}


# =============================================================================
# Bench
# =============================================================================


class Bench:
    """Drives both units, logs every cycle's inputs and checks by replay."""

    def __init__(self, dut, seed, locked):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.static = {"locked": locked, "holdover": 0, "idle": 1, "level": [0] * 4}
        self.schedule = {}
        self.inputs = {}
        self.writes = {}
        self.snapshots = set()
        self.accesses = []
        self.samples = {}
        self.reset_cycles = set()
        self.start = None
        self.checks = 0

    # -------------------------------------------------------------------------
    # Clock, reset and per-cycle drivers
    # -------------------------------------------------------------------------

    async def start_clock_and_reset(self):
        d = self.dut
        d.rst_n.value = 0
        for name in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata",
                     "apb_pstrb", "apb_pprot"):
            getattr(d, name).value = 0
        self.apply(self.compose(-1))
        Clock(d.clk, CLK_PS, unit="ps").start(start_high=False)
        await RisingEdge(d.clk)
        global clock_phase
        clock_phase = int(get_sim_time("ps")) % CLK_PS
        cocotb.start_soon(self.driver())
        cocotb.start_soon(self.monitor())
        self.reset_cycles.update(range(cycle_now(), cycle_now() + 3))
        for _ in range(3):
            await RisingEdge(d.clk)
        d.rst_n.value = 1
        self.start = cycle_now()

    async def reset_again(self, cycles):
        """Hold reset for some cycles, from just after a rising edge."""
        d = self.dut
        first = cycle_now()
        d.rst_n.value = 0
        self.reset_cycles.update(range(first, first + cycles))
        await FallingEdge(d.clk)
        for unit in UNITS:
            assert int(getattr(d, f"{unit}_irq").value) == 0, f"{unit}: irq high in reset"
            assert int(getattr(d, f"{unit}_pready").value) == 0, f"{unit}: PREADY high in reset"
        for _ in range(cycles):
            await RisingEdge(d.clk)
        d.rst_n.value = 1

    def compose(self, k):
        inputs = {key: 0 for key in EVENT_KEYS}
        inputs.update({"intake_flushed": [0] * 4, "queue_flushed": [0] * 4,
                       "release_flushed": [0] * 4})
        inputs.update(time_fields(k))
        inputs.update({key: (list(v) if isinstance(v, list) else v)
                       for key, v in self.static.items()})
        inputs.update(self.schedule.get(k, {}))
        return inputs

    def apply(self, inputs):
        d = self.dut
        d.time_locked.value = inputs["locked"]
        d.time_holdover.value = inputs["holdover"]
        d.time_flush.value = inputs["time_flush"]
        d.time_now.value = inputs["now"]
        d.time_frame.value = inputs["frame"]
        d.time_subframe.value = inputs["subframe"]
        d.time_slot.value = inputs["slot"]
        d.time_symbol.value = inputs["symbol"]
        d.evt_time_jump.value = inputs["time_jump"]
        d.evt_missing_pps.value = inputs["missing_pps"]
        d.evt_error_valid.value = inputs["error_valid"]
        d.evt_error.value = inputs["error"]
        d.req_invalid.value = inputs["invalid"]
        d.req_order.value = inputs["order"]
        d.req_unlocked.value = inputs["unlocked"]
        d.req_released.value = inputs["released"]
        d.req_released_late.value = inputs["released_late"]
        d.req_dropped_late.value = inputs["dropped_late"]
        for name in ("intake_flushed", "queue_flushed", "release_flushed"):
            getattr(d, name).value = sum(v << (8 * n) for n, v in enumerate(inputs[name]))
        d.queue_level.value = sum(v << (8 * n) for n, v in enumerate(inputs["level"]))
        d.idle.value = inputs["idle"]

    async def driver(self):
        while True:
            k = cycle_now()
            inputs = self.compose(k)
            self.apply(inputs)
            self.inputs[k] = inputs
            await RisingEdge(self.dut.clk)

    async def monitor(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk)
            sample = {}
            for unit in UNITS:
                seen = {name: int(getattr(d, f"{unit}_{name}").value) for name in CTRL_FIELDS}
                for name in ("irq", "pready", "pslverr", "prdata"):
                    seen[name] = int(getattr(d, f"{unit}_{name}").value)
                sample[unit] = seen
            self.samples[cycle_now()] = sample

    async def until(self, k):
        while cycle_now() < k:
            await RisingEdge(self.dut.clk)

    async def idle_cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    def events_at(self, k, **events):
        self.schedule.setdefault(k, {}).update(events)

    def set_static(self, **values):
        """Change level inputs from the next cycle the driver composes."""
        for key, value in values.items():
            self.static[key] = value

    # -------------------------------------------------------------------------
    # APB master, called just after a rising edge
    # -------------------------------------------------------------------------

    async def access(self, addr, write, data=0, strb=0xF):
        d = self.dut
        setup = cycle_now()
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
            if int(d.default_pready.value):
                break
            await RisingEdge(d.clk)
            waits += 1
            assert waits <= MAX_WAITS, f"no PREADY at 0x{addr:03x}"
        last = cycle_now()
        result = {unit: (int(getattr(d, f"{unit}_prdata").value),
                         int(getattr(d, f"{unit}_pslverr").value)) for unit in UNITS}
        await RisingEdge(d.clk)
        d.apb_psel.value = 0
        d.apb_penable.value = 0
        if write:
            self.writes[last] = (addr, data, strb)
        elif addr & 0xFFC == rm.TIME_LO:
            self.snapshots.add(first)
        self.accesses.append({"setup": setup, "first": first, "last": last, "addr": addr,
                              "write": bool(write)})
        return result

    async def read(self, addr, unit="default"):
        return (await self.access(addr, False))[unit][0]

    async def write(self, addr, data, strb=0xF):
        await self.access(addr, True, data, strb)

    # -------------------------------------------------------------------------
    # Replay against the model
    # -------------------------------------------------------------------------

    def replay(self, unit):
        cfg = UNITS[unit]
        model = rm.RegModel(cfg)
        end = max(self.samples) + 1
        wanted = {}
        for a in self.accesses:
            for k in range(a["first"], a["last"] + 2):
                live = min(k, a["last"])
                wanted.setdefault(k, set()).add((a["addr"] & 0xFFC, live))
        views = {}
        checked = 0
        for k in range(min(self.inputs), end):
            if k in self.reset_cycles:
                model.reset()
            for addr, live in wanted.get(k, ()):
                views[(k, addr, live)] = model.value(addr, self.inputs[live])
            seen = self.samples.get(k, {}).get(unit)
            if seen is not None and (k >= self.start or k in self.reset_cycles):
                expected = model.ctrl()
                for name in CTRL_FIELDS:
                    assert seen[name] == expected[name], \
                        f"{unit} cycle {k}: {name} 0x{seen[name]:x} != 0x{expected[name]:x}"
                assert seen["irq"] == model.irq(), \
                    f"{unit} cycle {k}: irq {seen['irq']} != {model.irq()}"
                checked += 1
            if k in self.reset_cycles:
                continue
            model.step(self.inputs[k], self.writes.get(k), k in self.snapshots)

        for a in self.accesses:
            addr, first, last = a["addr"], a["first"], a["last"]
            mapped = rm.decode(addr, model.classes) is not None
            where = f"{unit} {'write' if a['write'] else 'read'} 0x{addr:03x} at cycle {first}"
            done = first if a["write"] else first + 1
            assert last == done, f"{where}: completed in cycle {last}, not {done}"
            for k in range(first, last + 1):
                seen = self.samples[k][unit]
                assert seen["pready"] == int(k == done), f"{where}: PREADY {seen['pready']} at {k}"
                error = int(k == done and not mapped)
                assert seen["pslverr"] == error, f"{where}: PSLVERR {seen['pslverr']} at {k}"
            checked += 1
            if a["write"]:
                continue
            rdata = self.samples[done][unit]["prdata"]
            if not mapped:
                expected = {0}
            elif addr & 0xFFC == rm.TIME_LO:
                expected = {rm.time_lo(self.inputs[first])}
            else:
                expected = {views[(k, addr & 0xFFC, min(k, last))] for k in range(first, last + 2)
                            if (k, addr & 0xFFC, min(k, last)) in views}
            assert rdata in expected, \
                f"{where}: 0x{rdata:08x} not in {[hex(v) for v in sorted(expected)]}"
            checked += 1
        return model, checked

    def finish(self):
        models = {}
        for unit in UNITS:
            model, checked = self.replay(unit)
            assert checked > 0, f"{unit}: nothing was checked"
            self.checks += checked
            models[unit] = model
        self.dut._log.info("%d checks passed", self.checks)
        return models


async def new_bench(dut, seed, locked=1):
    bench = Bench(dut, seed, locked)
    await bench.start_clock_and_reset()
    return bench


def reset_value(cfg, addr, idle=1):
    """Reset value of a register from the spec's field table, with LOCKED clear."""
    name, n = rm.decode(addr, cfg["num_classes"])
    table = {
        "ID": 0x5458_5731, "VERSION": 0x0001_0000, "CTRL": cfg["enable_reset"],
        "STATUS": idle << 2, "IRQ_ENABLE": 0, "PPS_DELAY": cfg["pps_delay_reset"],
        "FRAME_OFFSET": cfg["frame_offset_reset"], "PPS_TOLERANCE": cfg["pps_tolerance_reset"],
        "PPS_ERROR": 0, "TIME_HI": 0,
        "INFO": cfg["num_classes"] | cfg["queue_depth"] << 8,
        "OPEN_ADVANCE": cfg["open_advance_reset"], "CLOSE_ADVANCE": cfg["close_advance_reset"],
        "CLASS_CFG": cfg["class_enable_reset"], "LEVEL": 0,
    }
    return table.get(name, 0)


def all_addresses():
    return rm.mapped_addresses(rm.MAX_CLASSES)


def reset_order():
    """Every address, with TIME_HI read before a TIME_LO read captures it."""
    addresses = all_addresses()
    addresses.remove(rm.TIME_HI)
    return [rm.TIME_HI] + addresses


# =============================================================================
# Reset and access timing
# =============================================================================


@cocotb.test(**timeout(3000))
async def test_reset_values(dut):
    """Every register reads its reset value, from an access in the first cycle after reset."""
    bench = await new_bench(dut, 11, locked=0)
    first = True
    for addr in reset_order():
        result = await bench.access(addr, False)
        if first:
            assert bench.accesses[0]["setup"] == bench.start, "first access not in the first cycle"
            first = False
        for unit, cfg in UNITS.items():
            rdata, slverr = result[unit]
            if rm.decode(addr, cfg["num_classes"]) is None:
                assert (rdata, slverr) == (0, 1), f"{unit} 0x{addr:03x}: class above num_classes"
                continue
            if addr == rm.TIME_LO:
                continue
            expected = reset_value(cfg, addr)
            assert slverr == 0 and rdata == expected, \
                f"{unit} 0x{addr:03x}: 0x{rdata:08x} != reset 0x{expected:08x}"
    for unit, cfg in UNITS.items():
        present = (1 << cfg["num_classes"]) - 1
        assert int(getattr(dut, f"{unit}_enable").value) == cfg["enable_reset"]
        assert int(getattr(dut, f"{unit}_class_enable").value) == present * cfg["class_enable_reset"]
        assert int(getattr(dut, f"{unit}_late_send").value) == 0
        assert int(getattr(dut, f"{unit}_pps_delay").value) == cfg["pps_delay_reset"]
        assert int(getattr(dut, f"{unit}_frame_offset").value) == cfg["frame_offset_reset"]
        assert int(getattr(dut, f"{unit}_pps_tolerance").value) == cfg["pps_tolerance_reset"]
        advances = sum(cfg["open_advance_reset"] << (32 * n) for n in range(cfg["num_classes"]))
        assert int(getattr(dut, f"{unit}_open_advance").value) == advances
        assert int(getattr(dut, f"{unit}_irq").value) == 0
    bench.finish()


@cocotb.test(**timeout(2000))
async def test_first_cycle_write(dut):
    """A write in the first cycle after reset takes effect, with pulses in its effect cycle."""
    bench = await new_bench(dut, 12)
    await bench.write(rm.CTRL, rm.CTRL_FLUSH | rm.CTRL_RESYNC)
    access = bench.accesses[0]
    assert access["setup"] == bench.start and access["last"] == bench.start + 1
    await bench.idle_cycles(3)
    effect = access["last"] + 1
    for unit in UNITS:
        for k in range(bench.start, effect + 3):
            flush = bench.samples[k][unit]["flush"]
            resync = bench.samples[k][unit]["resync"]
            assert (flush, resync) == ((1, 1) if k == effect else (0, 0)), \
                f"{unit} cycle {k}: flush {flush} resync {resync}"
        assert bench.samples[effect][unit]["enable"] == 0, f"{unit}: ENABLE not written"
    assert await bench.read(rm.CTRL) == 0, "command bits read back"
    bench.finish()


@cocotb.test(**timeout(3000))
async def test_reset_midway(dut):
    """A reset in mid-run returns every register to its reset value and holds irq low."""
    bench = await new_bench(dut, 13)
    for addr in all_addresses():
        data = int(bench.rng.integers(0, 1 << 32))
        if addr == rm.CTRL:
            data &= rm.CTRL_ENABLE
        await bench.write(addr, data)
    k = cycle_now() + 1
    bench.events_at(k, invalid=1, time_jump=1, released=1, queue_flushed=[9, 9, 9, 9])
    await bench.write(rm.IRQ_ENABLE, rm.STATUS_EVENTS)
    await bench.read(rm.TIME_LO)
    await bench.idle_cycles(2)
    assert int(dut.default_irq.value) == 1 and int(dut.custom_irq.value) == 1
    await bench.reset_again(3)
    bench.set_static(locked=0)
    await bench.idle_cycles(3)
    for addr in reset_order():
        result = await bench.access(addr, False)
        for unit, cfg in UNITS.items():
            if rm.decode(addr, cfg["num_classes"]) is None or addr == rm.TIME_LO:
                continue
            assert result[unit] == (reset_value(cfg, addr), 0), f"{unit} 0x{addr:03x} after reset"
    bench.finish()


# =============================================================================
# Field access
# =============================================================================


@cocotb.test(**timeout(12000))
async def test_rw_strobes(dut):
    """Random data and PSTRB on every register; read-only writes are ignored."""
    bench = await new_bench(dut, 14)
    addresses = all_addresses()
    for _ in range(2):
        for addr in addresses:
            data = int(bench.rng.integers(0, 1 << 32))
            await bench.write(addr, data, int(bench.rng.integers(0, 16)))
            await bench.read(addr)
    writable = [rm.CTRL, rm.IRQ_ENABLE, rm.PPS_DELAY, rm.FRAME_OFFSET, rm.PPS_TOLERANCE]
    writable += [rm.class_addr(n, name) for n in range(4)
                 for name in ("OPEN_ADVANCE", "CLOSE_ADVANCE", "CLASS_CFG")]
    for _ in range(400):
        addr = int(bench.rng.choice(writable))
        await bench.write(addr, int(bench.rng.integers(0, 1 << 32)), int(bench.rng.integers(0, 16)))
        if bench.rng.random() < 0.5:
            await bench.read(addr)
    for addr in addresses:
        await bench.read(addr)

    # Every field takes both values through its own strobe
    await bench.write(rm.PPS_DELAY, 0xFFFF_FFFF)
    await bench.write(rm.PPS_DELAY, 0x0000_0000, 0b0101)
    assert await bench.read(rm.PPS_DELAY) == 0xFF00_FF00
    await bench.write(rm.FRAME_OFFSET, 0xFFFF_FFFF)
    assert await bench.read(rm.FRAME_OFFSET) == 0x3FF
    await bench.write(rm.FRAME_OFFSET, 0x0000_0000, 0b0010)
    assert await bench.read(rm.FRAME_OFFSET) == 0x0FF
    await bench.write(rm.CTRL, 0xFFFF_FFF1)
    assert await bench.read(rm.CTRL) == 1
    await bench.write(rm.CTRL, 0x0000_0000, 0b1110)
    assert await bench.read(rm.CTRL) == 1, "CTRL.ENABLE written without its strobe"
    await bench.write(rm.IRQ_ENABLE, 0xFFFF_FFFF)
    assert await bench.read(rm.IRQ_ENABLE) == rm.STATUS_EVENTS
    await bench.write(rm.IRQ_ENABLE, 0x0000_0000, 0b1101)
    assert await bench.read(rm.IRQ_ENABLE) == rm.STATUS_EVENTS
    await bench.write(rm.class_addr(2, "CLASS_CFG"), 0xFFFF_FFFF)
    assert await bench.read(rm.class_addr(2, "CLASS_CFG")) == 3
    await bench.write(rm.class_addr(2, "CLASS_CFG"), 0x0000_0002, 0b0001)
    assert await bench.read(rm.class_addr(2, "CLASS_CFG")) == 2
    bench.finish()


@cocotb.test(**timeout(30000))
async def test_unmapped_sweep(dut):
    """PSLVERR, zero data and no change on every unmapped address from 0x000 to 0xFFC."""
    bench = await new_bench(dut, 15)
    for addr in range(0, 0x1000, 4):
        await bench.read(addr | int(bench.rng.integers(0, 4)))
    for addr in range(0, 0x1000, 4):
        if rm.decode(addr, rm.CUSTOM_CFG["num_classes"]) is None:
            await bench.write(addr | int(bench.rng.integers(0, 4)), 0xFFFF_FFFF, 0xF)
    for addr in all_addresses():
        await bench.read(addr)

    # 15 global registers and eight per class
    for unit, cfg in UNITS.items():
        errors = sum(1 for a in bench.accesses[:1024]
                     if a["first"] in bench.samples
                     and bench.samples[a["first"] + 1][unit]["pslverr"])
        assert errors == 1024 - 15 - 8 * cfg["num_classes"], f"{unit}: {errors} unmapped words"
    bench.finish()


# =============================================================================
# Status, interrupt and control pulses
# =============================================================================


@cocotb.test(**timeout(6000))
async def test_w1c_sticky(dut):
    """W1C clears a sticky bit unless its event comes in the same cycle."""
    bench = await new_bench(dut, 16)
    sources = [{"invalid": 1}, {"order": 1}, {"unlocked": 1}, {"dropped_late": 0b0100},
               {"time_jump": 1}, {"missing_pps": 1}]
    for trial in range(24):
        k = cycle_now() + 2
        for bit, source in enumerate(sources):
            bench.events_at(k, **source)
        await bench.until(k + 2)

        # The write's access phase is the cycle after setup
        setup = cycle_now() + 2
        clear = int(bench.rng.integers(1, 64))
        keep = int(bench.rng.integers(0, 64))
        offset = [0, -1, 1][trial % 3]
        for bit, source in enumerate(sources):
            if keep >> bit & 1:
                bench.events_at(setup + 1 + offset, **source)
        await bench.until(setup)
        await bench.write(rm.STATUS, clear << 8 | int(bench.rng.integers(0, 256)),
                          0b0010 | int(bench.rng.integers(0, 16)))
        await bench.idle_cycles(1)
        status = await bench.read(rm.STATUS)
        if offset == 0:
            expected = (0x3F & ~clear) | keep
        elif offset < 0:
            expected = 0x3F & ~clear
        else:
            expected = (0x3F & ~clear) | keep
        assert (status >> 8) & 0x3F == expected, \
            f"offset {offset} clear 0x{clear:02x} keep 0x{keep:02x}: STATUS 0x{status:08x}"
        await bench.write(rm.STATUS, 0x3F00)
    bench.finish()


@cocotb.test(**timeout(6000))
async def test_late_sources(dut):
    """STATUS.LATE is set by RELEASED_LATE or DROPPED_LATE of any class."""
    bench = await new_bench(dut, 17)
    for n in range(4):
        for key in ("released_late", "dropped_late"):
            await bench.write(rm.STATUS, 0x3F00)
            k = cycle_now() + 2
            bench.events_at(k, **{key: 1 << n})
            await bench.until(k + 1)
            status = await bench.read(rm.STATUS)
            assert status & rm.STATUS_EVENTS == 1 << 11, f"{key}[{n}]: STATUS 0x{status:08x}"
    bench.finish()


@cocotb.test(**timeout(8000))
async def test_irq(dut):
    """irq is high exactly while an enabled sticky bit is set."""
    bench = await new_bench(dut, 18)
    sources = [{"invalid": 1}, {"order": 1}, {"unlocked": 1}, {"released_late": 0b0001},
               {"time_jump": 1}, {"missing_pps": 1}]
    for bit in range(6):
        await bench.write(rm.STATUS, 0x3F00)
        await bench.write(rm.IRQ_ENABLE, 1 << (8 + bit))
        k = cycle_now() + 2
        for other, source in enumerate(sources):
            if other != bit:
                bench.events_at(k, **source)
        await bench.until(k + 1)
        await FallingEdge(dut.clk)
        assert int(dut.default_irq.value) == 0, f"bit {bit}: irq from other bits"

        await RisingEdge(dut.clk)
        k = cycle_now() + 1
        bench.events_at(k, **sources[bit])
        await bench.until(k + 1)
        await FallingEdge(dut.clk)
        assert int(dut.default_irq.value) == 1, f"bit {bit}: no irq"
        assert int(dut.custom_irq.value) == 1, f"bit {bit}: no irq on the custom unit"

        await RisingEdge(dut.clk)
        await bench.write(rm.IRQ_ENABLE, 0)
        await FallingEdge(dut.clk)
        assert int(dut.default_irq.value) == 0, f"bit {bit}: irq with enable clear"

        await RisingEdge(dut.clk)
        await bench.write(rm.IRQ_ENABLE, 1 << (8 + bit))
        await FallingEdge(dut.clk)
        assert int(dut.default_irq.value) == 1, f"bit {bit}: irq lost"

        await RisingEdge(dut.clk)
        await bench.write(rm.STATUS, 1 << (8 + bit))
        await FallingEdge(dut.clk)
        assert int(dut.default_irq.value) == 0, f"bit {bit}: irq after clear"
        await RisingEdge(dut.clk)
    bench.finish()


@cocotb.test(**timeout(8000))
async def test_ctrl_pulses(dut):
    """RESYNC and FLUSH pulse in exactly the effect cycle and need byte 0's strobe."""
    bench = await new_bench(dut, 19)
    expected_flush = set()
    expected_resync = set()
    for trial in range(120):
        data = int(bench.rng.integers(0, 1 << 32)) & ~rm.CTRL_STATS_CLEAR
        strb = int(bench.rng.integers(0, 16))
        await bench.write(rm.CTRL, data, strb)
        effect = bench.accesses[-1]["last"] + 1
        if strb & 1 and data & rm.CTRL_FLUSH:
            expected_flush.add(effect)
        if strb & 1 and data & rm.CTRL_RESYNC:
            expected_resync.add(effect)
        if bench.rng.random() < 0.3:
            await bench.idle_cycles(int(bench.rng.integers(1, 4)))
    await bench.idle_cycles(2)
    flushes = {k for k, s in bench.samples.items() if k >= bench.start and s["default"]["flush"]}
    resyncs = {k for k, s in bench.samples.items() if k >= bench.start and s["default"]["resync"]}
    assert flushes == expected_flush, "FLUSH pulses in other cycles"
    assert resyncs == expected_resync, "RESYNC pulses in other cycles"
    assert len(flushes) > 10 and len(resyncs) > 10
    bench.finish()


@cocotb.test(**timeout(6000))
async def test_live_status(dut):
    """LOCKED, HOLDOVER, IDLE and LEVEL read the inputs; PPS_ERROR follows error_valid."""
    bench = await new_bench(dut, 20)
    for _ in range(40):
        levels = [int(v) for v in bench.rng.integers(0, 33, 4)]
        locked, holdover, idle = (int(v) for v in bench.rng.integers(0, 2, 3))
        bench.set_static(locked=locked, holdover=holdover, idle=idle, level=levels)
        await bench.idle_cycles(2)
        status = await bench.read(rm.STATUS)
        assert status & 7 == locked | holdover << 1 | idle << 2, f"STATUS 0x{status:08x}"
        n = int(bench.rng.integers(0, 4))
        level = await bench.read(rm.class_addr(n, "LEVEL"))
        assert level == levels[n], f"LEVEL[{n}] {level} != {levels[n]}"

        # PPS_ERROR takes the error of the last valid cycle only
        k = cycle_now() + 2
        value = int(bench.rng.integers(0, 1 << 32))
        bench.events_at(k, error_valid=1, error=value)
        bench.events_at(k + 1, error_valid=0, error=value ^ 0xFFFF_FFFF)
        await bench.until(k + 2)
        assert await bench.read(rm.PPS_ERROR) == value
    bench.finish()


@cocotb.test(**timeout(6000))
async def test_snapshot(dut):
    """A TIME_LO read captures the time of its first access cycle into both words."""
    bench = await new_bench(dut, 21)
    assert await bench.read(rm.TIME_HI) == 0, "TIME_HI before any capture"
    for trial in range(30):
        bench.set_static(locked=trial & 1)
        await bench.idle_cycles(2 + trial % 3)
        low = await bench.read(rm.TIME_LO)
        first = bench.accesses[-1]["first"]
        captured = bench.inputs[first]
        assert low == rm.time_lo(captured), \
            f"TIME_LO 0x{low:08x}, cycle {first} is 0x{rm.time_lo(captured):08x}"
        assert low >> 31 == trial & 1
        await bench.idle_cycles(trial % 4)
        for _ in range(2):
            high = await bench.read(rm.TIME_HI)
            assert high == captured["now"], f"TIME_HI 0x{high:08x} != 0x{captured['now']:08x}"
    bench.finish()


# =============================================================================
# Counters
# =============================================================================


@cocotb.test(**timeout(6000))
async def test_counter_sources(dut):
    """Several sources in one cycle add up, on every class and global counter."""
    bench = await new_bench(dut, 22)
    k = cycle_now() + 2
    bench.events_at(k, invalid=1, order=1, unlocked=1, released=0b0100, dropped_late=0b1111,
                    intake_flushed=[255, 1, 0, 7], queue_flushed=[255, 0, 3, 7],
                    release_flushed=[255, 2, 0, 7])
    bench.events_at(k + 1, released_late=0b0100, dropped_late=0b0100,
                    intake_flushed=[1, 1, 1, 1], queue_flushed=[1, 1, 1, 1],
                    release_flushed=[1, 1, 1, 1])
    bench.events_at(k + 2, invalid=1, released=0b0001, dropped_late=0b0001)
    await bench.until(k + 4)
    expected = {
        "DROP_INVALID": 2, "DROP_ORDER": 1, "DROP_UNLOCKED": 1,
        (0, "RELEASED"): 1, (0, "DROPPED_LATE"): 2, (0, "FLUSHED"): 768,
        (1, "FLUSHED"): 6, (1, "DROPPED_LATE"): 1,
        (2, "RELEASED"): 1, (2, "RELEASED_LATE"): 1, (2, "DROPPED_LATE"): 2, (2, "FLUSHED"): 6,
        (3, "DROPPED_LATE"): 1, (3, "FLUSHED"): 24,
    }
    for name in rm.DROP_NAMES:
        addr = [a for a, g in rm.GLOBAL_NAMES.items() if g == name][0]
        result = await bench.access(addr, False)
        for unit in UNITS:
            assert result[unit][0] == expected[name], f"{unit} {name} {result[unit][0]}"
    for n in range(4):
        for name in rm.COUNTER_NAMES:
            result = await bench.access(rm.class_addr(n, name), False)
            for unit, cfg in UNITS.items():
                if n >= cfg["num_classes"]:
                    continue
                want = expected.get((n, name), 0)
                assert result[unit][0] == want, f"{unit} {name}[{n}] {result[unit][0]} != {want}"
    bench.finish()


@cocotb.test(**timeout(8000))
async def test_clear_vs_increment(dut):
    """STATS_CLEAR wins over an event of its access cycle; later events count."""
    bench = await new_bench(dut, 23)
    common = {"invalid": 1, "order": 1, "unlocked": 1, "dropped_late": 0b1111,
              "intake_flushed": [1, 1, 1, 1], "queue_flushed": [1, 1, 1, 1],
              "release_flushed": [1, 1, 1, 1], "time_jump": 1}

    # One beat a cycle, so RELEASED and RELEASED_LATE take turns
    for beat, n, name in (("released", 1, "RELEASED"), ("released_late", 2, "RELEASED_LATE")):
        every = dict(common, **{beat: 1 << n})
        for offset in range(-3, 4):
            k = cycle_now() + 2
            for j in range(3):
                bench.events_at(k + 2 * j, **every)
            await bench.until(k + 8)
            setup = cycle_now() + 5
            access = setup + 1
            bench.events_at(access + offset, **every)
            await bench.until(setup)
            await bench.write(rm.CTRL, rm.CTRL_ENABLE | rm.CTRL_STATS_CLEAR)
            await bench.idle_cycles(3)
            counted = 1 if offset > 0 else 0
            for drop in rm.DROP_NAMES:
                addr = [a for a, g in rm.GLOBAL_NAMES.items() if g == drop][0]
                value = await bench.read(addr)
                assert value == counted, f"offset {offset}: {drop} = {value}"
            for m, counter, per in ((n, name, 1), (0, "DROPPED_LATE", 1), (3, "FLUSHED", 3)):
                value = await bench.read(rm.class_addr(m, counter))
                assert value == counted * per, f"offset {offset}: {counter}[{m}] = {value}"
            status = await bench.read(rm.STATUS)
            assert status & rm.STATUS_EVENTS == 0x1F00, \
                f"clear touched sticky bits: 0x{status:08x}"
    bench.finish()


@cocotb.test(**timeout(60000))
async def test_counters_random(dut):
    """Random events with concurrent reads, W1C writes and clears, checked by replay."""
    bench = await new_bench(dut, 24)
    first = cycle_now() + 2
    cycles = 5000
    for k in range(first, first + cycles):
        rng = bench.rng
        events = {key: int(rng.random() < 0.1) for key in
                  ("invalid", "order", "unlocked", "time_jump", "missing_pps")}
        beat = int(rng.integers(0, 12))
        events["released"] = 1 << beat if beat < 4 else 0
        events["released_late"] = 1 << (beat - 4) if 4 <= beat < 8 else 0
        events["dropped_late"] = int(rng.integers(0, 16)) if rng.random() < 0.2 else 0
        for name in ("intake_flushed", "queue_flushed", "release_flushed"):
            events[name] = [int(v) if rng.random() < 0.05 else 0 for v in rng.integers(0, 256, 4)]
        events["error_valid"] = int(rng.random() < 0.05)
        events["error"] = int(rng.integers(0, 1 << 32))
        events["level"] = [int(v) for v in rng.integers(0, 33, 4)]
        events["idle"] = int(rng.integers(0, 2))
        events["locked"] = int(rng.random() < 0.9)
        events["holdover"] = int(rng.random() < 0.1)
        bench.schedule[k] = events
    counters = [a for a in all_addresses()
                if rm.decode(a, 4)[0] in rm.COUNTER_NAMES + rm.DROP_NAMES]
    clears = 0
    while cycle_now() < first + cycles - 20:
        choice = bench.rng.random()
        if choice < 0.75:
            await bench.read(int(bench.rng.choice(counters)))
        elif choice < 0.78:
            await bench.write(rm.CTRL, rm.CTRL_ENABLE | rm.CTRL_STATS_CLEAR)
            clears += 1
        elif choice < 0.86:
            await bench.write(rm.STATUS, int(bench.rng.integers(0, 1 << 32)),
                              int(bench.rng.integers(0, 16)))
        elif choice < 0.9:
            await bench.write(rm.IRQ_ENABLE, int(bench.rng.integers(0, 64)) << 8)
        else:
            await bench.read(int(bench.rng.choice([rm.STATUS, rm.PPS_ERROR, rm.TIME_LO,
                                                    rm.TIME_HI, rm.class_addr(1, "LEVEL")])))
    await bench.until(first + cycles + 2)
    for addr in all_addresses():
        await bench.read(addr)
    models = bench.finish()
    assert clears >= 3, f"only {clears} clears"
    assert sum(models["default"].counters()) > 1000, "too few events counted to be a test"


@cocotb.test(**timeout(3000))
async def test_counter_wrap(dut):
    """Counters wrap at 32 bits; the count is preset through the simulator."""
    bench = await new_bench(dut, 25)
    unit = dut.u_default
    await bench.idle_cycles(1)
    unit.drop_order_q.value = 0xFFFF_FFFE
    unit.g_class[1].g_present.flushed_q.value = 0xFFFF_FF00
    unit.g_class[3].g_present.released_q.value = 0xFFFF_FFFF
    k = cycle_now() + 2
    bench.events_at(k, order=1, released=0b1000, queue_flushed=[0, 255, 0, 0],
                    intake_flushed=[0, 255, 0, 0], release_flushed=[0, 255, 0, 0])
    bench.events_at(k + 1, order=1)
    bench.events_at(k + 2, order=1)
    await bench.until(k + 4)
    assert await bench.read(rm.DROP_ORDER) == 1
    assert await bench.read(rm.class_addr(1, "FLUSHED")) == (0xFFFF_FF00 + 765) & rm.MASK32
    assert await bench.read(rm.class_addr(3, "RELEASED")) == 0


# =============================================================================
# Software header
# =============================================================================


def load_header(path):
    """Evaluate the header's object-like and function-like macros in Python."""
    text = path.read_text()
    namespace = {}
    pattern = re.compile(r"^#define[ \t]+(FHC_TXW_\w+)(\(([\w ,]*)\))?[ \t]+(\S.*?)[ \t]*$", re.M)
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
    """The software header agrees with the register map and the reset values read."""
    h = load_header(HEADER)
    bench = await new_bench(dut, 26, locked=0)

    for addr, name in rm.GLOBAL_NAMES.items():
        assert h[f"FHC_TXW_{name}_OFFSET"] == addr, name
    assert h["FHC_TXW_MAX_CLASSES"] == rm.MAX_CLASSES
    assert h["FHC_TXW_CLASS_STRIDE"] == rm.CLASS_STRIDE
    for n in range(rm.MAX_CLASSES):
        for name in rm.CLASS_NAMES:
            addr = rm.class_addr(n, name)
            assert h[f"FHC_TXW_{name}_OFFSET"](n) == addr == h["FHC_TXW_CLASS_OFFSET"](n, h[f"FHC_TXW_{name}"])
            assert h["FHC_TXW_CLASS_ADDR"](0x8000, n, h[f"FHC_TXW_{name}"]) == 0x8000 + addr
    assert h["FHC_TXW_ID_VALUE"] == rm.ID_VALUE
    assert h["FHC_TXW_VERSION_VALUE"] == rm.VERSION_VALUE

    fields = {
        "CTRL_ENABLE": rm.CTRL_ENABLE, "CTRL_RESYNC": rm.CTRL_RESYNC, "CTRL_FLUSH": rm.CTRL_FLUSH,
        "CTRL_STATS_CLEAR": rm.CTRL_STATS_CLEAR, "STATUS_LOCKED": rm.STATUS_LOCKED,
        "STATUS_HOLDOVER": rm.STATUS_HOLDOVER, "STATUS_IDLE": rm.STATUS_IDLE,
        "STATUS_EVENTS": rm.STATUS_EVENTS, "IRQ_ENABLE": rm.STATUS_EVENTS,
        "FRAME_OFFSET": rm.FRAME_OFFSET_MASK, "PPS_DELAY": rm.MASK32, "PPS_TOLERANCE": rm.MASK32,
        "PPS_ERROR": rm.MASK32, "TIME_LO_FRAME": 0x3FF, "TIME_LO_SUBFRAME": 0xF << 10,
        "TIME_LO_SLOT": 1 << 14, "TIME_LO_SYMBOL": 0xF << 16, "TIME_LO_LOCKED": 1 << 31,
        "INFO_CLASSES": 0xFF, "INFO_DEPTH": 0xFFFF << 8, "ADVANCE": rm.MASK32,
        "CLASS_CFG_ENABLE": rm.CLASS_ENABLE, "CLASS_CFG_LATE_SEND": rm.CLASS_LATE_SEND,
    }
    for i, name in enumerate(rm.STICKY_NAMES):
        fields[f"STATUS_{name}"] = 1 << (8 + i)
    for field, mask in fields.items():
        assert h[f"FHC_TXW_{field}_MASK"] == mask, field
        shift = h[f"FHC_TXW_{field}_SHIFT"]
        assert mask >> shift & 1 and (mask & ((1 << shift) - 1)) == 0, field

    resets = {h[f"FHC_TXW_{name}_OFFSET"]: h[f"FHC_TXW_{name}_RESET"]
              for name in ("CTRL", "STATUS", "IRQ_ENABLE", "PPS_DELAY", "FRAME_OFFSET",
                           "PPS_TOLERANCE", "PPS_ERROR", "TIME_HI", "INFO")}
    resets[h["FHC_TXW_ID_OFFSET"]] = h["FHC_TXW_ID_VALUE"]
    resets[h["FHC_TXW_VERSION_OFFSET"]] = h["FHC_TXW_VERSION_VALUE"]
    for name in ("DROP_INVALID", "DROP_ORDER", "DROP_UNLOCKED"):
        resets[h[f"FHC_TXW_{name}_OFFSET"]] = h["FHC_TXW_COUNTER_RESET"]
    for n in range(h["FHC_TXW_MAX_CLASSES"]):
        for name, reset in (("OPEN_ADVANCE", "OPEN_ADVANCE"), ("CLOSE_ADVANCE", "CLOSE_ADVANCE"),
                            ("CLASS_CFG", "CLASS_CFG"), ("LEVEL", "LEVEL"),
                            ("RELEASED", "COUNTER"), ("RELEASED_LATE", "COUNTER"),
                            ("DROPPED_LATE", "COUNTER"), ("FLUSHED", "COUNTER")):
            resets[h[f"FHC_TXW_{name}_OFFSET"](n)] = h[f"FHC_TXW_{reset}_RESET"]
    listed = sorted(list(resets) + [h["FHC_TXW_TIME_LO_OFFSET"]])
    assert listed == all_addresses(), "header and map list different registers"
    for addr, value in resets.items():
        rdata, slverr = (await bench.access(addr, False))["default"]
        assert slverr == 0 and rdata == value, f"0x{addr:03x}: 0x{rdata:08x} != 0x{value:08x}"
        assert value == reset_value(rm.DEFAULT_CFG, addr), f"0x{addr:03x}: header reset value"
    bench.finish()
