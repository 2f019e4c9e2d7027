# =============================================================================
# ru_ul_env.py : RU uplink environment on a single cycle loop
# =============================================================================

import pickle
from collections import deque
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, Timer

from model.ru_ul_model import (BEAT_COMPS, SAMPLE_MAX, SAMPLE_MIN, STICKY_OF, RuConfig,
                               RuUplink, UlDescriptor, check_counters, compare_beats,
                               pack_components, round_half_even, src_user, unpack_components)

from . import ru_regs
from .apb import ApbMaster
from .ru_config import suite_config
from .axis import Accepted, _Source
from .signals import Driver, read_bit, read_int

PERIOD_PS     = 2712
RESET_EDGE_PS = 200

# Cycles from a CTRL write to the descriptor and packet TREADY following its
# enables, from the register stage and the port's own stage
ENABLE_SLACK  = 2

SRC_USER_W    = 17
SAMPLE_W      = 16 * BEAT_COMPS


def watchdog(cycles):
    """cocotb.test arguments of a timeout a little above a cycle budget."""
    return dict(timeout_time=(cycles + 2_000) * PERIOD_PS, timeout_unit="ps")


# =============================================================================
# Transfers
# =============================================================================

@dataclass
class SrcBeat:
    tdata: int
    tuser: int
    tlast: int
    gap: int = 0


@dataclass
class DescBeat:
    tdata: int
    gap: int = 0


@dataclass
class PktBeat:
    tdata: int
    tkeep: int
    tlast: int
    gap: int = 0


@dataclass
class UlOut:
    tdata: int
    tuser: int
    tlast: int
    valid_cycle: int
    cycle: int
    epoch: int

    def key(self):
        return (self.tdata, self.tuser, self.tlast)


@dataclass
class RuSection:
    """A descriptor and the beats that each masked source sends for it.
    data maps a source to its rows of 12 components, one a beat."""
    desc: UlDescriptor
    data: dict
    beats: dict

    @property
    def length(self):
        return 2 * self.desc.prb_count


def section_beats(section_id, rows, last=True, mark=True):
    beats = []
    for index, row in enumerate(rows):
        first = index == 0 and mark
        beats.append(SrcBeat(pack_components(row), src_user(first, section_id if first else 0),
                             int(last and index == len(rows) - 1)))
    return beats


# =============================================================================
# Agents
# =============================================================================

class DescPort(_Source):
    def __init__(self, env, dut):
        super().__init__(env, dut.s_axis_uldesc_tvalid, dut.s_axis_uldesc_tready)
        self.tdata = Driver(dut.s_axis_uldesc_tdata)

    def _present(self, item):
        self.tdata.set(item.tdata)


class _Lane:
    def __init__(self):
        self.queue = deque()
        self.current = None
        self.idle_left = None
        self.paused = False
        self.accepted = []
        self.stalls = 0

    @property
    def empty(self):
        return self.current is None and not self.queue


class SourcePorts:
    """Masters of every source lane, driving the packed port vectors. Each
    lane presents its queued beats in order with their idle gaps and holds a
    beat until its TREADY bit."""

    def __init__(self, env, dut, sources):
        self.env = env
        self.sources = sources
        self.lanes = [_Lane() for _ in range(sources)]
        self.valid = Driver(dut.s_axis_src_tvalid)
        self.tdata = Driver(dut.s_axis_src_tdata)
        self.tuser = Driver(dut.s_axis_src_tuser)
        self.tlast = Driver(dut.s_axis_src_tlast)
        self.ready = dut.s_axis_src_tready

    def __getitem__(self, source):
        return self.lanes[source]

    def extend(self, source, beats):
        self.lanes[source].queue.extend(beats)

    @property
    def empty(self):
        return all(lane.empty for lane in self.lanes)

    def flush(self):
        for lane in self.lanes:
            lane.queue.clear()
            lane.current = None
            lane.idle_left = None

    def drive(self, cycle):
        if self.env.in_reset:
            self.valid.set(0)
            return
        valid = data = user = last = 0
        for source, lane in enumerate(self.lanes):
            if lane.current is None:
                if lane.idle_left is None and lane.queue:
                    lane.idle_left = lane.queue[0].gap
                if lane.idle_left:
                    lane.idle_left -= 1
                elif lane.queue and not lane.paused:
                    lane.current = lane.queue.popleft()
                    lane.idle_left = None
            beat = lane.current
            if beat is not None:
                valid |= 1 << source
                data |= beat.tdata << (SAMPLE_W * source)
                user |= beat.tuser << (SRC_USER_W * source)
                last |= beat.tlast << source
        self.valid.set(valid)
        if valid:
            self.tdata.set(data)
            self.tuser.set(user)
            self.tlast.set(last)

    def sample(self, cycle):
        if self.env.in_reset:
            return
        ready = read_int(self.ready)
        if ready is None:
            if not self.empty:
                self.env.violation(f"cycle {cycle}: s_axis_src_tready is X")
            return
        for source, lane in enumerate(self.lanes):
            self.env.traces["src_valid"][source, cycle] = lane.current is not None
            self.env.traces["src_ready"][source, cycle] = (ready >> source) & 1
            if lane.current is None:
                continue
            if (ready >> source) & 1:
                lane.accepted.append(Accepted(cycle, self.env.epoch, lane.current))
                lane.current = None
            else:
                lane.stalls += 1


class UlSink:
    """Slave of the uplink output with seeded random TREADY, or a monitor of
    a link that another block takes. Records every beat taken and checks that
    a presented beat stays valid and stable until it is taken."""

    NAMES = ("m_axis_ul_tvalid", "m_axis_ul_tready", "m_axis_ul_tdata", "m_axis_ul_tuser",
             "m_axis_ul_tlast")

    def __init__(self, env, dut, backpressure=0.0, seed=1, names=NAMES, monitor=False):
        self.env = env
        valid, ready, data, user, last = (getattr(dut, name) for name in names)
        self.tvalid, self.tdata, self.tuser, self.tlast = valid, data, user, last
        self.monitor = monitor
        self.tready = ready if monitor else Driver(ready)
        self.rng = np.random.default_rng(seed)
        self.backpressure = backpressure
        self.hold = False
        self.beats = []
        self.cut = []
        self.last_activity = 0
        self._pending = None
        self._ready_now = 0

    @property
    def waiting(self):
        return self._pending is not None

    def reset(self):
        if self._pending is not None:
            self.cut.append(self._pending)
        self._pending = None

    def drive(self, cycle):
        if self.monitor:
            return
        if self.env.in_reset or self.hold:
            ready = 0
        elif self.backpressure <= 0.0:
            ready = 1
        else:
            ready = int(self.rng.random() >= self.backpressure)
        self._ready_now = ready
        self.tready.set(ready)

    def sample(self, cycle):
        if self.monitor:
            self._ready_now = read_bit(self.tready) or 0
        self.env.traces["out_ready"][cycle] = self._ready_now
        if self.env.in_reset:
            return
        valid = read_bit(self.tvalid)
        if valid is None:
            self.env.violation(f"cycle {cycle}: uplink TVALID is X")
            return
        self.env.traces["out_valid"][cycle] = valid
        pending = self._pending
        if not valid:
            if pending is not None:
                self.env.violation(f"cycle {cycle}: uplink TVALID dropped before the beat "
                                   "was taken")
            self._pending = None
            return

        self.last_activity = cycle
        data, user, last = read_int(self.tdata), read_int(self.tuser), read_bit(self.tlast)
        if data is None or user is None or last is None:
            self.env.violation(f"cycle {cycle}: uplink TDATA, TUSER or TLAST has X while "
                               "TVALID is high")
            data, user, last = data or 0, user or 0, last or 0
        valid_cycle = cycle
        if pending is not None:
            if (data, user, last) != pending.key():
                self.env.violation(f"cycle {cycle}: uplink beat changed while TREADY was low")
            valid_cycle = pending.valid_cycle
        beat = UlOut(data, user, last, valid_cycle, cycle, self.env.epoch)
        if not self._ready_now:
            self._pending = beat
            return
        self._pending = None
        self.beats.append(beat)


class PacketPort(_Source):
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
    """Always-ready slave of the downlink output that records its beats."""

    def __init__(self, env, dut):
        self.env = env
        self.tvalid = dut.m_axis_dl_tvalid
        self.tdata = dut.m_axis_dl_tdata
        self.tuser = dut.m_axis_dl_tuser
        self.tlast = dut.m_axis_dl_tlast
        self.tready = Driver(dut.m_axis_dl_tready)
        self.beats = []

    def reset(self):
        pass

    def drive(self, cycle):
        self.tready.set(0 if self.env.in_reset else 1)

    def sample(self, cycle):
        if self.env.in_reset:
            return
        valid = read_bit(self.tvalid)
        if valid is None:
            self.env.violation(f"cycle {cycle}: downlink TVALID is X")
        elif valid:
            self.beats.append((read_int(self.tdata), read_int(self.tuser),
                               read_bit(self.tlast), cycle, self.env.epoch))


# =============================================================================
# Environment
# =============================================================================

class RuEnv:
    """Testbench of the RU block's uplink.

    Agents drive after the falling edge of a cycle and sample in the
    read-only phase before the next rising edge, so every transfer is stamped
    with the cycle of the edge that takes it. Tests resume in the sample
    phase, and what they queue is driven from the next cycle. Epoch k is the
    time after the k-th reset following the first.

    finish() rebuilds the uplink model of each epoch from the accepted
    transfers, the CTRL.WINDOW writes and the output's TREADY, and checks
    every output beat, the counters, the sticky bits and UL_IDLE."""

    RESET_LOW = ("s_axis_pkt_tready", "s_axis_uldesc_tready", "s_axis_src_tready",
                 "m_axis_dl_tvalid", "m_axis_ul_tvalid")

    def __init__(self, dut, cfg=None, seed=1, max_cycles=20_000,
                 backpressure=0.0, out_names=UlSink.NAMES, monitor=False, downlink=True,
                 reset_low=None):
        cfg = suite_config(RuConfig) if cfg is None else cfg
        self.dut = dut
        self.cfg = cfg
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.max_cycles = max_cycles
        self.cycle = -1
        self.epoch = 0
        self.in_reset = True
        self.resets = []
        self.windows = []
        self.stats_clears = []
        self.violations = []
        self.ctrl = self.reset_ctrl()
        self.next_id = (seed * 0x9E37) & 0xFFFF
        self.next_tag = 0
        self.rst_n = Driver(dut.rst_n, 0)
        self.desc = DescPort(self, dut)
        self.src = SourcePorts(self, dut, cfg.sources)
        self.out = UlSink(self, dut, backpressure, seed, out_names, monitor)
        self.apb = ApbMaster(self, dut)
        self.agents = [self.desc, self.src, self.out, self.apb]
        self.downlink = downlink
        self.reset_low = reset_low
        if downlink:
            self.pkt = PacketPort(self, dut)
            self.dl = DlSink(self, dut)
            self.agents += [self.pkt, self.dl]
        self.traces = {
            "desc_valid": np.zeros(max_cycles + 64, dtype=np.int8),
            "desc_ready": np.zeros(max_cycles + 64, dtype=np.int8),
            "out_valid": np.zeros(max_cycles + 64, dtype=np.int8),
            "out_ready": np.zeros(max_cycles + 64, dtype=np.int8),
            "src_valid": np.zeros((cfg.sources, max_cycles + 64), dtype=np.int8),
            "src_ready": np.zeros((cfg.sources, max_cycles + 64), dtype=np.int8),
        }
        self._waiters = []
        self._reset_request = None
        self._reset_left = 0
        self._reset_done = None
        self._check_ready_at = None
        self.results = []

    def reset_ctrl(self):
        return {"dl_enable": bool(self.cfg.dl_enable_reset),
                "ul_enable": bool(self.cfg.ul_enable_reset),
                "window": self.cfg.window_reset}

    # =========================================================================
    # Start, reset and time
    # =========================================================================

    @property
    def full_mask(self):
        return (1 << self.cfg.sources) - 1

    async def start(self, reset_cycles=4, enable=True):
        """Starts the clock and the loop with rst_n low, and returns in the
        release cycle of the first reset, or once both enables are set when
        enable is true and a build clears them at reset."""
        # A reset low from time zero fires no asynchronous event, so give
        # rst_n a real falling edge before the first clock edge
        self.dut.rst_n.value = 1
        await Timer(RESET_EDGE_PS, unit="ps")
        self.dut.rst_n.value = 0
        self.rst_n.current = 0
        if self.downlink:
            self.pkt.tkeep.set(0)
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
        checks the write: the descriptor and packet TREADY low before it,
        no PSLVERR, CTRL read back, and both TREADY high after it. Does
        nothing when both are set."""
        if self.ctrl["dl_enable"] and self.ctrl["ul_enable"]:
            return
        names = ["s_axis_uldesc_tready"] + (["s_axis_pkt_tready"] if self.downlink else [])
        errors = []
        for name, enabled in zip(names, (self.ctrl["ul_enable"], self.ctrl["dl_enable"])):
            if not enabled and read_bit(getattr(self.dut, name)) != 0:
                errors.append(f"cycle {self.cycle}: {name} high with its enable clear")
        self.ctrl["dl_enable"] = self.ctrl["ul_enable"] = True
        want = self.ctrl_value()
        written = await self.write(ru_regs.CTRL, want)
        if written.slverr:
            errors.append(f"cycle {written.cycle}: PSLVERR on the CTRL write of {want:#010x}")
        read = await self.read(ru_regs.CTRL)
        if read.data != want or read.slverr:
            errors.append(f"CTRL reads {read.data:#010x} (PSLVERR {read.slverr}) after "
                          f"writing {want:#010x}")
        await self.until(written.cycle + ENABLE_SLACK + 1)
        for name in names:
            if read_bit(getattr(self.dut, name)) != 1:
                errors.append(f"cycle {self.cycle}: {name} low {self.cycle - written.cycle} "
                              "cycles after the enables were set, with nothing queued")
        if errors:
            raise AssertionError("enable write: " + "; ".join(errors))

    async def reset(self, cycles=4):
        """Pulls rst_n low from the next cycle. The masters, the output
        slave and the APB master are reset with it. Returns in the release
        cycle, so an access queued then starts in the first cycle after it."""
        done = Event()
        self._reset_request = (cycles, done)
        await done.wait()

    async def cycles(self, count):
        await self.until(self.cycle + 1 + count)

    async def until(self, cycle):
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
            self.traces["desc_valid"][cycle] = self.desc.current is not None
            self.traces["desc_ready"][cycle] = read_bit(self.desc.ready) or 0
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
        self.ctrl = self.reset_ctrl()
        self.desc.flush()
        self.src.flush()
        if self.downlink:
            self.pkt.flush()
        self.out.reset()
        self.apb.reset()

    def _reset_low_names(self):
        if self.reset_low is not None:
            return self.reset_low
        return self.RESET_LOW if self.downlink else self.RESET_LOW[1:3] + self.RESET_LOW[4:]

    def _check_reset_outputs(self, cycle):
        for name in self._reset_low_names():
            value = read_int(getattr(self.dut, name))
            if value != 0:
                self.violation(f"cycle {cycle}: {name} not low during reset")

    def _check_ready(self, cycle):
        # The enables at the first edge are the reset values, whatever a
        # test has queued since the release
        ctrl = self.reset_ctrl()
        mask = (1 << self.cfg.sources) - 1
        if read_int(self.dut.s_axis_src_tready) != mask:
            self.violation(f"cycle {cycle}: s_axis_src_tready not all high at the first edge "
                           "after reset")
        if ctrl["ul_enable"] and read_bit(self.dut.s_axis_uldesc_tready) != 1:
            self.violation(f"cycle {cycle}: s_axis_uldesc_tready not high at the first edge "
                           "after reset")
        if self.downlink and ctrl["dl_enable"] and read_bit(self.dut.s_axis_pkt_tready) != 1:
            self.violation(f"cycle {cycle}: s_axis_pkt_tready not high at the first edge "
                           "after reset")

    # =========================================================================
    # Traffic
    # =========================================================================

    def take_id(self):
        value = self.next_id
        self.next_id = (self.next_id + 1) & 0xFFFF
        return value

    def random_rows(self, count, low=SAMPLE_MIN, high=SAMPLE_MAX):
        return [[int(v) for v in row]
                for row in self.rng.integers(low, high + 1, size=(count, BEAT_COMPS))]

    def section(self, prbs, mask, shift=0, section_id=None, tag=None, start_prb=None,
                data=None, low=SAMPLE_MIN, high=SAMPLE_MAX, reserved=0):
        """A section and the beats of each masked source. The section ID and
        tag follow running counts unless given; start_prb is random unless
        given; data maps a source to its rows."""
        if section_id is None:
            section_id = self.take_id()
        if tag is None:
            tag = self.next_tag
            self.next_tag = (self.next_tag + 1) & 0xF
        if start_prb is None:
            start_prb = int(self.rng.integers(0, self.cfg.prb_limit - prbs + 1))
        desc = UlDescriptor(section_id=section_id, tag=tag, start_prb=start_prb,
                            prb_count=prbs, mask=mask, shift=shift, reserved=reserved)
        data = dict(data or {})
        beats = {}
        for source in range(self.cfg.sources):
            if not (mask >> source) & 1:
                continue
            if source not in data:
                data[source] = self.random_rows(2 * prbs, low, high)
            beats[source] = section_beats(section_id, data[source])
        return RuSection(desc, data, beats)

    def send_desc(self, desc, gap=0):
        tdata = desc.pack() if isinstance(desc, UlDescriptor) else int(desc)
        self.desc.push(DescBeat(tdata, gap))

    def send_beats(self, source, beats, gaps=0.0, first_gap=None):
        """Queues source beats; gaps is the probability of an idle gap of 1
        to 3 cycles before each beat."""
        items = []
        for index, beat in enumerate(beats):
            item = SrcBeat(beat.tdata, beat.tuser, beat.tlast, beat.gap)
            if gaps and self.rng.random() < gaps:
                item.gap = int(self.rng.integers(1, 4))
            if index == 0 and first_gap is not None:
                item.gap = first_gap
            items.append(item)
        self.src.extend(source, items)

    def send(self, section, desc=True, gaps=0.0, sources=None):
        if desc:
            self.send_desc(section.desc)
        for source, beats in section.beats.items():
            if sources is None or source in sources:
                self.send_beats(source, beats, gaps)

    @property
    def inputs_empty(self):
        return self.desc.empty and self.src.empty

    async def drain(self, quiet=None, limit=20_000):
        """Waits for the masters to empty and the output to stay quiet with
        nothing presented for a number of cycles, by default a window and 64
        cycles, because a section may wait out a window in silence."""
        if quiet is None:
            quiet = max(self.ctrl["window"], 1) + 64
        await self.wait_for(lambda: self.inputs_empty, limit, "end of input traffic")
        start = self.cycle
        await self.wait_for(
            lambda: (not self.out.waiting
                     and self.cycle - max(self.out.last_activity, start) >= quiet),
            limit, "quiet output")

    async def output_count(self, count, limit=20_000):
        await self.wait_for(lambda: len(self.epoch_beats()) >= count, limit,
                            f"{count} output beats")

    def epoch_beats(self, epoch=None):
        epoch = self.epoch if epoch is None else epoch
        return [beat for beat in self.out.beats if beat.epoch == epoch]

    # =========================================================================
    # Registers
    # =========================================================================

    async def read(self, offset):
        return await self.apb.read(offset)

    async def read_data(self, offset):
        return (await self.apb.read(offset)).data

    async def write(self, offset, data, strb=0xF):
        return await self.apb.write(offset, data, strb)

    def ctrl_value(self):
        return (int(self.ctrl["dl_enable"]) | int(self.ctrl["ul_enable"]) << 1
                | (self.ctrl["window"] & 0xFFFF) << ru_regs.WINDOW_LSB)

    async def set_window(self, value):
        self.ctrl["window"] = value & 0xFFFF
        result = await self.write(ru_regs.CTRL, self.ctrl_value())
        self.windows.append((self.epoch, result.cycle, value & 0xFFFF))
        return result

    async def set_ul_enable(self, enable):
        self.ctrl["ul_enable"] = bool(enable)
        return await self.write(ru_regs.CTRL, self.ctrl_value(), strb=0x1)

    async def stats_clear(self):
        result = await self.write(ru_regs.CTRL, self.ctrl_value() | ru_regs.CTRL_STATS_CLR,
                                  strb=0x1)
        self.stats_clears.append((self.epoch, result.cycle))
        return result

    async def read_counters(self):
        read = {name: await self.read_data(offset)
                for name, offset in ru_regs.UL_COUNTERS.items()}
        for source in range(self.cfg.sources):
            for name in ru_regs.SOURCE_COUNTERS:
                read[f"{name}[{source}]"] = await self.read_data(ru_regs.source_addr(source,
                                                                                     name))
        return read

    # =========================================================================
    # Model
    # =========================================================================

    def epoch_span(self, epoch):
        start = self.resets[epoch - 1] if epoch else 0
        end = self.resets[epoch] if epoch < len(self.resets) else self.cycle + 1
        return start, end

    def accepted(self, source, epoch=None):
        epoch = self.epoch if epoch is None else epoch
        return [a for a in self.src[source].accepted if a.epoch == epoch]

    def model(self, epoch=None, corners=None):
        """The uplink model of an epoch (the current one by default)."""
        epoch = self.epoch if epoch is None else epoch
        model = RuUplink(self.cfg) if corners is None else RuUplink(self.cfg, corners)
        for item in self.desc.accepted:
            if item.epoch == epoch:
                model.descriptor(item.item.tdata, item.cycle)
        for source in range(self.cfg.sources):
            for item in self.accepted(source, epoch):
                beat = item.item
                model.beat(source, beat.tdata, beat.tuser, beat.tlast, item.cycle)
        for number, cycle, value in self.windows:
            if number == epoch:
                model.window(value, cycle)
        for number, cycle in self.stats_clears:
            if number == epoch:
                model.stats_clear(cycle)
        start, end = self.epoch_span(epoch)
        model.output_ready(self.traces["out_ready"][start:end], start)
        return model

    def check_outputs(self):
        """Compares the output beats of every epoch with the model. Epochs
        ended by a reset may stop early. Returns the errors."""
        errors = []
        self.results = []
        for epoch in range(self.epoch + 1):
            result = self.model(epoch).run()
            self.results.append(result)
            final = epoch == self.epoch
            observed = [beat.key() for beat in self.epoch_beats(epoch)]
            if final and not result.exact:
                errors += [f"epoch {epoch}: stimulus too close to a timing boundary: {text}"
                           for text in result.ambiguous]
            if final and result.pending:
                errors.append(f"epoch {epoch}: the model ends with a section still active "
                              "or descriptors queued")
            errors += [f"epoch {epoch}: {text}" for text in
                       compare_beats(result.beats, observed, complete=final)]
        return errors

    def expected_counters(self):
        return self.results[-1].counters

    async def check_status(self, errors):
        """UL_IDLE set with nothing in flight, and each uplink sticky bit set
        exactly when its event happened in the epoch."""
        status = await self.read_data(ru_regs.STATUS)
        if not (status >> ru_regs.UL_IDLE_BIT) & 1:
            errors.append(f"STATUS {status:#x}: UL_IDLE clear after the traffic drained")
        events = self.results[-1].events
        for counter, bit_name in STICKY_OF.items():
            names = [name for name in events if name == counter or
                     name.startswith(counter + "[")]
            counts = [min(len(cycles) for cycles in events[name]) for name in names]
            highs = [max(len(cycles) for cycles in events[name]) for name in names]
            bit = (status >> ru_regs.STATUS_BITS[bit_name]) & 1
            if sum(counts) > 0 and not bit:
                errors.append(f"STATUS.{bit_name.upper()} clear after {sum(counts)} events")
            if sum(highs) == 0 and bit:
                errors.append(f"STATUS.{bit_name.upper()} set with no event")
        return status

    async def finish(self, counters=True, status=True, log=None):
        """Reads the counters and STATUS, then checks every output beat, the
        counters and the protocol checks of the run. Raises with every error
        found; returns the model result of the last epoch."""
        read = await self.read_counters() if counters else None
        errors = list(self.violations)
        errors += self.check_outputs()
        if counters:
            errors += check_counters(self.cfg, self.expected_counters(), read)
            if log is not None:
                shown = {name: value for name, value in read.items() if value}
                log.info(f"counters: {shown}")
        if status:
            await self.check_status(errors)
        if self.downlink and self.dl.beats and not getattr(self, "expect_downlink", False):
            errors.append(f"{len(self.dl.beats)} downlink beats with no packet sent")
        if log is not None:
            log.info(f"{len(self.results[-1].beats)} output beats expected in the last "
                     f"epoch, {len(self.epoch_beats())} taken")
        if errors:
            self.dump("ru_ul_failure.pkl")
            shown = "\n  ".join(errors[:40])
            raise AssertionError(f"{len(errors)} errors:\n  {shown}")
        return self.results[-1]

    def dump(self, path):
        """Writes the accepted transfers of every epoch to a pickle, for a
        failure analysis offline."""
        epochs = []
        for epoch in range(self.epoch + 1):
            model = self.model(epoch)
            epochs.append({"descriptors": model.descriptors, "sources": model.sources,
                           "windows": model.windows, "clears": model.clears,
                           "ready": model.ready,
                           "observed": [b.key() for b in self.epoch_beats(epoch)]})
        with open(path, "wb") as handle:
            pickle.dump({"cfg": self.cfg, "epochs": epochs}, handle)

    # =========================================================================
    # Measures
    # =========================================================================

    def latencies(self, result=None, epoch=None):
        """(latency, section, beat) of every output beat with a contributing
        source: the output's valid cycle less the acceptance cycle of its
        last contributing beat."""
        result = result or self.results[-1]
        epoch = self.epoch if epoch is None else epoch
        accepted = [self.accepted(s, epoch) for s in range(self.cfg.sources)]
        observed = self.epoch_beats(epoch)
        out = []
        for want, got in zip(result.beats, observed):
            if not want.inputs:
                continue
            last = max(accepted[s][index].cycle for s, index in want.inputs)
            out.append((got.valid_cycle - last, want.section, want.index))
        return out

    def stall_cycles(self, source, start, end):
        """Cycles in [start, end) with TVALID high and TREADY low on a source."""
        valid = self.traces["src_valid"][source, start:end]
        ready = self.traces["src_ready"][source, start:end]
        return int((valid & (1 - ready)).sum())


# =============================================================================
# Framing errors
# =============================================================================

FATES = ("normal", "lost", "short_tlast", "short_mark", "long_tlast", "long_mark",
         "unmarked")


def figure(log, name, value):
    """One quotable line per measured figure."""
    text = f"{value:.3f}" if isinstance(value, float) else str(value)
    log.info(f"figure: {name} {text}")


def source_beats(env, section, source, fate):
    """The beats that a source sends for a section under a fate. The mark
    variants leave the section open, so the next marked beat of the source
    ends it."""
    beats = list(section.beats[source])
    length = len(beats)
    rng = env.rng
    if fate == "lost":
        return []
    if fate == "short_tlast":
        cut = int(rng.integers(1, length)) if length > 1 else 1
        beats = beats[:cut]
        last = beats[-1]
        beats[-1] = SrcBeat(last.tdata, last.tuser, 1)
        return beats
    if fate == "short_mark":
        cut = int(rng.integers(1, length)) if length > 1 else 1
        beats = beats[:cut]
        last = beats[-1]
        beats[-1] = SrcBeat(last.tdata, last.tuser, 0)
        return beats
    extra = [SrcBeat(pack_components(row), 0, 0)
             for row in env.random_rows(int(rng.integers(1, 5)))]
    if fate == "long_tlast":
        last = beats[-1]
        beats[-1] = SrcBeat(last.tdata, last.tuser, 0)
        extra[-1].tlast = 1
        return beats + extra
    if fate == "long_mark":
        last = beats[-1]
        beats[-1] = SrcBeat(last.tdata, last.tuser, 0)
        return beats + extra
    if fate == "unmarked":
        junk = [SrcBeat(b.tdata, b.tuser & ~1, int(rng.random() < 0.5)) for b in extra]
        return junk + beats
    return beats


def send_plan(env, plan, gaps=0.0):
    """Queues a plan of (section, descriptor sent, {source: fate}). A section
    whose descriptor is not sent has its beats sent as a stale section."""
    for section, with_desc, fates in plan:
        if with_desc:
            env.send_desc(section.desc)
        for source in section.beats:
            beats = source_beats(env, section, source, fates.get(source, "normal"))
            env.send_beats(source, beats, gaps)


def arithmetic_rows(env, count, shift):
    """Rows that meet full scale, saturation and rounding ties at a shift
    when four sources add them."""
    rng = env.rng
    rows = []
    for _ in range(count):
        kind = rng.random()
        if kind < 0.3:
            row = [int(rng.choice((SAMPLE_MIN, SAMPLE_MAX))) for _ in range(BEAT_COMPS)]
        elif kind < 0.6:
            row = [int(v) for v in rng.integers(-3, 4, size=BEAT_COMPS)]
        else:
            row = [int(v) for v in rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, size=BEAT_COMPS)]
        rows.append(row)
    return rows


def arithmetic_cover(env, result, epoch=None):
    """Shifts at which the expected beats meet a tie rounding to an even and
    to an odd value, and positive and negative saturation."""
    cover = {"tie_even": set(), "tie_odd": set(), "sat_pos": set(), "sat_neg": set()}
    epoch = env.epoch if epoch is None else epoch
    accepted = [env.accepted(s, epoch) for s in range(env.cfg.sources)]
    shifts = {section.number: section.desc.shift for section in result.sections}
    for beat in result.beats:
        if not beat.inputs or beat.section not in shifts:
            continue
        shift = shifts[beat.section]
        parts = [unpack_components(accepted[s][i].item.tdata) for s, i in beat.inputs]
        for index in range(BEAT_COMPS):
            total = sum(part[index] for part in parts)
            if shift:
                quotient = total >> shift
                if total - (quotient << shift) == 1 << (shift - 1):
                    cover["tie_even" if quotient % 2 == 0 else "tie_odd"].add(shift)
            value = round_half_even(total, shift)
            if value > SAMPLE_MAX:
                cover["sat_pos"].add(shift)
            if value < SAMPLE_MIN:
                cover["sat_neg"].add(shift)
    return cover
