# =============================================================================
# txw_env.py : scheduler environment on a single cycle loop
# =============================================================================

import inspect
import pickle

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, Timer

from model import txw_model
from model.txw_model import (RegisterWrite, ResetSpan, TxwConfig, TxwRegisters,
                             TxwRequest, TxwScoreboard, TxwTimeModel, detect_pps_edges)

from .signals import Driver, read_bit
from .txw_agents import (PpsDriver, ReleaseSink, RequestSource, TimeMonitor, TxwApb,
                         class_of)

PERIOD_PS = 2712
RESET_EDGE_PS = 200

RESET_LOW_OUTPUTS = ("s_axis_req_tready", "m_axis_rel_tvalid", "sym_tick", "time_valid",
                     "irq")


class TxwEnv:
    """Testbench of fhc_txw_top.

    Cycle n is the clock cycle that starts at rising edge n. Every agent
    drives its inputs after the falling edge of cycle n and samples in the
    read-only phase before edge n + 1, so a handshake, an output value or a
    completed APB access is stamped with the cycle in which it is seen, and
    an input driven in cycle n is sampled by edge n + 1. Test coroutines
    resume in the sample phase; whatever they queue is driven from the next
    cycle.

    Agents: source (requests), sink (release stream), apb, pps and monitor
    (time outputs, irq and handshake arrays). The writes, resets and PPS
    changes are logged for the model: registers(), time_model() and
    scoreboard() build it from the log, and finish() runs every check."""

    def __init__(self, dut, cfg=TxwConfig.DEFAULT, seed=1, max_cycles=50_000,
                 backpressure=0.0):
        self.dut = dut
        self.cfg = cfg
        self.seed = seed
        self.max_cycles = max_cycles
        self.cycle = -1
        self.in_reset = True
        self.resets = []
        self.writes = []
        self.violations = []
        self.payload = (seed & 0xFFFF) << 64
        self.rst_n = Driver(dut.rst_n, 0)
        self.monitor = TimeMonitor(self, dut, max_cycles + 64)
        self.source = RequestSource(self, dut)
        self.sink = ReleaseSink(self, dut, backpressure, seed)
        self.apb = TxwApb(self, dut)
        self.pps = PpsDriver(self, dut)
        self._waiters = []
        self._reset_request = None
        self._reset_start = 0
        self._reset_left = 0
        self._reset_done = None
        self._check_ready_at = None
        self._outputs = {name: getattr(dut, name) for name in RESET_LOW_OUTPUTS}

        # Hand the request stream's TREADY to the scoreboard, for tests
        # that fill a queue while other requests follow
        self.intake_stalls = False

    # =========================================================================
    # Start, reset and time
    # =========================================================================

    async def start(self, reset_cycles=4):
        """Starts the clock and the loop with rst_n low, and returns in the
        last cycle of the first reset."""
        # Pull rst_n down with a real falling edge before the first clock
        # edge. From a random start a reset that is merely low from time
        # zero fires no asynchronous reset event in simulation.
        self.dut.rst_n.value = 1
        await Timer(RESET_EDGE_PS, unit="ps")
        self.dut.rst_n.value = 0
        self.rst_n.current = 0
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_PS, unit="ps").start(start_high=False))
        done = Event()
        self._reset_left = reset_cycles
        self._reset_done = done
        self._reset_start = 0
        cocotb.start_soon(self._loop())
        await done.wait()

    async def reset(self, cycles=4):
        """Pulls rst_n low from the next cycle for the given number of
        cycles. The sources, sink and APB master are reset with the block,
        as the reset is the streams' ARESETn. Returns in the release cycle,
        so an access queued then starts in the first cycle after it."""
        done = Event()
        self._reset_request = (cycles, done)
        await done.wait()

    async def cycles(self, count):
        await self.until(self.cycle + 1 + count)

    async def until(self, cycle):
        """Returns in the sample phase of cycle - 1, so that what is queued
        next is driven in the given cycle."""
        if cycle - 1 < self.cycle:
            raise ValueError(f"cycle {cycle} already begun (now {self.cycle})")
        if cycle - 1 == self.cycle:
            return
        await self.wait_for(lambda: self.cycle >= cycle - 1, cycle + 1, None)

    async def after(self, cycle):
        """until(cycle) when that cycle is still ahead, else nothing."""
        if cycle - 1 > self.cycle:
            await self.until(cycle)

    async def wait_for(self, condition, limit, what="condition"):
        """Waits until condition() holds, checked once a cycle. Fails after
        limit cycles unless what is None."""
        event = Event()
        entry = [condition, self.cycle + limit, event, False]
        self._waiters.append(entry)
        await event.wait()
        if entry[3] and what is not None:
            raise AssertionError(f"cycle {self.cycle}: no {what} within {limit} cycles")

    def violation(self, text):
        self.violations.append(text)

    async def _loop(self):
        releasing = False
        while True:
            # Cycles count from the test's first falling edge, because the
            # tests of one module share one simulation.
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if cycle > self.max_cycles:
                raise AssertionError(f"watchdog: test still running after {self.max_cycles} "
                                     "cycles")

            # Reset sequencing
            if self._reset_request is not None:
                self._reset_left, self._reset_done = self._reset_request
                self._reset_request = None
                self._begin_reset(cycle)
            elif self.in_reset and not releasing:
                self._reset_left -= 1
                if self._reset_left <= 0:
                    self.rst_n.set(1)
                    releasing = True

            self.pps.drive(cycle)
            self.source.drive(cycle)
            self.sink.drive(cycle)
            self.apb.drive(cycle)

            await ReadOnly()
            self.monitor.sample(cycle)
            if self.in_reset and not releasing:
                self._check_reset_outputs(cycle)
            if self._check_ready_at == cycle:
                if read_bit(self.dut.s_axis_req_tready) != 1:
                    self.violation(f"cycle {cycle}: s_axis_req_tready not high in the first "
                                   "cycle after reset")
                self._check_ready_at = None
            self.source.sample(cycle)
            self.sink.sample(cycle)
            self.apb.sample(cycle)

            if releasing:
                releasing = False
                self.in_reset = False
                self.resets.append(ResetSpan(self._reset_start, cycle))
                self._check_ready_at = cycle + 1
                self._reset_done.set()
                self._reset_done = None
            for entry in list(self._waiters):
                condition, deadline, event, _ = entry
                if condition():
                    self._waiters.remove(entry)
                    event.set()
                elif self.cycle >= deadline:
                    entry[3] = True
                    self._waiters.remove(entry)
                    event.set()

    def _begin_reset(self, cycle):
        self.in_reset = True
        self._reset_start = cycle
        self.rst_n.set(0)
        self.sink.reset()
        self.source.reset()
        self.apb.reset()

    def _check_reset_outputs(self, cycle):
        for name, handle in self._outputs.items():
            if read_bit(handle) != 0:
                self.violation(f"cycle {cycle}: {name} not low during reset")

    # =========================================================================
    # Registers
    # =========================================================================

    def log_write(self, result, data, strb):
        self.writes.append(RegisterWrite(result.effect, result.offset, data, strb))

    async def write(self, offset, data, strb=0xF):
        return await self.apb.write(offset, data, strb)

    async def write_at(self, effect, offset, data, strb=0xF):
        """A write whose effect cycle is the given cycle."""
        result = await self.apb.write(offset, data, strb, at=effect - 2)
        if result.effect != effect:
            raise AssertionError(f"write of {offset:#05x} took effect in cycle "
                                 f"{result.effect}, wanted {effect}")
        return result

    async def read(self, offset):
        return await self.apb.read(offset)

    async def read_data(self, offset):
        return (await self.apb.read(offset)).data

    async def set_class(self, window_class, open_advance=None, close_advance=None,
                        enable=None, late_send=None):
        """Writes the class registers that are given. Requests of the class
        are held back so that none is in the intake from INTAKE_GUARD
        cycles before the first write to INTAKE_GUARD cycles after the
        last, and other classes keep flowing."""
        source = self.source
        source.hold_until[window_class] = txw_model.NEVER
        await self.wait_for(lambda: source.current is None
                            or class_of(source.current.tdata) != window_class,
                            20_000, f"class {window_class} request to leave the bus")
        await self.wait_for(lambda: self.cycle - source.last_transfer[window_class]
                            >= txw_model.INTAKE_GUARD, 20_000, "quiet intake")
        effect = self.cycle
        if open_advance is not None:
            await self.write(txw_model.class_reg(window_class, txw_model.OPEN_ADVANCE),
                             open_advance)
        if close_advance is not None:
            await self.write(txw_model.class_reg(window_class, txw_model.CLOSE_ADVANCE),
                             close_advance)
        if enable is not None or late_send is not None:
            value = (self.cfg.class_enable_reset & 1) if enable is None else int(enable)
            value |= (int(bool(late_send)) << 1) if late_send is not None else 0
            await self.write(txw_model.class_reg(window_class, txw_model.CLASS_CFG), value)
        if self.writes:
            effect = max(effect, self.writes[-1].cycle)
        source.hold_until[window_class] = effect + txw_model.INTAKE_GUARD

    async def set_enable(self, enable):
        return await self.write(txw_model.CTRL, int(bool(enable)), strb=0x1)

    async def read_counters(self):
        values = {}
        for name, offset in txw_model.GLOBAL_COUNTERS.items():
            values[name] = await self.read_data(offset)
        for n in range(self.cfg.num_classes):
            for name, offset in zip(txw_model.COUNTER_NAMES, txw_model.COUNTER_OFFSETS):
                values[f"{name}{n}"] = await self.read_data(txw_model.class_reg(n, offset))
        return values

    # =========================================================================
    # Requests and lock
    # =========================================================================

    def make_request(self, frame, subframe, slot, symbol, window_class, reserved=0):
        """tdata of a request with a payload unique in the test."""
        self.payload += 1
        return TxwRequest(self.payload, frame, subframe, slot, symbol, window_class,
                          reserved).pack()

    def request_at(self, target, window_class):
        """tdata of a request whose target is the symbol start at target."""
        self.payload += 1
        return txw_model.request_for_time(self.cfg, target, window_class, self.payload).pack()

    async def lock(self, seconds, edge=None, frame_offset=None, pps_delay=None):
        """Sets FRAME_OFFSET and PPS_DELAY when given, pulses PPS at edge
        (some cycles ahead by default) and returns the alignment cycle, in
        whose sample phase it returns."""
        if frame_offset is not None:
            await self.write(txw_model.FRAME_OFFSET, frame_offset)
        if pps_delay is not None:
            await self.write(txw_model.PPS_DELAY, pps_delay)
        if edge is None:
            edge = self.cycle + 16
        self.pps.pulse(edge, seconds)
        delay = self.registers().value("pps_delay", edge)
        alignment = edge + self.cfg.pps_latency + delay
        await self.until(alignment + 1)
        return alignment

    # =========================================================================
    # Model
    # =========================================================================

    def registers(self):
        resets = list(self.resets)
        if self.in_reset:
            resets.append(ResetSpan(self._reset_start, txw_model.NEVER - 1))
        return TxwRegisters(self.cfg, self.writes, resets)

    def edges(self):
        return detect_pps_edges(self.cfg, self.pps.pps_log, self.pps.tai_log, self.resets)

    def time_model(self, end=None):
        end = self.cycle if end is None else end
        return TxwTimeModel(self.cfg, self.registers(), self.edges(), end)

    def scoreboard(self, end=None):
        end = self.cycle if end is None else end
        time = self.time_model(end)
        req_ready = self.monitor.req_ready[:end + 1] if self.intake_stalls else None
        return TxwScoreboard(self.cfg, time, time.registers, self.source.transfers,
                             self.sink.beats, self.monitor.rel_valid[:end + 1],
                             self.monitor.rel_ready[:end + 1], end, req_ready)

    def check_time(self, end=None):
        """Time outputs of every cycle since the first reset against the model."""
        end = self.cycle if end is None else end
        return self.time_model(end).check_outputs(self.monitor.arrays, 0, end)

    async def quiet(self, cycles=32, limit=20_000):
        """Waits for the source to empty and the release stream to stay
        quiet for a number of cycles."""
        await self.wait_for(lambda: self.source.empty, limit, "end of request traffic")
        await self.wait_for(lambda: not self.sink.waiting and self.apb.idle
                            and self.cycle - self.sink.last_activity >= cycles
                            and self.cycle - max(self.source.last_transfer) >= cycles,
                            limit, "quiet release stream")

    async def finish(self, counters=True, log=None):
        """Reads the counters, then checks the time outputs, every request
        and the counters against the model. Raises with every error found
        and returns the scoreboard."""
        end = self.cycle
        read = await self.read_counters() if counters else None
        board = self.scoreboard(end)
        errors = list(self.violations)
        errors += self.check_time(end)
        errors += board.run()
        errors += [f"testbench: {note}" for note in board.notes]
        if counters:
            errors += board.check_counters(read)
        if log is not None:
            log.info(f"requests: {board.summary()}")
            if counters:
                log.info(f"counters: {read}")
        if errors:
            self.dump(f"txw_{inspect.stack()[1].function}.pkl", end)
            shown = "\n  ".join(errors[:40])
            raise AssertionError(f"{len(errors)} errors:\n  {shown}")
        return board

    def dump(self, path, end=None):
        """Writes the log to a pickle in the working folder, from which
        load_dump() rebuilds the model for a failure analysis."""
        end = self.cycle if end is None else end
        arrays = {name: column[:end + 1].copy() for name, column in self.monitor.arrays.items()}
        arrays["rel_valid"] = self.monitor.rel_valid[:end + 1].copy()
        arrays["rel_ready"] = self.monitor.rel_ready[:end + 1].copy()
        arrays["req_ready"] = self.monitor.req_ready[:end + 1].copy()
        state = {"cfg": self.cfg, "end": end, "writes": self.writes, "resets": self.resets,
                 "pps_log": self.pps.pps_log, "tai_log": self.pps.tai_log,
                 "transfers": self.source.transfers, "beats": self.sink.beats,
                 "arrays": arrays}
        with open(path, "wb") as handle:
            pickle.dump(state, handle)

    def assert_clean(self):
        if self.violations:
            shown = "\n  ".join(self.violations[:20])
            raise AssertionError(f"{len(self.violations)} protocol violations:\n  {shown}")


def load_dump(path):
    """Scoreboard and arrays rebuilt from a TxwEnv.dump() file."""
    with open(path, "rb") as handle:
        state = pickle.load(handle)
    cfg = state["cfg"]
    registers = TxwRegisters(cfg, state["writes"], state["resets"])
    edges = detect_pps_edges(cfg, state["pps_log"], state["tai_log"], state["resets"])
    time = TxwTimeModel(cfg, registers, edges, state["end"])
    arrays = state["arrays"]
    board = TxwScoreboard(cfg, time, registers, state["transfers"], state["beats"],
                          arrays["rel_valid"], arrays["rel_ready"], state["end"])
    return board, arrays
