# =============================================================================
# ru_dl_env.py : RU block downlink environment on a single cycle loop
# =============================================================================

import pickle
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, Timer

from model import fhc_model
from model.ru_dl_model import (CTRL, CTRL_DL_ENABLE, CTRL_STATS_CLR, CTRL_UL_ENABLE, DL_COUNTERS,
                               DL_METHOD_BASE, DL_STICKY, IRQ_ENABLE, METHODS, STATUS,
                               STATUS_DL_IDLE, STATUS_STICKY, STATUS_UL_IDLE, DlBeat,
                               RuConfig, RuDownlink, check_counters, compare_beats,
                               ctrl_reset, latencies, method_counter,
                               section_header_bytes, split_beats)

from .apb import ApbMaster
from .ru_config import suite_config
from .axis import Accepted, _Source
from .signals import Driver, read_bit, read_int

PERIOD_PS      = 2712
RESET_EDGE_PS  = 200
LATENCY_LIMIT  = 24

# Cycles after the access phase of a CTRL write from which the packet port
# must follow the new DL_ENABLE. The specification gives no figure, so the
# register stage and the port's own stage are allowed.
ENABLE_SLACK   = 2

RESET_LOW = ("s_axis_pkt_tready", "s_axis_uldesc_tready", "s_axis_src_tready",
             "m_axis_dl_tvalid", "m_axis_ul_tvalid")

TRACES = ("pkt_valid", "pkt_ready", "dl_valid", "dl_ready", "irq")


def watchdog(cycles):
    """cocotb.test arguments of a timeout a little above a cycle budget."""
    return dict(timeout_time=(cycles + 2_000) * PERIOD_PS, timeout_unit="ps")


def figure(log, name, value):
    """One quotable line per measured figure."""
    text = f"{value:.3f}" if isinstance(value, float) else str(value)
    log.info(f"figure: {name} {text}")


# =============================================================================
# Packet source and output sink
# =============================================================================

@dataclass
class PktBeat:
    tdata: int
    tkeep: int
    tlast: int
    gap: int = 0
    meta: object = None


class PacketSource(_Source):
    def __init__(self, env, dut):
        super().__init__(env, dut.s_axis_pkt_tvalid, dut.s_axis_pkt_tready)
        self.tdata = Driver(dut.s_axis_pkt_tdata)
        self.tkeep = Driver(dut.s_axis_pkt_tkeep)
        self.tlast = Driver(dut.s_axis_pkt_tlast)

    def _present(self, item):
        self.tdata.set(item.tdata)
        self.tkeep.set(item.tkeep)
        self.tlast.set(item.tlast)


class DlSink:
    """Slave of the downlink output with seeded random TREADY. Records every
    beat taken and checks that a presented beat stays valid and stable until
    it is taken."""

    def __init__(self, env, dut, backpressure=0.0, seed=1, prefix="m_axis_dl"):
        self.env = env
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.tready = Driver(getattr(dut, f"{prefix}_tready"))
        self.rng = np.random.default_rng(seed)
        self.backpressure = backpressure
        self.hold = False
        self.beats = []
        self.cut = []
        self.last_activity = 0
        self._pending = None
        self._ready_now = 0

    def set_backpressure(self, probability):
        self.backpressure = probability

    @property
    def waiting(self):
        return self._pending is not None

    def reset(self):
        if self._pending is not None:
            self.cut.append(self._pending)
        self._pending = None

    def drive(self, cycle):
        if self.env.in_reset or self.hold:
            ready = 0
        elif self.backpressure <= 0.0:
            ready = 1
        else:
            ready = int(self.rng.random() >= self.backpressure)
        self._ready_now = ready
        self.tready.set(ready)

    def sample(self, cycle):
        if self.env.in_reset:
            return
        valid = read_bit(self.tvalid)
        if valid is None:
            self.env.violation(f"cycle {cycle}: m_axis_dl_tvalid is X")
            return
        pending = self._pending
        if not valid:
            if pending is not None:
                self.env.violation(f"cycle {cycle}: m_axis_dl_tvalid dropped before the "
                                   "beat was taken")
            self._pending = None
            return

        self.last_activity = cycle
        data, user, last = read_int(self.tdata), read_int(self.tuser), read_bit(self.tlast)
        if data is None or user is None or last is None:
            self.env.violation(f"cycle {cycle}: downlink TDATA, TUSER or TLAST has X while "
                               "TVALID is high")
            data, user, last = data or 0, user or 0, last or 0
        valid_cycle = cycle
        if pending is not None:
            valid_cycle = pending.valid_cycle
            if (data, user, last) != (pending.tdata, pending.tuser, pending.tlast):
                self.env.violation(f"cycle {cycle}: downlink beat changed while TREADY "
                                   "was low")
        beat = DlBeat(data, user, last, valid_cycle, cycle, self.env.epoch)
        if not self._ready_now:
            self._pending = beat
            return
        self._pending = None
        self.beats.append(beat)


class PacketMonitor:
    """Records the transfers of a packet port that the testbench does not
    drive itself (the engine's egress in a system testbench)."""

    def __init__(self, env, dut, prefix):
        self.env = env
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tkeep = getattr(dut, f"{prefix}_tkeep")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.accepted = []

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if self.env.in_reset:
            return
        if read_bit(self.tvalid) and read_bit(self.tready):
            beat = PktBeat(read_int(self.tdata), read_int(self.tkeep), read_bit(self.tlast))
            if None in (beat.tdata, beat.tkeep, beat.tlast):
                self.env.violation(f"cycle {cycle}: packet beat with X taken")
                return
            self.accepted.append(Accepted(cycle, self.env.epoch, beat))


class ApbPort:
    """The APB nets of a prefix under the names the master drives."""

    def __init__(self, dut, prefix):
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot",
                     "prdata", "pready", "pslverr"):
            setattr(self, f"apb_{name}", getattr(dut, f"{prefix}_{name}"))


class IdleDriver:
    """Holds the uplink inputs quiet and its output ready."""

    def __init__(self, env, dut):
        self.env = env
        self.drivers = []
        for name in ("s_axis_uldesc_tvalid", "s_axis_uldesc_tdata", "s_axis_src_tvalid",
                     "s_axis_src_tdata", "s_axis_src_tuser", "s_axis_src_tlast"):
            if hasattr(dut, name):
                self.drivers.append(Driver(getattr(dut, name), 0))
        self.ul_ready = Driver(dut.m_axis_ul_tready, 0) if hasattr(dut, "m_axis_ul_tready") \
            else None

    def drive(self, cycle):
        if self.ul_ready is not None:
            self.ul_ready.set(0 if self.env.in_reset else 1)

    def sample(self, cycle):
        pass


# =============================================================================
# Environment
# =============================================================================

class RuDlEnv:
    """Testbench of the downlink of fhc_ru_top.

    Cycle n starts at rising edge n. Agents drive after the falling edge of
    cycle n and sample in the read-only phase before edge n + 1, so every
    transfer is stamped with the cycle of the edge that takes it. Tests
    resume in the sample phase, and what they queue is driven from the next
    cycle. Epoch k is the time after the k-th reset following the first.

    finish() builds the downlink model of every epoch from the accepted
    packet beats and checks every output beat, the counters, the sticky
    bits and irq."""

    def __init__(self, dut, cfg=None, seed=1, max_cycles=20_000,
                 backpressure=0.0, drive_packets=True, apb_prefix="apb"):
        cfg = suite_config(RuConfig) if cfg is None else cfg
        self.dut = dut
        self.cfg = cfg
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.max_cycles = max_cycles
        self.cycle = -1
        self.epoch = 0
        self.in_reset = True
        self.dl_enable = bool(cfg.dl_enable_reset)
        self.ctrl = ctrl_reset(cfg)
        self.irq_enable = 0
        self.resets = []
        self.releases = []
        self.enable_log = []
        self.stats_clears = []
        self.sticky_clears = []
        self.violations = []
        self.seq = [0] * 16
        self.rst_n = Driver(dut.rst_n, 0)
        self.pkt = PacketSource(self, dut) if drive_packets else None
        self.out = DlSink(self, dut, backpressure, seed)
        self.apb = ApbMaster(self, dut if apb_prefix == "apb" else ApbPort(dut, apb_prefix))
        self.idle = IdleDriver(self, dut)
        self.agents = [agent for agent in (self.pkt, self.out, self.apb, self.idle)
                       if agent is not None]
        self.traces = {name: np.zeros(max_cycles + 64, dtype=np.int8) for name in TRACES}
        self.handles = {"dl_valid": dut.m_axis_dl_tvalid, "dl_ready": dut.m_axis_dl_tready,
                        "irq": dut.irq}
        if drive_packets:
            self.handles.update({"pkt_valid": dut.s_axis_pkt_tvalid,
                                 "pkt_ready": dut.s_axis_pkt_tready})
        self.reset_low = [name for name in RESET_LOW if hasattr(dut, name)]
        self.ready_after_reset = ["s_axis_src_tready"]
        self._waiters = []
        self._reset_request = None
        self._reset_left = 0
        self._reset_done = None
        self._check_ready_at = None
        self.models = []

    # =========================================================================
    # Start, reset and time
    # =========================================================================

    async def start(self, reset_cycles=4, enable=True):
        """Starts the clock and the loop with rst_n low, and returns in the
        release cycle of the first reset, or once both enables are set when
        enable is true and a build clears them at reset."""
        # Give rst_n a real falling edge before the first clock edge, because
        # a reset that is low from time zero fires no asynchronous event
        self.dut.rst_n.value = 1
        await Timer(RESET_EDGE_PS, unit="ps")
        self.dut.rst_n.value = 0
        self.rst_n.current = 0
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_PS, unit="ps").start(start_high=False))
        done = Event()
        self._reset_left = reset_cycles
        self._reset_done = done
        cocotb.start_soon(self._loop())
        await done.wait()
        if enable:
            await self.enable_traffic()

    async def enable_traffic(self):
        """Sets CTRL.DL_ENABLE and CTRL.UL_ENABLE when either is clear, and
        checks the write: the packet and descriptor TREADY low before it, no
        PSLVERR, CTRL read back, and both TREADY high after it. Does nothing
        when both are set."""
        enables = CTRL_DL_ENABLE | CTRL_UL_ENABLE
        if self.ctrl & enables == enables:
            return
        ports = [(name, self.ctrl & bit) for name, bit in
                 (("s_axis_pkt_tready", CTRL_DL_ENABLE),
                  ("s_axis_uldesc_tready", CTRL_UL_ENABLE)) if hasattr(self.dut, name)]
        if self.pkt is None:
            ports = [port for port in ports if port[0] != "s_axis_pkt_tready"]
        errors = [f"cycle {self.cycle}: {name} high with its enable clear"
                  for name, enabled in ports
                  if not enabled and read_bit(getattr(self.dut, name)) != 0]
        want = self.ctrl | enables
        written = await self.write(CTRL, want)
        self.ctrl = want
        self.dl_enable = True
        self.enable_log.append((self.epoch, written.cycle, True))
        if written.slverr:
            errors.append(f"cycle {written.cycle}: PSLVERR on the CTRL write of {want:#010x}")
        read = await self.read(CTRL)
        if read.data != want or read.slverr:
            errors.append(f"CTRL reads {read.data:#010x} (PSLVERR {read.slverr}) after "
                          f"writing {want:#010x}")
        await self.until(written.cycle + ENABLE_SLACK + 1)
        for name, _ in ports:
            if read_bit(getattr(self.dut, name)) != 1:
                errors.append(f"cycle {self.cycle}: {name} low {self.cycle - written.cycle} "
                              "cycles after the enables were set, with nothing queued")
        if errors:
            raise AssertionError("enable write: " + "; ".join(errors))

    async def reset(self, cycles=4):
        """Pulls rst_n low from the next cycle for a number of cycles. The
        sources, the output sink and the APB master are reset with it.
        Returns in the release cycle, so an access queued then starts in the
        first cycle after it."""
        done = Event()
        self._reset_request = (cycles, done)
        await done.wait()

    async def cycles(self, count):
        await self.until(self.cycle + 1 + count)

    async def until(self, cycle):
        """Returns in the sample phase of cycle - 1."""
        if cycle - 1 <= self.cycle:
            return
        await self.wait_for(lambda: self.cycle >= cycle - 1, cycle + 1 - self.cycle, None)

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

    def add_agent(self, agent, handles=None):
        self.agents.append(agent)
        self.handles.update(handles or {})

    async def _loop(self):
        releasing = False
        while True:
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
                self._begin_reset()
            elif self.in_reset and not releasing:
                self._reset_left -= 1
                if self._reset_left <= 0:
                    self.rst_n.set(1)
                    releasing = True

            for agent in self.agents:
                agent.drive(cycle)

            await ReadOnly()
            for name, handle in self.handles.items():
                self.traces[name][cycle] = read_bit(handle) or 0
            if self.in_reset and not releasing and cycle > 0:
                self._check_reset_outputs(cycle)
            if self._check_ready_at == cycle:
                self._check_ready(cycle)
                self._check_ready_at = None
            for agent in self.agents:
                agent.sample(cycle)

            if releasing:
                releasing = False
                self.in_reset = False
                self.releases.append(cycle)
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

    def _begin_reset(self):
        self.in_reset = True
        self.rst_n.set(0)
        self.resets.append(self.cycle)
        self.epoch += 1
        self.dl_enable = bool(self.cfg.dl_enable_reset)
        self.ctrl = ctrl_reset(self.cfg)
        self.irq_enable = 0
        self.seq = [0] * 16
        for agent in self.agents:
            if isinstance(agent, _Source):
                agent.flush()
        self.out.reset()
        self.apb.reset()

    def _check_reset_outputs(self, cycle):
        for name in self.reset_low:
            if read_int(getattr(self.dut, name)) != 0:
                self.violation(f"cycle {cycle}: {name} not low during reset")

    def _check_ready(self, cycle):
        # The enables at the first edge are the reset values, whatever a test
        # has queued since the release
        names = [name for name in self.ready_after_reset if hasattr(self.dut, name)]
        if self.pkt is not None and self.cfg.dl_enable_reset:
            names.append("s_axis_pkt_tready")
        if self.cfg.ul_enable_reset and hasattr(self.dut, "s_axis_uldesc_tready"):
            names.append("s_axis_uldesc_tready")
        for name in names:
            handle = getattr(self.dut, name)
            if read_int(handle) != (1 << len(handle)) - 1:
                self.violation(f"cycle {cycle}: {name} not high at the first edge after "
                               "reset")

    # =========================================================================
    # Packets
    # =========================================================================

    def next_seq(self, stream):
        seq = self.seq[stream]
        self.seq[stream] = (seq + 1) % 1024
        return seq

    def header(self, stream, start_prb, prb_count, step=0, seq=None):
        seq = self.next_seq(stream) if seq is None else seq
        return section_header_bytes(stream, start_prb, prb_count, seq, step)

    def engine_packet(self, stream, prbs, mask=0x7E, k=0, step=0, budget=12, start_prb=None,
                      seq=None):
        """Packet bytes of a section as the engine would compress it."""
        count = len(prbs)
        if start_prb is None:
            start_prb = int(self.rng.integers(0, self.cfg.prb_limit - count + 1))
        recip = fhc_model.default_recip(step)
        records = [fhc_model.compress_prb(x, mask, k, step, recip, budget).record
                   for x in prbs]
        return self.header(stream, start_prb, count, step, seq) + b"".join(records)

    def hand_packet(self, stream, records, step=0, start_prb=None, seq=None, count=None):
        """Packet bytes of a header and the given records."""
        count = len(records) if count is None else count
        if start_prb is None:
            start_prb = int(self.rng.integers(0, max(1, self.cfg.prb_limit - count + 1)))
        return self.header(stream, start_prb, count, step, seq) + b"".join(records)

    def random_cuts(self, data, probability):
        """Beat sizes with a flush-partial beat in about probability of the
        beats."""
        cuts = []
        total = 0
        while total < len(data):
            size = int(self.rng.integers(1, 32)) if self.rng.random() < probability else 32
            cuts.append(size)
            total += size
        return cuts

    def beats_of(self, data, cuts=None, gaps=0.0, meta=None):
        beats = []
        for tdata, tkeep, tlast in split_beats(data, cuts):
            gap = int(self.rng.integers(1, 4)) if gaps and self.rng.random() < gaps else 0
            beats.append(PktBeat(tdata, tkeep, tlast, gap, meta))
        return beats

    def send(self, data, cuts=None, gaps=0.0, meta=None):
        """Queues a packet given as bytes, or as a list of PktBeat."""
        beats = data if isinstance(data, list) else self.beats_of(data, cuts, gaps, meta)
        self.pkt.extend(beats)
        return beats

    @property
    def sources_empty(self):
        return all(agent.empty for agent in self.agents if isinstance(agent, _Source))

    @property
    def apb_idle(self):
        return self.apb.active is None and not self.apb.queue

    async def drain(self, quiet=48, limit=20_000):
        """Waits for the sources to empty and the output to stay quiet with
        nothing presented for a number of cycles."""
        await self.wait_for(lambda: self.sources_empty, limit, "end of input traffic")
        start = self.cycle
        await self.wait_for(
            lambda: (not self.out.waiting
                     and self.cycle - max(self.out.last_activity, start) >= quiet),
            limit, "quiet output")

    # =========================================================================
    # Registers
    # =========================================================================

    async def read(self, offset):
        return await self.apb.read(offset)

    async def read_data(self, offset):
        return (await self.apb.read(offset)).data

    async def write(self, offset, data, strb=0xF):
        return await self.apb.write(offset, data, strb)

    async def set_dl_enable(self, enable):
        value = (self.ctrl & ~CTRL_DL_ENABLE) | int(bool(enable))
        result = await self.write(CTRL, value, strb=0x1)
        self.ctrl = value
        self.dl_enable = bool(enable)
        self.enable_log.append((self.epoch, result.cycle, bool(enable)))
        return result

    async def stats_clear(self):
        """Writes CTRL.STATS_CLEAR. Counter events are attributed to the
        transfer that causes them, so call this with the block quiet."""
        result = await self.write(CTRL, (self.ctrl & 0xFF) | CTRL_STATS_CLR, strb=0x1)
        self.stats_clears.append((self.epoch, result.cycle))
        return result

    async def clear_sticky(self, mask=STATUS_STICKY):
        result = await self.write(STATUS, mask)
        self.sticky_clears.append((self.epoch, result.cycle, mask))
        return result

    async def set_irq_enable(self, mask):
        result = await self.write(IRQ_ENABLE, mask)
        self.irq_enable = mask & 0x01FF_FF00
        return result

    async def read_dl_counters(self):
        values = {name: await self.read_data(offset) for name, offset in DL_COUNTERS.items()}
        for method in range(METHODS):
            values[method_counter(method)] = await self.read_data(DL_METHOD_BASE + 4 * method)
        return values

    # =========================================================================
    # Model
    # =========================================================================

    def accepted_beats(self, epoch):
        source = self.pkt if self.pkt is not None else self.monitor
        return [a for a in source.accepted if a.epoch == epoch]

    def model(self, epoch=None):
        epoch = self.epoch if epoch is None else epoch
        model = RuDownlink(self.cfg)
        for accepted in self.accepted_beats(epoch):
            beat = accepted.item
            model.push_beat(beat.tdata, beat.tkeep, beat.tlast, accepted.cycle)
        return model

    def outputs(self, epoch=None):
        epoch = self.epoch if epoch is None else epoch
        return [beat for beat in self.out.beats if beat.epoch == epoch]

    def check_outputs(self):
        errors = []
        self.models = []
        for epoch in range(self.epoch + 1):
            model = self.model(epoch)
            self.models.append(model)
            for text in compare_beats(model.prbs, self.outputs(epoch),
                                      complete=epoch == self.epoch):
                errors.append(f"epoch {epoch}: {text}")
        return errors

    def check_enable(self):
        """Packet starts accepted while DL_ENABLE was clear."""
        errors = []
        for epoch in range(self.epoch + 1):
            writes = [(cycle, value) for number, cycle, value in self.enable_log
                      if number == epoch]
            state = bool(self.cfg.dl_enable_reset)
            opened = False
            for accepted in self.accepted_beats(epoch):
                cycle = accepted.cycle
                effective = [value for write, value in writes if write + ENABLE_SLACK < cycle]
                pending = [write for write, _ in writes
                           if cycle - ENABLE_SLACK <= write < cycle]
                state = effective[-1] if effective else bool(self.cfg.dl_enable_reset)
                if not opened and not state and not pending:
                    errors.append(f"epoch {epoch}: cycle {cycle}: a packet started while "
                                  "DL_ENABLE was clear")
                opened = not accepted.item.tlast
        return errors

    def expected_counters(self, model=None):
        model = model or (self.models[-1] if self.models else self.model())
        clears = [cycle for epoch, cycle in self.stats_clears if epoch == self.epoch]
        after = clears[-1] if clears else None
        counts = model.counts(after=after)
        start = -1 if after is None else after
        counts["dl_sections"] = sum(beat.tlast for beat in self.outputs()
                                    if beat.cycle > start)
        return counts

    def expected_sticky(self, model=None):
        model = model or (self.models[-1] if self.models else self.model())
        value = 0
        for name, bit in DL_STICKY.items():
            cleared = [cycle for epoch, cycle, mask in self.sticky_clears
                       if epoch == self.epoch and (mask >> bit) & 1]
            after = cleared[-1] if cleared else -1
            if any(cycle > after and event == name for cycle, event in model.events):
                value |= 1 << bit
        return value

    async def check_registers(self, model=None):
        """Counters, STATUS and irq against the model, with the block quiet."""
        errors = []
        read = await self.read_dl_counters()
        errors += check_counters(self.cfg, self.expected_counters(model), read)
        status = await self.read_data(STATUS)
        sticky = self.expected_sticky(model)
        if status & 0x7F00 != sticky:
            errors.append(f"STATUS downlink sticky bits {status & 0x7F00:#06x}, expected "
                          f"{sticky:#06x}")
        if status & 0x01FF_0000:
            errors.append(f"STATUS uplink sticky bits {status & 0x01FF_0000:#x} set "
                          "without uplink traffic")
        if status & (STATUS_DL_IDLE | STATUS_UL_IDLE) != STATUS_DL_IDLE | STATUS_UL_IDLE:
            errors.append(f"STATUS {status:#x}: idle bits not both set after the traffic")
        await self.cycles(2)
        irq = read_bit(self.dut.irq)
        want = int(bool(status & STATUS_STICKY & self.irq_enable))
        if irq != want:
            errors.append(f"irq {irq} with STATUS {status:#x} and IRQ_ENABLE "
                          f"{self.irq_enable:#x}, expected {want}")
        return errors, read

    async def finish(self, counters=True, log=None):
        """Checks every output beat against the model, the enable rule, the
        protocol and, with counters, the registers. Raises with every error
        found; returns the model of the last epoch."""
        before = len(self.violations)
        errors = list(self.violations)
        errors += self.check_outputs()
        errors += self.check_enable()
        read = None
        if counters:
            found, read = await self.check_registers(self.models[-1])
            errors += found
            errors += self.violations[before:]
        if log is not None:
            final = self.models[-1]
            log.info(f"{len(final.prbs)} PRBs expected in the last epoch, "
                     f"{len(self.outputs())} beats taken, {len(final.packets)} packets, "
                     f"counters {read}")
        if errors:
            self.dump("ru_dl_failure.pkl")
            shown = "\n  ".join(errors[:40])
            raise AssertionError(f"{len(errors)} errors:\n  {shown}")
        return self.models[-1]

    def dump(self, path):
        """Writes the accepted beats and outputs of every epoch to a pickle
        for an analysis offline."""
        data = {"cfg": self.cfg, "epochs": []}
        for epoch in range(self.epoch + 1):
            data["epochs"].append({
                "beats": [(a.item.tdata, a.item.tkeep, a.item.tlast, a.cycle)
                          for a in self.accepted_beats(epoch)],
                "outputs": [(b.tdata, b.tuser, b.tlast, b.valid_cycle, b.cycle)
                            for b in self.outputs(epoch)]})
        with open(path, "wb") as handle:
            pickle.dump(data, handle)

    # =========================================================================
    # Measures
    # =========================================================================

    def latencies(self, epoch=None):
        model = self.model(epoch)
        return model, latencies(model.prbs, self.outputs(epoch))

    def output_gaps(self, skip=8, epoch=None):
        """Beats taken and the cycles without a beat between the skip-th
        taken beat and the last."""
        beats = self.outputs(epoch)[skip:]
        if len(beats) < 2:
            return 0, 0
        span = beats[-1].cycle - beats[0].cycle + 1
        return len(beats), span - len(beats)

