# =============================================================================
# bfw_env.py : applicator environment on a single cycle loop
# =============================================================================

import pickle

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, Timer

from model import bfw_model
from model.bfw_model import (PRB_RES, BfwConfig, Descriptor, EpochLog, EpochModel,
                             check_counters, pack_iq, sample_user, weight_beats)

from .apb import ApbMaster
from .axis import DescItem, IqBeat, DescSource, IqSource
from .bfw_agents import OutputSink, WeightItem, WeightSource
from .signals import Driver, read_bit

PERIOD_PS     = 2712
RESET_EDGE_PS = 200

RESET_LOW = ("s_axis_desc_tready", "s_axis_iq_tready", "s_axis_bfw_tready",
             "m_axis_out_tvalid")

TRACES = ("iq_valid", "iq_ready", "desc_valid", "desc_ready", "bfw_valid", "bfw_ready",
          "out_valid", "out_ready")


def watchdog(cycles):
    """cocotb.test arguments of a timeout a little above a cycle budget."""
    return dict(timeout_time=(cycles + 2_000) * PERIOD_PS, timeout_unit="ps")


# =============================================================================
# Sections
# =============================================================================

class Section:
    """A descriptor and the sample beats of its section. samples has the
    shape (PRBs, L, 12, 2). beats may be edited before sending to make
    framing errors."""

    def __init__(self, desc, samples, beats):
        self.desc = desc
        self.samples = samples
        self.beats = beats

    @property
    def prb_count(self):
        return self.desc.prb_count


def section_beats(desc, samples, tag=None):
    tag = desc.tag if tag is None else tag
    beats = []
    for prb in samples:
        for layer in prb:
            for half in range(2):
                beats.append(IqBeat(pack_iq(layer[6 * half:6 * half + 6]), 0, 0))
    if beats:
        beats[0].tuser = sample_user(1, tag)
        beats[-1].tlast = 1
    return beats


# =============================================================================
# Environment
# =============================================================================

class BfwEnv:
    """Testbench of fhc_bfw_top.

    Cycle n starts at rising edge n. Agents drive after the falling edge of
    cycle n and sample in the read-only phase before edge n + 1, so every
    transfer is stamped with the cycle of the edge that takes it. Tests
    resume in the sample phase, and what they queue is driven from the next
    cycle. Epoch k is the time after the k-th reset following the first.

    Agents: desc, iq and bfw (sources), out (output sink), apb. Every cycle
    the handshake signals are kept in traces (numpy arrays indexed by
    cycle). finish() rebuilds the model of each epoch from the accepted
    transfers and checks every output beat and the counters."""

    def __init__(self, dut, cfg=BfwConfig.DEFAULT, seed=1, max_cycles=20_000,
                 backpressure=0.0):
        self.dut = dut
        self.cfg = cfg
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.max_cycles = max_cycles
        self.cycle = -1
        self.epoch = 0
        self.in_reset = True
        self.enable = bool(cfg.enable_reset)
        self.resets = []
        self.clears = []
        self.stats_clears = []
        self.violations = []
        self.next_tag = 0
        self.next_section_id = (seed * 0x101) & 0xFFFF
        self.rst_n = Driver(dut.rst_n, 0)
        self.desc = DescSource(self, dut)
        self.iq = IqSource(self, dut)
        self.bfw = WeightSource(self, dut)
        self.out = OutputSink(self, dut, backpressure, seed)
        self.apb = ApbMaster(self, dut)
        self.traces = {name: np.zeros(max_cycles + 64, dtype=np.int8) for name in TRACES}
        self._handles = {
            "iq_valid": dut.s_axis_iq_tvalid, "iq_ready": dut.s_axis_iq_tready,
            "desc_valid": dut.s_axis_desc_tvalid, "desc_ready": dut.s_axis_desc_tready,
            "bfw_valid": dut.s_axis_bfw_tvalid, "bfw_ready": dut.s_axis_bfw_tready,
            "out_valid": dut.m_axis_out_tvalid, "out_ready": dut.m_axis_out_tready}
        self._waiters = []
        self._reset_request = None
        self._reset_left = 0
        self._reset_done = None
        self._check_ready_at = None
        self.models = []

    # =========================================================================
    # Start, reset and time
    # =========================================================================

    async def start(self, reset_cycles=4):
        """Starts the clock and the loop with rst_n low, and returns in the
        release cycle of the first reset."""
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

    async def reset(self, cycles=4):
        """Pulls rst_n low from the next cycle for a number of cycles. The
        sources, the output sink and the APB master are reset with it. Returns
        in the release cycle, so an access queued then starts in the first
        cycle after it."""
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

            for agent in (self.desc, self.iq, self.bfw, self.out, self.apb):
                agent.drive(cycle)

            await ReadOnly()
            for name, handle in self._handles.items():
                self.traces[name][cycle] = read_bit(handle) or 0
            if self.in_reset and not releasing and cycle > 0:
                self._check_reset_outputs(cycle)
            if self._check_ready_at == cycle:
                self._check_ready(cycle)
                self._check_ready_at = None
            for agent in (self.desc, self.iq, self.bfw, self.out, self.apb):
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
        self.enable = bool(self.cfg.enable_reset)
        for source in (self.desc, self.iq, self.bfw):
            source.flush()
        self.out.reset()
        self.apb.reset()

    def _check_reset_outputs(self, cycle):
        for name in RESET_LOW:
            if read_bit(getattr(self.dut, name)) != 0:
                self.violation(f"cycle {cycle}: {name} not low during reset")

    def _check_ready(self, cycle):
        names = ["s_axis_iq_tready", "s_axis_bfw_tready"]
        if self.enable:
            names.append("s_axis_desc_tready")
        for name in names:
            if read_bit(getattr(self.dut, name)) != 1:
                self.violation(f"cycle {cycle}: {name} not high at the first edge after reset")

    # =========================================================================
    # Traffic
    # =========================================================================

    def random_samples(self, layers, prbs, low=-32768, high=32767):
        return self.rng.integers(low, high + 1, size=(prbs, layers, PRB_RES, 2),
                                 dtype=np.int64)

    def section(self, layers, prb_count, beams=None, start_prb=0, shift=0, samples=None,
                section_id=None, tag=None, reserved=0):
        """A section with its descriptor. Beams default to random ones, the
        samples to full-scale random values; samples may be "zero" or an
        array (PRBs, L, 12, 2). The tag follows the running tag unless
        given, and a descriptor that is dropped for L or count 0 does not
        advance it."""
        if beams is None:
            beams = [int(b) for b in self.rng.integers(0, self.cfg.beams, size=layers)]
        beams = tuple(int(b) for b in beams)[:16]
        beams = beams + (0,) * (16 - len(beams))
        if section_id is None:
            section_id = self.next_section_id
            self.next_section_id = (self.next_section_id + 1) & 0xFFFF
        desc = Descriptor(beams=beams, section_id=section_id,
                          tag=self.next_tag if tag is None else tag, start_prb=start_prb,
                          prb_count=prb_count, layers=layers, shift=shift, reserved=reserved)
        if tag is None and desc.check(self.cfg) != "dropped":
            self.next_tag = (self.next_tag + 1) % bfw_model.TAG_MODULO
        shape_layers = max(layers, 0) if desc.check(self.cfg) != "dropped" else 0
        count = prb_count if shape_layers else 0
        if isinstance(samples, str) and samples == "zero":
            samples = np.zeros((count, shape_layers, PRB_RES, 2), dtype=np.int64)
        elif samples is None:
            samples = self.random_samples(shape_layers, count)
        samples = np.asarray(samples, dtype=np.int64)
        return Section(desc, samples, section_beats(desc, samples))

    def send(self, section, desc_gap=0, beat_gaps=None, descriptor=True):
        """Queues the descriptor and the beats of a section. beat_gaps is a
        probability of an idle gap of 1 to 3 cycles before each beat."""
        if descriptor:
            self.send_descriptor(section.desc, desc_gap)
        self.send_beats(section.beats, beat_gaps)

    def send_descriptor(self, desc, gap=0):
        tdata = desc.pack() if isinstance(desc, Descriptor) else int(desc)
        self.desc.push(DescItem(tdata, gap))

    def send_beats(self, beats, gaps=None):
        for beat in beats:
            if gaps:
                beat.gap = int(self.rng.integers(1, 4)) if self.rng.random() < gaps else 0
            self.iq.push(beat)

    def random_row(self, low=-32768, high=32767):
        return self.rng.integers(low, high + 1, size=(self.cfg.antennas, 2), dtype=np.int64)

    def weight_items(self, beam, row=None, gap=0):
        """The beats of a good transfer of one beam, and its row."""
        row = self.random_row() if row is None else np.asarray(row, dtype=np.int64)
        beats = weight_beats(row)
        items = [WeightItem(data, beam, int(index == len(beats) - 1))
                 for index, data in enumerate(beats)]
        items[0].gap = gap
        return items, row

    def write_beam(self, beam, row=None, gap=0):
        """Queues a good transfer of one beam; returns its row (A, 2)."""
        items, row = self.weight_items(beam, row, gap)
        self.bfw.extend(items)
        return row

    def send_weight_beats(self, items):
        self.bfw.extend(items)

    @property
    def sources_empty(self):
        return self.desc.empty and self.iq.empty and self.bfw.empty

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

    async def pause_samples(self, quiet=32, limit=20_000):
        """Stops the sample source between beats and waits until the output
        has been quiet for a number of cycles, so that no PRB is in flight.
        Clear self.iq.paused to resume."""
        self.iq.paused = True
        await self.wait_for(lambda: self.iq.current is None, limit, "sample beat taken")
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

    async def set_enable(self, enable):
        result = await self.write(bfw_model.CTRL, int(bool(enable)), strb=0x1)
        self.enable = bool(enable)
        return result

    async def clear_beams(self):
        """Writes CTRL.CLEAR_BEAMS, keeping the enable, and logs the access
        phase cycle for the model."""
        value = bfw_model.CTRL_CLEAR_BEAMS | int(self.enable)
        result = await self.write(bfw_model.CTRL, value, strb=0x1)
        self.clears.append((self.epoch, result.cycle))
        return result

    async def stats_clear(self):
        """Writes CTRL.STATS_CLEAR. The model attributes each counter event
        to the transfer that causes it, so call this with the block quiet."""
        value = bfw_model.CTRL_STATS_CLEAR | int(self.enable)
        result = await self.write(bfw_model.CTRL, value, strb=0x1)
        self.stats_clears.append((self.epoch, result.cycle))
        return result

    async def read_counters(self):
        return {name: await self.read_data(offset)
                for name, offset in bfw_model.COUNTERS.items()}

    # =========================================================================
    # Model
    # =========================================================================

    def epoch_log(self, epoch):
        log = EpochLog()
        log.descriptors = [(a.item.tdata, a.cycle) for a in self.desc.accepted
                           if a.epoch == epoch]
        log.samples = [(a.item.tdata, a.item.tuser, a.item.tlast, a.cycle)
                       for a in self.iq.accepted if a.epoch == epoch]
        log.weights = [(a.item.tdata, a.item.tuser, a.item.tlast, a.cycle)
                       for a in self.bfw.accepted if a.epoch == epoch]
        log.clears = [cycle for number, cycle in self.clears if number == epoch]
        log.stats_clears = [cycle for number, cycle in self.stats_clears if number == epoch]
        log.outputs = [beat for beat in self.out.beats if beat.epoch == epoch]
        start = self.resets[epoch - 1] if epoch else 0
        end = self.resets[epoch] if epoch < len(self.resets) else self.cycle + 1
        ready = np.nonzero(self.traces["bfw_ready"][start:end])[0] + start
        log.weight_ready = [int(cycle) for cycle in ready]
        return log

    def model(self, epoch=None):
        """EpochModel of an epoch (the current one by default)."""
        epoch = self.epoch if epoch is None else epoch
        return EpochModel(self.cfg, self.epoch_log(epoch))

    def check_outputs(self):
        """Compares the output beats of every epoch with the model. Epochs
        ended by a reset may stop early. Returns the errors."""
        errors = []
        self.models = []
        for epoch in range(self.epoch + 1):
            model = self.model(epoch)
            result = model.compare(complete=epoch == self.epoch)
            self.models.append(model)
            errors += [f"epoch {epoch}: {text}" for text in result.errors]
        return errors

    def expected_counters(self):
        model = self.models[-1] if self.models else self.model()
        if model.result is None:
            model.compare()
        after = model.log.stats_clears[-1] if model.log.stats_clears else None
        return model.counter_ranges(after)

    async def finish(self, counters=True, log=None):
        """Reads the counters, then checks every output beat and the counters
        against the model, and the protocol checks of the run. Raises with
        every error found; returns the models of the epochs."""
        read = await self.read_counters() if counters else None
        errors = list(self.violations)
        errors += self.check_outputs()
        if counters:
            ranges = self.expected_counters()
            errors += check_counters(self.cfg, ranges, read)
            if log is not None:
                log.info(f"counters: {read}")
        if log is not None:
            final = self.models[-1]
            log.info(f"{len(final.jobs)} PRBs expected in the last epoch, "
                     f"{len(final.log.outputs)} beats taken")
        if errors:
            self.dump("bfw_failure.pkl")
            shown = "\n  ".join(errors[:40])
            raise AssertionError(f"{len(errors)} errors:\n  {shown}")
        return self.models

    def dump(self, path):
        """Writes the epoch logs to a pickle for a failure analysis offline
        (load it and build EpochModel(cfg, log) for each log)."""
        logs = [self.epoch_log(epoch) for epoch in range(self.epoch + 1)]
        with open(path, "wb") as handle:
            pickle.dump({"cfg": self.cfg, "logs": logs}, handle)

    def assert_clean(self):
        if self.violations:
            shown = "\n  ".join(self.violations[:20])
            raise AssertionError(f"{len(self.violations)} protocol violations:\n  {shown}")
