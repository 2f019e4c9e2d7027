# =============================================================================
# env.py : top-level environment on a single cycle loop
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from . import apb
from .axis import DescSource, EgressSink, IqSource
from .monitors import CheckMonitor
from .signals import Driver, read_bit

PERIOD_PS = 2500
RESET_CYCLES = 1


class FhcEnv:
    """Every agent drives after the falling edge and samples in the read-only
    phase before the rising edge, so a transfer is recorded with the number of
    the rising edge that takes it."""

    def __init__(self, dut, backpressure=0.0, seed=1, max_cycles=100_000):
        self.dut = dut
        self.max_cycles = max_cycles
        self.cycle = 0
        self.epoch = 0
        self.in_reset = False
        self.resets = []
        self.config_log = []
        self.violations = []
        # Reset is held from time zero, and the clock starts low, so the first
        # rising edge already finds rst_n low and clears the random start state
        self.rst_n = Driver(dut.rst_n, 0)
        self.iq = IqSource(self, dut)
        self.desc = DescSource(self, dut)
        self.egress = EgressSink(self, dut, backpressure, seed)
        self.apb = apb.ApbMaster(self, dut)
        self.checks = CheckMonitor(self, dut)
        self._agents = (self.iq, self.desc, self.egress, self.apb)
        self._waiters = []
        self._reset_request = None
        self.reset_log = []
        self._reset_edges = 0
        self._reset_start_ps = get_sim_time("ps")

    # =========================================================================
    # Start, reset and time
    # =========================================================================

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_PS, unit="ps").start(start_high=False))
        cocotb.start_soon(self._count_reset_edges())
        cocotb.start_soon(self._loop())
        await self.reset()

    async def reset(self, cycles=RESET_CYCLES, resume=False):
        """Asserts rst_n after a falling edge, away from the active edge, and
        releases it at the first falling edge after the given number of rising
        edges with rst_n low. With resume the sources keep their queues and
        restart from the next queued beat, as a master that was not reset
        would; otherwise they are emptied."""
        done = Event()
        self._reset_request = (cycles, resume, done)
        await done.wait()

    async def _count_reset_edges(self):
        while True:
            await RisingEdge(self.dut.clk)
            if read_bit(self.dut.rst_n) == 0:
                self._reset_edges += 1

    def _begin_reset(self, resume):
        # The first reset runs from construction, where rst_n went low, so a
        # rising edge before the first falling edge counts toward it.
        if self.resets:
            self._reset_edges = 0
            self._reset_start_ps = get_sim_time("ps")
        self.in_reset = True
        self.rst_n.set(0)
        self.egress.reset()
        self.resets.append(self.cycle)
        self.epoch = len(self.resets) - 1
        for source in (self.iq, self.desc):
            source.abandon() if resume else source.flush()
        self.apb.reset()

    def _release_reset(self, cycles):
        self.rst_n.set(1)
        duration = int(get_sim_time("ps") - self._reset_start_ps)
        self.reset_log.append((self.resets[-1], self._reset_edges, duration))
        if self._reset_edges != cycles or duration != cycles * PERIOD_PS:
            self.violation(f"cycle {self.cycle}: reset of {cycles} cycles held rst_n low "
                           f"for {self._reset_edges} rising edges and {duration} ps")

    async def cycles(self, count):
        await self.wait_for(lambda: False, count, None)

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

    def assert_clean(self):
        if self.violations:
            shown = "\n  ".join(self.violations[:20])
            raise AssertionError(f"{len(self.violations)} protocol violations:\n  {shown}")

    # =========================================================================
    # Cycle loop
    # =========================================================================

    async def _loop(self):
        reset_cycles = 0
        reset_done = None
        releasing = False
        check_ready = False
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle = int(get_sim_time("ps") + PERIOD_PS // 2) // PERIOD_PS
            if self.cycle > self.max_cycles:
                raise AssertionError(f"watchdog: test still running after "
                                     f"{self.max_cycles} cycles")

            # Masters stay idle in the cycle of the release, so the first
            # transfer can only happen at the second rising edge after it.
            if self._reset_request is not None:
                reset_cycles, resume, reset_done = self._reset_request
                self._reset_request = None
                self._begin_reset(resume)
            if self.in_reset and not releasing and self._reset_edges >= reset_cycles:
                self._release_reset(reset_cycles)
                releasing = True

            for agent in self._agents:
                agent.drive(self.cycle)

            await ReadOnly()
            # A falling edge at time zero comes before any rising edge
            if self.in_reset and not releasing and self.cycle > 0:
                self._check_reset_outputs()
            if check_ready:
                self._check_ready_after_reset()
                check_ready = False
            for agent in self._agents:
                agent.sample(self.cycle)
            self.checks.sample(self.cycle)

            if releasing:
                releasing = False
                self.in_reset = False
                check_ready = True
                reset_done.set()
                reset_done = None
            for entry in list(self._waiters):
                condition, deadline, event, _ = entry
                if condition():
                    self._waiters.remove(entry)
                    event.set()
                elif self.cycle >= deadline:
                    entry[3] = True
                    self._waiters.remove(entry)
                    event.set()

    def _check_ready_after_reset(self):
        for name in ("s_axis_iq_tready", "s_axis_desc_tready"):
            if read_bit(getattr(self.dut, name)) != 1:
                self.violation(f"cycle {self.cycle}: {name} not high at the first "
                               "rising edge after reset")

    def _check_reset_outputs(self):
        dut = self.dut
        for name in ("s_axis_iq_tready", "s_axis_desc_tready",
                     "m_axis_egress_tvalid", "apb_pready"):
            if read_bit(getattr(dut, name)) != 0:
                self.violation(f"cycle {self.cycle}: {name} not low during reset")

    # =========================================================================
    # Traffic helpers
    # =========================================================================

    def send(self, section, desc_gap=0):
        self.desc.push(section.desc_item(desc_gap))
        self.iq.extend(section.beats)

    def send_all(self, sections):
        for section in sections:
            self.send(section)

    @property
    def sources_empty(self):
        return self.iq.empty and self.desc.empty

    async def drain(self, limit=20_000, quiet=64):
        """Waits for both sources to empty and the egress to stay quiet for
        a while with no packet open."""
        await self.wait_for(lambda: self.sources_empty, limit, "end of ingress traffic")
        await self.wait_for(
            lambda: (not self.egress.in_packet
                     and self.cycle - max(self.egress.last_activity, self._last_accept())
                     >= quiet),
            limit, "quiet egress")

    def _last_accept(self):
        last = 0
        for source in (self.iq, self.desc):
            if source.accepted:
                last = max(last, source.accepted[-1].cycle)
        return last

    # =========================================================================
    # Register helpers, logged for the model
    # =========================================================================

    async def set_stream(self, stream, enable, budget):
        result = await self.apb.write(apb.stream_cfg(stream),
                                      (int(enable) & 1) | ((budget & 0x1F) << 8))
        self.config_log.append((result.cycle, self.epoch, "stream",
                                (stream, bool(enable), budget)))
        return result

    async def set_global_enable(self, enable):
        result = await self.apb.write(apb.CTRL, int(enable) & 1, strb=0x1)
        self.config_log.append((result.cycle, self.epoch, "enable", bool(enable)))
        return result

    async def set_flush_timeout(self, cycles):
        result = await self.apb.write(apb.CTRL, (cycles & 0xFF) << 8, strb=0x2)
        self.egress.flush_enabled = cycles != 0
        return result

    async def read_errors(self):
        return {name: await self.apb.read_data(addr)
                for name, addr in apb.ERROR_COUNTERS.items()}

    async def read_stats(self, streams=range(16)):
        return {stream: [await self.apb.read_data(apb.stat_addr(stream, category))
                         for category in range(len(apb.STAT_NAMES))]
                for stream in streams}
