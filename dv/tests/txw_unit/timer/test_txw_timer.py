"""Timer unit tests against a cycle model written from the specification."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from timer_model import SYMBOLS, Inputs, Outputs, TimerConfig, TimerModel

CFG = TimerConfig(sym0_cycles=20, sym_cycles=16, frames_per_second=4, sfn_frames=16, sync_stages=2)
DEFAULT = TimerConfig(sym0_cycles=13344, sym_cycles=13152, frames_per_second=100, sfn_frames=1024,
                      sync_stages=2)
SLOT = CFG.slot
FRAME = CFG.frame
SECOND = CFG.second
PERIOD = CFG.period
LATENCY = CFG.latency

# Cycles that PPS stays high, and how long the seconds bus leads it
PPS_HIGH = 64
TAI_LEAD = 40

OUTPUT_FIELDS = Outputs._fields
INPUT_FIELDS = ("rst_n", "pps", "tai_seconds", "pps_delay", "frame_offset", "pps_tolerance")

# Fields of the wrapper's observed word, most significant first
OBSERVED = (("locked", 1), ("holdover", 1), ("flush", 1), ("now", 32), ("frame", 10),
            ("subframe", 4), ("slot", 1), ("symbol", 4), ("time_jump", 1), ("missing_pps", 1),
            ("error_valid", 1), ("error", 32), ("sym_tick", 1), ("time_valid", 1),
            ("time_frame", 10), ("time_subframe", 4), ("time_slot", 1), ("time_symbol", 4))


def observed_slices():
    slices = []
    shift = 0
    for name, width in reversed(OBSERVED):
        slices.append((name, shift, (1 << width) - 1))
        shift += width
    return tuple(slices)


OBSERVED_SLICES = observed_slices()


def signed32(value):
    return value - (1 << 32) if value & (1 << 31) else value


def rng_for(name):
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    return np.random.default_rng([seed, sum(name.encode())])


# =============================================================================
# Testbench environment
# =============================================================================


class View:
    """One timer of the wrapper, its model and its record."""

    def __init__(self, name, handle, cfg):
        self.name = name
        self.handle = handle
        self.model = TimerModel(cfg)
        self.history = []

    def read(self, cycle):
        word = int(self.handle.value)
        values = {name: (word >> shift) & mask for name, shift, mask in OBSERVED_SLICES}
        values["error"] = signed32(values["error"]) if values["error_valid"] else None
        plain = tuple(values.pop("time_" + name) for name in ("frame", "subframe", "slot", "symbol"))
        assert plain == (values["frame"], values["subframe"], values["slot"], values["symbol"]), \
            f"cycle {cycle}: time outputs {plain} differ from the unit time"
        return Outputs(**values)

    def check(self, cycle, resync, inputs):
        expected = self.model.outputs(resync)
        actual = self.read(cycle)
        self.history.append(actual)
        if expected != actual:
            wrong = [f"{name} is {got}, expected {want}"
                     for name, want, got in zip(OUTPUT_FIELDS, expected, actual) if want != got]
            raise AssertionError(f"{self.name} timer, cycle {cycle}: {', '.join(wrong)} "
                                 f"(inputs {inputs})")
        return actual


class Bench:
    """Drives the timers a cycle at a time and checks every output against
    the model in every cycle. Inputs are driven in the middle of a cycle and
    sampled at the edge that ends it. The timer with the default
    configuration is checked only when asked for."""

    def __init__(self, dut, with_default=False):
        self.dut = dut
        self.view = View("scaled", dut.observed, CFG)
        self.views = [self.view]
        self.default = None
        if with_default:
            self.default = View("default", dut.observed_default, DEFAULT)
            self.views.append(self.default)
        self.inputs = Inputs(rst_n=0)
        self.driven = {}
        self.cycle = 0
        self.pps_plan = {}
        self.tai_plan = {}
        self.resync_plan = set()
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())

    @property
    def model(self):
        return self.view.model

    async def start(self):
        self._drive()
        await RisingEdge(self.dut.clk)

    # -- stimulus -------------------------------------------------------------

    def set(self, **changes):
        self.inputs = self.inputs.but(**changes)

    def plan_pps(self, rise, seconds, high=PPS_HIGH, tai_lead=TAI_LEAD):
        """PPS driven high in cycle `rise` (edge E = rise + 1), the seconds
        bus changed `tai_lead` cycles earlier."""
        for cycle in range(rise, rise + high):
            self.pps_plan[cycle] = 1
        self.pps_plan.setdefault(rise + high, 0)
        self.tai_plan[max(rise - tai_lead, self.cycle)] = seconds

    def resync_at(self, cycle):
        assert cycle > self.cycle, "RESYNC must be planned a cycle ahead"
        self.resync_plan.add(cycle)

    def quiet(self):
        """Drops planned PPS and seconds changes and drives PPS low."""
        self.pps_plan.clear()
        self.tai_plan.clear()
        self.set(pps=0)

    def _drive(self):
        if self.cycle in self.pps_plan:
            self.set(pps=self.pps_plan.pop(self.cycle))
        if self.cycle in self.tai_plan:
            self.set(tai_seconds=self.tai_plan.pop(self.cycle))
        values = {name: getattr(self.inputs, name) for name in INPUT_FIELDS}
        values["resync_next"] = int(self.cycle + 1 in self.resync_plan)
        for name, value in values.items():
            if self.driven.get(name) != value:
                getattr(self.dut, name).value = value
                self.driven[name] = value

    # -- one cycle ------------------------------------------------------------

    async def step(self):
        await FallingEdge(self.dut.clk)
        resync = self.cycle in self.resync_plan
        self.resync_plan.discard(self.cycle)
        for view in self.views:
            actual = view.check(self.cycle, resync, self.inputs)
        self._drive()
        for view in self.views:
            view.model.advance(self.inputs)
        self.cycle += 1
        return actual

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_to(self, cycle):
        while self.cycle <= cycle:
            await self.step()

    async def reset(self, cycles=4):
        self.set(rst_n=0)
        await self.run(cycles)
        self.set(rst_n=1)

    # -- views of the record --------------------------------------------------

    def cycles_where(self, field, start=0, end=None, view=None):
        history = (view or self.view).history
        end = len(history) if end is None else end
        return [c for c in range(start, end) if getattr(history[c], field)]

    def at(self, cycle, view=None):
        return (view or self.view).history[cycle]


async def new_bench(dut, with_default=False):
    bench = Bench(dut, with_default)
    await bench.start()
    return bench


async def locked_bench(dut, seconds=7, offset=0, rise=20, delay=0):
    """Bench after reset and a first alignment; returns it and that cycle."""
    bench = await new_bench(dut)
    bench.set(pps_delay=delay, frame_offset=offset, pps_tolerance=1)
    await bench.reset()
    rise += bench.cycle
    bench.plan_pps(rise, seconds)
    align = rise + 1 + LATENCY + delay
    await bench.run_to(align)
    assert bench.at(align).locked and not bench.at(align - 1).locked
    return bench, align


# =============================================================================
# Alignment latency and frame numbering
# =============================================================================


@cocotb.test()
async def test_alignment_delay(dut):
    """The alignment cycle is edge E + 6 + PPS_DELAY, to the cycle."""
    bench = await new_bench(dut)
    for delay in (0, 1, 2, 3, 7, 100, 1234):
        bench.quiet()
        bench.set(pps_delay=delay, frame_offset=0)
        await bench.reset()
        rise = bench.cycle + 10
        seconds = 9 + delay
        bench.plan_pps(rise, seconds)
        align = rise + 1 + LATENCY + delay
        await bench.run_to(align + 30)

        locked = bench.cycles_where("locked", rise)
        assert locked and locked[0] == align, f"PPS_DELAY {delay}: locked from {locked[:1]}"
        frame = (seconds * 4) % 16
        out = bench.at(align)
        assert out.now == frame * FRAME and out.frame == frame
        assert (out.subframe, out.slot, out.symbol) == (0, 0, 0)
        assert out.sym_tick and out.error_valid and out.error == 0 and not out.time_jump
        assert bench.cycles_where("error_valid", rise) == [align]


@cocotb.test()
async def test_seconds_sample_edge(dut):
    """tai_seconds is taken at edge E + sync_stages and at no other edge."""
    bench = await new_bench(dut)
    await bench.reset()
    rise = bench.cycle + 10
    edge = rise + 1
    # Only the value driven in the cycle before edge E + 2 is the right one
    bench.plan_pps(rise, 100, tai_lead=5)
    bench.tai_plan[edge + 1] = 2
    bench.tai_plan[edge + 2] = 300
    align = edge + LATENCY
    await bench.run_to(align + 2)
    assert bench.at(align).frame == (2 * 4) % 16 == 8
    assert bench.at(align).now == 8 * FRAME


@cocotb.test()
async def test_frame_numbering(dut):
    """Frame N = (S x frames_per_second + FRAME_OFFSET) mod sfn_frames, low
    10 bits of S only, by locking loads and by time jumps."""
    cases = [(0, 0), (1, 0), (3, 3), (4, 0), (1023, 0), (1024, 0), (1025, 5),
             (0xFFFF_FC03, 0), (0x1234_5677, 1023), (7, 12)]
    bench = await new_bench(dut)
    await bench.reset()
    for index, (seconds, offset) in enumerate(cases):
        bench.set(frame_offset=offset)
        if index % 2 == 0:
            bench.resync_at(bench.cycle + 2)
        rise = bench.cycle + 20
        bench.plan_pps(rise, seconds, high=8)
        align = rise + 1 + LATENCY
        await bench.run_to(align + 5)
        frame = ((seconds % 1024) * 4 + offset) % 16
        out = bench.at(align)
        assert out.error_valid and out.locked
        assert out.frame == frame and out.now == frame * FRAME, \
            f"S {seconds:#x} offset {offset}: frame {out.frame}, expected {frame}"


# =============================================================================
# Time counters
# =============================================================================


@cocotb.test()
async def test_symbol_ticks(dut):
    """Every sym_tick of a frame and a half falls on the symbol table."""
    bench, align = await locked_bench(dut, seconds=5, offset=1)
    frame = (5 * 4 + 1) % 16
    span = FRAME + FRAME // 2
    await bench.run_to(align + span)

    starts = [0] + [CFG.sym0_cycles + (k - 1) * CFG.sym_cycles for k in range(1, SYMBOLS)]
    expected = {}
    for slot_index in range(span // SLOT + 1):
        for symbol, start in enumerate(starts):
            cycle = align + slot_index * SLOT + start
            if cycle < align + span:
                expected[cycle] = (frame + slot_index // 20, (slot_index // 2) % 10,
                                   slot_index % 2, symbol)
    ticks = bench.cycles_where("sym_tick", align, align + span)
    assert ticks == sorted(expected), "sym_tick cycles differ from the symbol table"
    for cycle in ticks:
        out = bench.at(cycle)
        assert (out.frame % 16, out.subframe, out.slot, out.symbol) == \
            (expected[cycle][0] % 16, *expected[cycle][1:])
    assert len(ticks) == 14 * 20 + 14 * 10
    assert not bench.cycles_where("sym_tick", 0, align)


@cocotb.test()
async def test_sfn_wrap(dut):
    """now wraps from P - 1 to 0 and the frame from 15 to 0, and the phase
    compare folds across the wrap."""
    bench, align = await locked_bench(dut, seconds=3, offset=3)
    assert bench.at(align).frame == 15 and bench.at(align).now == 15 * FRAME

    # An alignment in the last cycle of the period that names frame 0 is
    # one cycle early: error -1, no step
    bench.set(frame_offset=0)
    early = align + FRAME - 1
    bench.plan_pps(early - 1 - LATENCY, 4)
    wrap = align + FRAME
    await bench.run_to(wrap + 2)
    assert bench.at(early).now == PERIOD - 1 and bench.at(early).frame == 15
    assert bench.at(early).error_valid and bench.at(early).error == -1
    assert not bench.at(early).time_jump
    assert bench.at(wrap).now == 0 and bench.at(wrap).frame == 0 and bench.at(wrap).sym_tick
    assert (bench.at(wrap).subframe, bench.at(wrap).slot, bench.at(wrap).symbol) == (0, 0, 0)

    # One cycle late on the other side of the wrap: error +1
    late = wrap + SECOND + 1
    bench.plan_pps(late - 1 - LATENCY, 5)
    await bench.run_to(late + 2)
    assert bench.at(late).error == 1 and not bench.at(late).time_jump
    assert bench.at(late).now == (SECOND + 1) % PERIOD

    # A whole period later the frame numbers repeat
    await bench.run_to(wrap + PERIOD + 2)
    assert bench.at(wrap + PERIOD).now == 0 and bench.at(wrap + PERIOD - 1).now == PERIOD - 1
    wraps = [c for c in range(align + 1, bench.cycle) if bench.at(c).now < bench.at(c - 1).now]
    assert wraps == [wrap, wrap + PERIOD], f"wraps at {wraps}"
    assert not bench.cycles_where("flush")


@cocotb.test()
async def test_fold_limits(dut):
    """d = -P/2 and d = P/2 - 1 are the ends of the folded range."""
    bench, align = await locked_bench(dut, seconds=0)
    assert bench.at(align).now == 0

    # At a frame start (now 3F) a PPS naming frame 11: d = -P/2, a jump
    first = align + 3 * FRAME
    bench.set(frame_offset=11)
    bench.plan_pps(first - 1 - LATENCY, 0)
    await bench.run_to(first + 2)
    out = bench.at(first)
    assert out.time_jump and out.error == -PERIOD // 2 and out.now == 11 * FRAME

    # In the last cycle of a frame (now 13F - 1) a PPS naming frame 5:
    # d = P/2 - 1, a jump
    second = first + 2 * FRAME - 1
    bench.set(frame_offset=5)
    bench.plan_pps(second - 1 - LATENCY, 0)
    await bench.run_to(second + 2)
    out = bench.at(second)
    assert out.time_jump and out.error == PERIOD // 2 - 1 and out.now == 5 * FRAME

    # With PPS_TOLERANCE P/2, d = -P/2 is absorbed
    third = second + FRAME
    bench.set(frame_offset=14, pps_tolerance=PERIOD // 2)
    bench.plan_pps(third - 1 - LATENCY, 0)
    await bench.run_to(third + 2)
    out = bench.at(third)
    assert not out.time_jump and out.error == -PERIOD // 2 and out.now == 6 * FRAME

    # The same ends reached from the other side: now 8F against frame 0 is
    # +P/2 and folds to -P/2, now F - 1 against frame 9 is -P/2 - 1 and
    # folds to P/2 - 1
    fourth = third + 2 * FRAME
    bench.set(frame_offset=0, pps_tolerance=1)
    bench.plan_pps(fourth - 1 - LATENCY, 0)
    await bench.run_to(fourth + 2)
    out = bench.at(fourth)
    assert out.time_jump and out.error == -PERIOD // 2 and out.now == 0

    fifth = fourth + FRAME - 1
    bench.set(frame_offset=9)
    bench.plan_pps(fifth - 1 - LATENCY, 0)
    await bench.run_to(fifth + 2)
    out = bench.at(fifth)
    assert out.time_jump and out.error == PERIOD // 2 - 1 and out.now == 9 * FRAME
    assert bench.cycles_where("flush") == [first, second, fourth, fifth]


# =============================================================================
# Phase error
# =============================================================================


async def run_seconds(bench, align, count, jitter, first_seconds, period=SECOND):
    """PPS at nominal + jitter[k] for the k-th second after the alignment at
    `align`; returns the alignment cycles."""
    aligns = []
    rise0 = align - 1 - LATENCY - bench.inputs.pps_delay
    for k in range(1, count + 1):
        rise = rise0 + k * period + jitter[k - 1]
        bench.plan_pps(rise, first_seconds + k)
        aligns.append(rise + 1 + LATENCY + bench.inputs.pps_delay)
    await bench.run_to(aligns[-1] + 10)
    return aligns


@cocotb.test()
async def test_zero_drift(dut):
    """PPS exactly every second: no step, error 0, the frame on the second."""
    bench, align = await locked_bench(dut, seconds=9)
    aligns = await run_seconds(bench, align, 6, [0] * 6, 9)
    assert bench.cycles_where("error_valid", align + 1) == aligns
    for k, cycle in enumerate(aligns, start=1):
        out = bench.at(cycle)
        frame = ((9 + k) * 4) % 16
        assert out.error == 0 and out.now == frame * FRAME and out.sym_tick
    for field in ("time_jump", "flush", "holdover", "missing_pps"):
        assert not bench.cycles_where(field), f"{field} raised"
    assert all(bench.at(c).locked for c in range(align, bench.cycle))


@cocotb.test()
async def test_pps_jitter(dut):
    """PPS jittered by one cycle: PPS_ERROR -1, 0 or +1, never a step."""
    rng = rng_for("jitter")
    seconds = 16
    jitter = [1, -1, 0] + [int(j) for j in rng.integers(-1, 2, size=seconds - 3)]
    bench, align = await locked_bench(dut, seconds=40)
    aligns = await run_seconds(bench, align, seconds, jitter, 40)
    assert bench.cycles_where("error_valid", align + 1) == aligns
    errors = [bench.at(c).error for c in aligns]
    assert errors == jitter, f"errors {errors}, jitter {jitter}"
    assert set(errors) == {-1, 0, 1}
    for field in ("time_jump", "flush", "holdover", "missing_pps"):
        assert not bench.cycles_where(field), f"{field} raised"

    # Symbol ticks stay on the grid of the first alignment
    starts = [0] + [CFG.sym0_cycles + (k - 1) * CFG.sym_cycles for k in range(1, SYMBOLS)]
    grid = [align + n * SLOT + start for n in range((bench.cycle - align) // SLOT + 1)
            for start in starts]
    ticks = bench.cycles_where("sym_tick", align)
    assert ticks == [c for c in grid if c < bench.cycle]


@cocotb.test()
async def test_time_step(dut):
    """A 5-cycle step is one time jump with a flush pulse and a reload."""
    bench, align = await locked_bench(dut, seconds=2)
    aligns = await run_seconds(bench, align, 4, [0, 5, 5, 0], 2)
    outs = [bench.at(c) for c in aligns]
    assert [o.error for o in outs] == [0, 5, 0, -5]
    assert [o.time_jump for o in outs] == [0, 1, 0, 1]
    assert bench.cycles_where("time_jump") == [aligns[1], aligns[3]]
    assert bench.cycles_where("flush") == [aligns[1], aligns[3]]
    for k in (1, 3):
        frame = ((2 + k + 1) * 4) % 16
        assert outs[k].now == frame * FRAME and outs[k].sym_tick and outs[k].locked
        # The cycle before shows the running time, not the loaded one
        before = bench.at(aligns[k] - 1)
        assert before.now == (frame * FRAME + outs[k].error - 1) % PERIOD


@cocotb.test()
async def test_tolerance_limits(dut):
    """|d| equal to PPS_TOLERANCE is absorbed, one more is a jump."""
    bench, align = await locked_bench(dut, seconds=0)
    bench.set(pps_tolerance=40)
    aligns = await run_seconds(bench, align, 5, [40, -41, 0, 0, 41], 0)
    outs = [bench.at(c) for c in aligns]
    assert [o.error for o in outs] == [40, -41, 41, 0, 41]
    assert [o.time_jump for o in outs] == [0, 1, 1, 0, 1]
    # Gaps of one second plus 41 are ties that the alignment wins
    assert not bench.cycles_where("holdover") and not bench.cycles_where("missing_pps")


# =============================================================================
# Holdover
# =============================================================================


@cocotb.test()
async def test_holdover(dut):
    """Holdover starts one second + tolerance + 1 after the last alignment,
    raises MISSING_PPS once, and the next alignment ends it."""
    bench, align = await locked_bench(dut, seconds=1)
    aligns = await run_seconds(bench, align, 1, [1], 1)
    last = aligns[0]
    enter = last + SECOND + 1 + 1
    await bench.run_to(last + 3 * SECOND + 100)
    assert bench.cycles_where("missing_pps") == [enter]
    assert bench.cycles_where("holdover") == list(range(enter, bench.cycle))
    assert all(bench.at(c).locked for c in range(align, bench.cycle))

    # PPS back on the running grid: compared as usual, holdover cleared
    rise = align - 1 - LATENCY + 5 * SECOND
    bench.plan_pps(rise, 6)
    back = rise + 1 + LATENCY
    await bench.run_to(back + 10)
    assert bench.at(back - 1).holdover and not bench.at(back).holdover
    assert bench.at(back).error_valid and bench.at(back).error == 0
    assert not bench.cycles_where("time_jump")

    # An alignment in the very cycle holdover would start wins
    rise = back - 1 - LATENCY + SECOND + 2
    bench.plan_pps(rise, 7)
    tie = rise + 1 + LATENCY
    assert tie == back + SECOND + 1 + 1
    await bench.run_to(tie + 10)
    assert bench.cycles_where("holdover", back) == []
    assert bench.cycles_where("missing_pps") == [enter]
    assert bench.at(tie).time_jump and bench.at(tie).error == 2

    # A wider tolerance moves the entry out
    bench.set(pps_tolerance=9)
    await bench.run_to(tie + SECOND + 12)
    assert bench.cycles_where("missing_pps") == [enter, tie + SECOND + 10]


# =============================================================================
# Resynchronization and reset
# =============================================================================


@cocotb.test()
async def test_resync(dut):
    """RESYNC drops the lock and flushes in its own cycle, the next alignment
    locks again with error 0."""
    bench, align = await locked_bench(dut, seconds=3)

    # On a symbol start, so that the tick is seen masked
    point = align + 2 * SLOT
    bench.resync_at(point)
    await bench.run_to(point + 50)
    out = bench.at(point)
    assert bench.at(point - 1).locked and bench.at(point - 1).time_valid
    assert not out.locked and not out.time_valid and not out.sym_tick and out.flush
    assert (out.now - bench.at(align).now) % SLOT == 0
    assert not bench.cycles_where("locked", point)
    assert bench.cycles_where("flush") == [point]

    # Next PPS 7 cycles off the old grid locks without a jump
    rise = align - 1 - LATENCY + SECOND + 7
    bench.plan_pps(rise, 4)
    relock = rise + 1 + LATENCY
    await bench.run_to(relock + 5)
    out = bench.at(relock)
    assert out.locked and out.error_valid and out.error == 0 and not out.time_jump
    assert bench.cycles_where("locked", point) == list(range(relock, bench.cycle))

    # RESYNC in the cycle before an alignment: that alignment locks again
    rise = relock - 1 - LATENCY + SECOND + 3
    bench.plan_pps(rise, 5)
    second = rise + 1 + LATENCY
    bench.resync_at(second - 1)
    await bench.run_to(second + 5)
    assert not bench.at(second - 1).locked and bench.at(second).locked
    assert bench.at(second).error == 0 and not bench.at(second).time_jump

    # RESYNC in the alignment cycle itself wins: no event, no lock
    rise = second - 1 - LATENCY + SECOND + 4
    bench.plan_pps(rise, 6)
    third = rise + 1 + LATENCY
    bench.resync_at(third)
    await bench.run_to(third + 50)
    out = bench.at(third)
    assert not out.locked and not out.error_valid and not out.time_jump and out.flush
    assert not bench.cycles_where("locked", third)

    # RESYNC during holdover clears it
    rise = third - 1 - LATENCY + SECOND
    bench.plan_pps(rise, 7)
    fourth = rise + 1 + LATENCY
    point = fourth + SECOND + 20
    bench.resync_at(point)
    await bench.run_to(point + 20)
    assert bench.cycles_where("holdover", fourth) == list(range(fourth + SECOND + 2, point))
    assert bench.cycles_where("missing_pps", fourth) == [fourth + SECOND + 2]
    assert not bench.at(point).locked and bench.at(point).flush


@cocotb.test()
async def test_pps_high_at_reset(dut):
    """A PPS high when reset ends, or first sampled high after it, is no
    edge; the next rise after a low sample is."""
    bench = await new_bench(dut)
    bench.set(pps=1, tai_seconds=3)
    await bench.reset()
    await bench.run(200)
    assert not bench.cycles_where("locked") and not bench.cycles_where("error_valid")

    # Low, then high: an edge
    rise = bench.cycle + 5
    bench.pps_plan[rise - 1] = 0
    bench.plan_pps(rise, 9)
    await bench.run_to(rise + 1 + LATENCY + 3)
    assert bench.cycles_where("locked")[0] == rise + 1 + LATENCY
    assert bench.at(rise + 1 + LATENCY).frame == (9 * 4) % 16

    # Low in reset, high in the first cycle after it: no edge
    bench.quiet()
    await bench.reset()
    start = bench.cycle
    bench.pps_plan[start] = 1
    await bench.run(200)
    assert not bench.cycles_where("locked", start)

    # Low in the first cycle after reset, high in the second: an edge
    bench.quiet()
    await bench.reset()
    start = bench.cycle
    bench.plan_pps(start + 1, 2)
    await bench.run_to(start + 2 + LATENCY + 3)
    assert bench.cycles_where("locked", start)[0] == start + 2 + LATENCY
    assert bench.at(start + 2 + LATENCY).frame == 8


@cocotb.test()
async def test_reset_midway(dut):
    """A reset in the countdown or in holdover returns every state."""
    bench, align = await locked_bench(dut, seconds=1, delay=500)
    rise = align - 1 - LATENCY - 500 + SECOND
    bench.plan_pps(rise, 2)
    await bench.run_to(rise + 200)
    await bench.reset(3)
    released = bench.cycle
    await bench.run(SECOND // 2)
    assert not bench.cycles_where("locked", released - 2)
    assert bench.at(released).now == 0 and bench.at(released + 100).now == 100
    assert not bench.cycles_where("error_valid", released - 2)

    bench.plan_pps(bench.cycle + 3, 5)
    relock = bench.cycle + 3 + 1 + LATENCY + 500
    await bench.run_to(relock + SECOND + 10)
    assert bench.cycles_where("locked", released)[0] == relock
    assert bench.at(relock + SECOND + 2).holdover
    await bench.reset(2)
    await bench.run(5)
    assert not bench.at(bench.cycle - 1).holdover and not bench.at(bench.cycle - 1).locked


@cocotb.test()
async def test_edge_restarts_countdown(dut):
    """A second edge during PPS_DELAY restarts it; only the later edge
    aligns, with its own seconds value."""
    bench = await new_bench(dut)
    bench.set(pps_delay=300)
    await bench.reset()
    first = bench.cycle + 10
    bench.plan_pps(first, 1, high=20)
    second = first + 100
    bench.plan_pps(second, 6, high=20, tai_lead=30)
    await bench.run_to(second + 1 + LATENCY + 300 + 10)
    assert bench.cycles_where("error_valid") == [second + 1 + LATENCY + 300]
    assert bench.at(second + 1 + LATENCY + 300).frame == (6 * 4) % 16

    # An edge detected in the alignment cycle leaves that alignment alone
    bench.set(pps_delay=10)
    rise = bench.cycle + 10
    bench.plan_pps(rise, 7, high=3)
    align = rise + 1 + LATENCY + 10
    later = align - 2  # detected in cycle align
    bench.plan_pps(later, 8, high=3, tai_lead=8)
    await bench.run_to(later + 1 + LATENCY + 10 + 5)
    events = bench.cycles_where("error_valid", rise)
    assert events == [align, later + 1 + LATENCY + 10], events

    # An edge detected in the cycle before the alignment cycle replaces it
    rise = bench.cycle + 10
    bench.plan_pps(rise, 9, high=3)
    align = rise + 1 + LATENCY + 10
    later = align - 3  # detected in cycle align - 1
    bench.plan_pps(later, 10, high=3, tai_lead=8)
    await bench.run_to(later + 1 + LATENCY + 10 + 5)
    events = bench.cycles_where("error_valid", rise)
    assert events == [later + 1 + LATENCY + 10], events


# =============================================================================
# Random soak
# =============================================================================


@cocotb.test()
async def test_random_soak(dut):
    """Random PPS phase, gaps, delays, offsets and RESYNC against the model."""
    rng = rng_for("soak")
    bench = await new_bench(dut)
    await bench.reset()
    rise = bench.cycle + 30
    seconds = int(rng.integers(0, 1 << 32))
    for _ in range(12):
        delay = int(rng.choice([0, 1, 5, 300]))
        bench.set(pps_delay=delay, pps_tolerance=int(rng.choice([0, 1, 2, 7])))
        if rng.random() < 0.3:
            bench.set(frame_offset=int(rng.integers(0, 1024)))
        if rng.random() < 0.8:
            bench.plan_pps(rise, seconds & 0xFFFF_FFFF)
        if rng.random() < 0.25:
            bench.resync_at(rise + int(rng.integers(-20, SECOND // 2)))
        if rng.random() < 0.1:
            point = rise + int(rng.integers(0, SECOND // 2))
            await bench.run_to(point - 1)
            await bench.reset(int(rng.integers(1, 4)))
        step = SECOND + int(rng.choice([0, 0, 0, -1, 1, 2, -3, 9, 600]))
        await bench.run_to(rise + min(step, SECOND) - 400)
        rise += step
        seconds += 1
    await bench.run_to(rise + 400)
    assert len(bench.model.alignments) >= 6
    assert bench.cycles_where("error_valid")


# =============================================================================
# Default configuration
# =============================================================================


@cocotb.test()
async def test_default_config(dut):
    """The carrier's figures: the load value N x 3,686,400 over the whole
    frame range, the symbol ticks of a slot and a folded phase error near
    P/2 with P = 3,774,873,600."""
    frame_cycles = 3_686_400
    period = 3_774_873_600
    bench = await new_bench(dut, with_default=True)
    default = bench.default
    await bench.reset()

    # S = 0, so the offset names the frame
    for offset in (0, 1, 511, 512, 1023, 700):
        rise = bench.cycle + 20
        bench.set(frame_offset=offset)
        bench.resync_at(rise)
        bench.plan_pps(rise, 0, high=8)
        align = rise + 1 + LATENCY
        await bench.run_to(align + 2)
        out = bench.at(align, default)
        assert out.locked and out.error == 0 and out.frame == offset
        assert out.now == offset * frame_cycles

    # S x 100 is taken mod 1024, and the new frame is a jump
    rise = bench.cycle + 20
    bench.plan_pps(rise, 1023, high=8)
    bench.set(frame_offset=300)
    align = rise + 1 + LATENCY
    await bench.run_to(align + 2)
    frame = (1023 * 100 + 300) % 1024
    out = bench.at(align, default)
    assert out.time_jump and out.frame == frame and out.now == frame * frame_cycles

    # Phase errors near half the period: 511 frames ahead and 512 frames
    # behind, plus the cycles since the last load
    for shift, expected in ((-511, 511 * frame_cycles), (512, -period // 2)):
        rise = bench.cycle + 20
        gap = rise + 1 + LATENCY - align
        frame = (frame + shift) % 1024
        bench.set(frame_offset=(frame - 1023 * 100) % 1024)
        bench.plan_pps(rise, 1023, high=8)
        align = rise + 1 + LATENCY
        await bench.run_to(align + 2)
        out = bench.at(align, default)
        assert out.time_jump and out.error == expected + gap, (out.error, expected + gap)
        assert out.now == frame * frame_cycles

    # Symbol ticks of one slot and the start of the next
    starts = [0, 13_344] + [13_344 + k * 13_152 for k in range(1, 13)] + [184_320]
    await bench.run_to(align + 184_320 + 2)
    ticks = bench.cycles_where("sym_tick", align, view=default)
    assert ticks == [align + start for start in starts], ticks
    assert bench.at(align + 184_320, default).slot == 1
    assert bench.at(align + 184_320 - 1, default).symbol == 13

