"""Unit tests of the ingress and section control."""

from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from ingress_model import (
    ERRORS,
    NUM_STREAMS,
    Beat,
    Ctrl,
    Desc,
    IngressModel,
    OutBeat,
    reserve_beats,
)

CLOCK_NS = 10
EGRESS_DEPTH = 64
MAX_CREDIT_RETURN = 3
WATCHDOG_CYCLES = 200_000


# =============================================================================
# Stimulus helpers
# =============================================================================


def random_comps(rng):
    return tuple(int(v) for v in rng.integers(0, 1 << 16, size=12))


def section_beats(rng, prbs, tag, beats=None, last_at=None):
    """Beats of one section, TLAST on beat index last_at (default the end)."""
    count = 2 * prbs if beats is None else beats
    last_at = count - 1 if last_at is None else last_at
    return [
        Beat(comps=random_comps(rng), mark=(i == 0), tag=tag, last=(i == last_at))
        for i in range(count)
    ]


def loose_beats(rng, count, last=True):
    return [
        Beat(comps=random_comps(rng), last=(last and i == count - 1))
        for i in range(count)
    ]


def make_desc(rng, tag, prbs, stream=None, mask=None):
    stream = int(rng.integers(0, NUM_STREAMS)) if stream is None else stream
    start = int(rng.integers(0, 274 - prbs))
    qam = int(rng.integers(1, 6))
    step = int(rng.integers(1, 1 << 16))
    mask = int(rng.integers(0, 128)) if mask is None else mask
    return Desc(
        stream=stream,
        start_prb=start,
        prb_count=prbs,
        mask=mask,
        qam_bits=qam,
        step=step,
        recip=round(65536 / step),
        tag=tag,
    )


class Traffic:
    """Builds matching descriptor and beat lists with advancing tags."""

    def __init__(self, rng, tag=0):
        self.rng = rng
        self.tag = tag
        self.descs = []
        self.beats = []

    def good(self, prbs=None, **kwargs):
        prbs = int(self.rng.integers(1, 9)) if prbs is None else prbs
        self.descs.append(make_desc(self.rng, self.tag, prbs, **kwargs))
        self.beats += section_beats(self.rng, prbs, self.tag)
        self.tag = (self.tag + 1) % 16

    def section(self, desc, beats):
        """Adds a prepared section, either part may be None."""
        if desc is not None:
            self.descs.append(desc)
        if beats is not None:
            self.beats += beats
        self.tag = (self.tag + 1) % 16


# =============================================================================
# Testbench environment
# =============================================================================


class Env:
    """Drives both input streams, returns credit and collects outputs."""

    def __init__(self, dut, rng, iq_idle=0.0, desc_idle=0.0, credit_delay=(12, 30)):
        self.dut = dut
        self.rng = rng
        self.iq_idle = iq_idle
        self.desc_idle = desc_idle
        self.credit_delay = credit_delay
        self.ctrl = Ctrl()
        self.global_enable = True
        self.forced_level = None
        self.drain_prob = None
        self.cycle = 0
        self.in_reset = False
        self.clear_run()

    # -- run state -----------------------------------------------------------

    def clear_run(self):
        self.iq_queue = deque()
        self.desc_queue = deque()
        self.iq_current = None
        self.desc_current = None
        self.iq_accepted = []
        self.desc_accepted = []
        self.out = []
        self.out_cycles = []
        self.errors = dict.fromkeys(ERRORS, 0)
        self.pending_credit = []
        self.credit_now = 0
        self.emu_level = 0
        self.tb_reserved = 0
        self.prev_reserved = 0
        self.iq_ready_low = 0
        self.iq_accept_cycles = []
        self.ctrl_changes = {}

    def apply_ctrl(self):
        dut = self.dut
        dut.global_enable.value = int(self.global_enable)
        dut.stream_enable.value = sum(
            1 << s for s in range(NUM_STREAMS) if self.ctrl.stream_enable[s]
        )
        dut.stream_budget.value = sum(
            (self.ctrl.stream_budget[s] & 0x1F) << (5 * s) for s in range(NUM_STREAMS)
        )

    def set_ctrl(self, ctrl):
        """Changes stream registers before the next beat to be accepted."""
        self.ctrl = ctrl
        held = int(self.iq_current is not None)
        self.ctrl_changes[len(self.iq_accepted) + held + len(self.iq_queue)] = ctrl
        self.apply_ctrl()

    # -- start and reset -----------------------------------------------------

    async def start(self):
        dut = self.dut
        # reset before the first clock edge, since flops start random
        dut.rst_n.value = 0
        dut.clk.value = 0
        self.idle_inputs()
        self.apply_ctrl()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk)
        await self.release()
        cocotb.start_soon(self.loop())

    def idle_inputs(self):
        dut = self.dut
        dut.s_axis_iq_tvalid.value = 0
        dut.s_axis_iq_tdata.value = 0
        dut.s_axis_iq_tuser.value = 0
        dut.s_axis_iq_tlast.value = 0
        dut.s_axis_desc_tvalid.value = 0
        dut.s_axis_desc_tdata.value = 0
        dut.fifo_level.value = 0
        dut.credit_return.value = 0

    async def release(self):
        """Releases reset at a falling edge and checks ready at the first edge."""
        dut = self.dut
        assert int(dut.s_axis_iq_tready.value) == 0, "iq tready high in reset"
        assert int(dut.s_axis_desc_tready.value) == 0, "desc tready high in reset"
        assert int(dut.beat_valid.value) == 0, "beat_valid high in reset"
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        assert int(dut.s_axis_iq_tready.value) == 1, "iq tready low after reset"
        assert int(dut.s_axis_desc_tready.value) == 1, "desc tready low after reset"
        assert int(dut.busy.value) == 0, "busy after reset"

    async def reset(self, cycles=3):
        """Resets the block in the middle of traffic; the master is reset too."""
        dut = self.dut
        self.in_reset = True
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            assert int(dut.s_axis_iq_tready.value) == 0, "iq tready high in reset"
            assert int(dut.s_axis_desc_tready.value) == 0, "desc tready high in reset"
            assert int(dut.beat_valid.value) == 0, "beat_valid high in reset"
            assert int(dut.err_evt.value) == 0, "error pulse in reset"
        saved = (self.iq_accepted, self.desc_accepted, self.out, self.errors)
        self.clear_run()
        await self.release()
        self.in_reset = False
        return saved

    # -- per-cycle work ------------------------------------------------------

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > WATCHDOG_CYCLES:
                raise AssertionError("watchdog: simulation ran too long")
            if self.in_reset:
                continue
            self.monitor()
            self.drive_credit()
            self.drive_iq()
            self.drive_desc()

    def monitor(self):
        dut = self.dut
        reserved = int(dut.reserved_beats.value)
        # level and reservations of the cycle before, when the admission was decided
        level = self.current_level()
        assert level + self.prev_reserved <= EGRESS_DEPTH, (
            f"cycle {self.cycle}: FIFO overbooked"
        )
        add = 0
        if int(dut.beat_valid.value):
            beat = OutBeat(
                stream=int(dut.beat_stream.value),
                start_prb=int(dut.beat_start_prb.value),
                prb_count=int(dut.beat_prb_count.value),
                mask=int(dut.beat_mask.value),
                qam_bits=int(dut.beat_qam_bits.value),
                step=int(dut.beat_step.value),
                recip=int(dut.beat_recip.value),
                budget=int(dut.beat_budget.value),
                seq=int(dut.beat_seq.value),
                sec_first=bool(int(dut.beat_sec_first.value)),
                sec_last=bool(int(dut.beat_sec_last.value)),
                beat_b=bool(int(dut.beat_b.value)),
                comps=tuple(
                    (int(dut.beat_comps.value) >> (16 * j)) & 0xFFFF for j in range(12)
                ),
            )
            self.out.append(beat)
            self.out_cycles.append(self.cycle)
            if not beat.beat_b:
                add = reserve_beats(beat.sec_first, beat.sec_last)
                assert level + self.prev_reserved + add <= EGRESS_DEPTH, (
                    f"cycle {self.cycle}: PRB admitted with level {level}"
                    f" and {self.prev_reserved} reserved"
                )
                due = self.cycle + int(self.rng.integers(*self.credit_delay))
                self.pending_credit.append([due, add])
        self.tb_reserved += add - self.credit_now
        assert reserved == self.tb_reserved, (
            f"cycle {self.cycle}: reserved_beats {reserved}, expected {self.tb_reserved}"
        )
        self.prev_reserved = reserved
        err = int(dut.err_evt.value)
        for bit, name in enumerate(ERRORS):
            if err >> bit & 1:
                self.errors[name] += 1

    def current_level(self):
        if self.forced_level is not None:
            return self.forced_level
        if self.drain_prob is None:
            return 0
        return self.emu_level

    def drive_credit(self):
        """Returns due reservations and emulates the egress FIFO level."""
        if self.drain_prob is not None:
            self.emu_level += self.credit_now
            if self.emu_level and self.rng.random() < self.drain_prob:
                self.emu_level -= 1
        credit = 0
        for entry in sorted(self.pending_credit):
            if entry[0] > self.cycle or credit == MAX_CREDIT_RETURN:
                break
            take = min(entry[1], MAX_CREDIT_RETURN - credit)
            entry[1] -= take
            credit += take
        self.pending_credit = [e for e in self.pending_credit if e[1]]
        self.credit_now = credit
        self.dut.credit_return.value = credit
        self.dut.fifo_level.value = self.current_level()

    def drive_iq(self):
        dut = self.dut
        ready = int(dut.s_axis_iq_tready.value)
        if self.iq_current is None and self.iq_queue:
            if self.rng.random() >= self.iq_idle:
                self.iq_current = self.iq_queue.popleft()
        beat = self.iq_current
        if beat is None:
            dut.s_axis_iq_tvalid.value = 0
            return
        dut.s_axis_iq_tvalid.value = 1
        dut.s_axis_iq_tdata.value = beat.data()
        dut.s_axis_iq_tuser.value = beat.user()
        dut.s_axis_iq_tlast.value = int(beat.last)
        if ready:
            self.iq_accepted.append(beat)
            self.iq_accept_cycles.append(self.cycle)
            self.iq_current = None
        else:
            self.iq_ready_low += 1

    def drive_desc(self):
        dut = self.dut
        ready = int(dut.s_axis_desc_tready.value)
        if self.desc_current is None and self.desc_queue:
            if self.rng.random() >= self.desc_idle:
                self.desc_current = self.desc_queue.popleft()
        desc = self.desc_current
        if desc is None:
            dut.s_axis_desc_tvalid.value = 0
            return
        dut.s_axis_desc_tvalid.value = 1
        dut.s_axis_desc_tdata.value = desc.pack()
        if ready:
            self.desc_accepted.append(desc)
            self.desc_current = None

    # -- test steps ----------------------------------------------------------

    def send(self, traffic):
        self.desc_queue.extend(traffic.descs)
        self.iq_queue.extend(traffic.beats)

    def inputs_done(self):
        return (
            not self.iq_queue
            and not self.desc_queue
            and self.iq_current is None
            and self.desc_current is None
        )

    async def wait_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def drain(self, limit=20_000):
        """Waits until both inputs are taken and the block has gone quiet."""
        quiet = 0
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if self.inputs_done() and not self.pending_credit and self.credit_now == 0:
                quiet = quiet + 1 if int(self.dut.beat_valid.value) == 0 else 0
                if quiet > 8:
                    return
        raise AssertionError("watchdog: traffic did not drain")

    def model(self):
        return IngressModel(Ctrl(), self.ctrl_changes_for_model()).run(
            self.desc_accepted, self.iq_accepted
        )

    def ctrl_changes_for_model(self):
        changes = dict(self.ctrl_changes)
        changes.setdefault(0, self.initial_ctrl)
        return changes

    def check(self, expect_errors=None, allow_stuck=False):
        """Compares outputs and error counts with the model."""
        model = self.model()
        assert allow_stuck or not model.stuck, "model: a marked beat found no descriptor"
        compare_beats(self.out, model.out)
        assert self.errors == model.errors, (
            f"error counts {self.errors}, model {model.errors}"
        )
        if expect_errors is not None:
            expected = dict.fromkeys(ERRORS, 0)
            expected.update(expect_errors)
            assert model.errors == expected, (
                f"model counts {model.errors}, scenario expects {expected}"
            )
        return model


def compare_beats(got, expected):
    for index, (g, e) in enumerate(zip(got, expected)):
        assert g == e, f"beat {index}: got {g}, expected {e}"
    assert len(got) == len(expected), (
        f"{len(got)} beats sent, {len(expected)} expected"
    )


async def setup(dut, seed, **kwargs):
    rng = np.random.default_rng(seed)
    env = Env(dut, rng, **kwargs)
    env.initial_ctrl = Ctrl()
    await env.start()
    return env, rng


# =============================================================================
# Tests
# =============================================================================


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_back_to_back(dut):
    """Sections back to back at one beat per cycle, with no bubble."""
    env, rng = await setup(dut, 1001, credit_delay=(20, 30))
    traffic = Traffic(rng)
    for _ in range(12):
        traffic.good(prbs=1)
    for _ in range(40):
        traffic.good(prbs=int(rng.integers(1, 6)))
    traffic.good(prbs=273)
    for _ in range(12):
        traffic.good(prbs=1)
    # descriptors first, so that the first mark never waits
    env.desc_queue.extend(traffic.descs)
    await env.wait_cycles(20)
    env.iq_queue.extend(traffic.beats)
    await env.drain()
    env.check(expect_errors={})

    total = len(traffic.beats)
    cycles = env.out_cycles
    assert len(cycles) == total
    span = cycles[-1] - cycles[0] + 1
    assert span == total, f"{total} beats took {span} cycles"
    accepts = env.iq_accept_cycles
    assert accepts[-1] - accepts[0] + 1 == total, "input not taken every cycle"
    assert env.iq_ready_low == 0, f"tready low for {env.iq_ready_low} cycles"
    dut._log.info("%d beats in %d cycles, tready never low", total, span)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_error_cases(dut):
    """Every framing error, each followed by good sections."""
    env, rng = await setup(dut, 1002)
    disabled = 5
    ctrl = Ctrl()
    ctrl.stream_enable[disabled] = False
    env.initial_ctrl = ctrl
    env.ctrl = ctrl
    env.apply_ctrl()

    def good_other(t):
        for _ in range(2):
            stream = int(rng.integers(0, NUM_STREAMS - 1))
            t.good(stream=stream if stream != disabled else 15)

    t = Traffic(rng)
    good_other(t)
    # count 0 descriptor, then another count 0 with the tag of the next section
    t.descs.append(make_desc(rng, t.tag, 0, stream=1))
    good_other(t)
    # invalid descriptors: range, then modulation with bad k and step 0
    bad = make_desc(rng, t.tag, 8, stream=1)
    bad.start_prb = 270
    t.section(bad, section_beats(rng, 8, t.tag))
    good_other(t)
    bad = make_desc(rng, t.tag, 2, stream=1, mask=1)
    bad.qam_bits = 6
    t.section(bad, section_beats(rng, 2, t.tag))
    bad = make_desc(rng, t.tag, 2, stream=1, mask=0x41)
    bad.step = 0
    t.section(bad, section_beats(rng, 2, t.tag, beats=2))
    good_other(t)
    # disabled stream, the discard also ends at the next mark
    t.section(make_desc(rng, t.tag, 3, stream=disabled), section_beats(rng, 3, t.tag, beats=4, last_at=99))
    good_other(t)
    # TLAST early, and TLAST on beat A of the first PRB
    t.section(make_desc(rng, t.tag, 5, stream=1), section_beats(rng, 5, t.tag, beats=5))
    good_other(t)
    t.section(make_desc(rng, t.tag, 3, stream=1), section_beats(rng, 3, t.tag, beats=1))
    good_other(t)
    # marked beat inside a section
    t.section(make_desc(rng, t.tag, 6, stream=1), section_beats(rng, 6, t.tag, beats=7, last_at=99))
    good_other(t)
    # TLAST missing, discard up to TLAST
    t.section(make_desc(rng, t.tag, 2, stream=1), section_beats(rng, 2, t.tag, last_at=99))
    t.beats += loose_beats(rng, 3)
    good_other(t)
    # TLAST missing, a marked beat follows at once
    t.section(make_desc(rng, t.tag, 2, stream=1), section_beats(rng, 2, t.tag, last_at=99))
    good_other(t)
    # unmarked beats where a section should start
    t.beats += loose_beats(rng, 4, last=False)
    good_other(t)
    # a lost section: its descriptor is an orphan
    t.section(make_desc(rng, t.tag, 2, stream=1), None)
    good_other(t)
    # a lost descriptor: its section is an orphan
    t.section(None, section_beats(rng, 3, t.tag))
    good_other(t)
    # both lost in a row
    t.section(make_desc(rng, t.tag, 2, stream=1), None)
    t.section(None, section_beats(rng, 2, t.tag))
    good_other(t)
    t.descs.append(make_desc(rng, t.tag, 0, stream=1))

    env.send(t)
    await env.drain()
    env.check(
        expect_errors={
            "invalid_desc": 5,
            "disabled_sec": 1,
            "short_sec": 3,
            "long_sec": 2,
            "unmarked_beat": 4,
            "orphan_desc": 2,
            "orphan_sec": 2,
        }
    )


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_tag_distances(dut):
    """Runs of lost sections and lost descriptors cover every tag distance."""
    env, rng = await setup(dut, 1008)
    t = Traffic(rng)
    t.good()
    # seven lost sections: the next mark meets distances 7 down to 1
    for _ in range(7):
        t.section(make_desc(rng, t.tag, 2), None)
    t.good()
    # eight lost descriptors: their sections meet distances 8 up to 15
    for _ in range(8):
        t.section(None, section_beats(rng, 2, t.tag))
    t.good()
    # a lost descriptor and a lost section in turn
    for _ in range(3):
        t.section(None, section_beats(rng, 1, t.tag))
        t.section(make_desc(rng, t.tag, 1), None)
    t.good()
    env.send(t)
    await env.drain()
    env.check(expect_errors={"orphan_desc": 10, "orphan_sec": 11})


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_samples_before_descriptor(dut):
    """A marked beat waits with tready low until its descriptor is queued."""
    env, rng = await setup(dut, 1003)
    t = Traffic(rng)
    for _ in range(3):
        t.good()
    env.iq_queue.extend(t.beats)
    await env.wait_cycles(40)
    assert not env.out, "beats sent without a descriptor"
    assert int(dut.s_axis_iq_tready.value) == 0, "tready high while the mark waits"
    assert int(dut.busy.value) == 1, "busy low while a beat waits"
    env.desc_queue.extend(t.descs)
    await env.drain()
    env.check(expect_errors={})


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reset_mid_section(dut):
    """Reset in mid-section, then a master that resumes mid-section."""
    env, rng = await setup(dut, 1004, credit_delay=(10, 20))
    t = Traffic(rng)
    for _ in range(4):
        t.good()
    t.good(prbs=40)
    env.send(t)
    while len(env.iq_accepted) < len(t.beats) - 30:
        await env.wait_cycles(1)
    assert env.out and not env.out[-1].sec_last, "reset not in mid-section"
    iq_before, desc_before, out_before, _ = await env.reset()

    # everything sent before the reset is a prefix of what the model expects
    prefix = IngressModel(Ctrl()).run(desc_before, iq_before)
    compare_beats(out_before, prefix.out[: len(out_before)])

    tail = loose_beats(rng, 10)
    env.iq_queue.extend(tail)
    t2 = Traffic(rng, tag=int(rng.integers(0, 16)))
    for _ in range(6):
        t2.good()
    env.send(t2)
    await env.drain()
    model = env.check(expect_errors={"unmarked_beat": len(tail)})
    first = {}
    for beat in model.out:
        first.setdefault(beat.stream, beat.seq)
    assert all(seq == 0 for seq in first.values()), "sequence numbers not reset"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_admission_blocking(dut):
    """A full egress FIFO holds beat A of every PRB and lowers tready."""
    env, rng = await setup(dut, 1005, credit_delay=(6, 12))
    env.forced_level = EGRESS_DEPTH
    t = Traffic(rng)
    t.good(prbs=4)
    for _ in range(6):
        t.good()
    env.send(t)
    await env.wait_cycles(60)
    assert not env.out, "beat sent with the FIFO full"
    assert int(dut.s_axis_iq_tready.value) == 0, "tready high while blocked"

    # one beat of room admits exactly the first PRB of the section
    env.forced_level = EGRESS_DEPTH - 1
    await env.wait_cycles(30)
    assert len(env.out) == 2 and env.out[0].sec_first, f"{len(env.out)} beats with room for one"
    assert int(dut.reserved_beats.value) == 0, "reservation not returned"

    # a middle PRB needs two free beats
    await env.wait_cycles(30)
    assert len(env.out) == 2, "middle PRB admitted with one free beat"
    env.forced_level = EGRESS_DEPTH - 2
    await env.wait_cycles(30)
    assert len(env.out) > 2, "middle PRB held with two free beats"

    env.forced_level = None
    env.drain_prob = 0.3
    await env.drain(limit=40_000)
    env.check(expect_errors={})


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_global_enable(dut):
    """With the global enable clear an open section completes, marks wait."""
    env, rng = await setup(dut, 1006)
    t = Traffic(rng)
    t.good(prbs=30)
    t.good(prbs=2)
    env.send(t)
    while not env.out:
        await env.wait_cycles(1)
    env.global_enable = False
    env.apply_ctrl()
    await env.wait_cycles(100)
    assert len(env.out) == 60, f"{len(env.out)} beats, open section not completed"
    assert int(dut.s_axis_iq_tready.value) == 0, "tready high with a mark waiting"

    # beats outside a section are still discarded while disabled
    env.global_enable = True
    env.apply_ctrl()
    await env.drain()
    env.global_enable = False
    env.apply_ctrl()
    t2 = Traffic(rng, tag=t.tag)
    t2.beats += loose_beats(rng, 3)
    t2.good()
    env.send(t2)
    await env.wait_cycles(40)
    assert env.errors["unmarked_beat"] == 3, "unmarked beats held while disabled"
    env.global_enable = True
    env.apply_ctrl()
    await env.drain()
    env.check(expect_errors={"unmarked_beat": 3})


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_budget_latched(dut):
    """Stream registers are read at the section start and held."""
    env, rng = await setup(dut, 1007)
    t = Traffic(rng)
    t.good(prbs=20, stream=3)
    env.send(t)
    while not env.out:
        await env.wait_cycles(1)
    ctrl = Ctrl()
    ctrl.stream_budget[3] = 27
    ctrl.stream_enable[4] = False
    env.set_ctrl(ctrl)
    t2 = Traffic(rng, tag=t.tag)
    t2.good(prbs=2, stream=3)
    t2.good(prbs=2, stream=4)
    t2.good(prbs=2, stream=3)
    env.send(t2)
    await env.drain()
    model = env.check(expect_errors={"disabled_sec": 1})
    budgets = [b.budget for b in model.out if b.sec_first and not b.beat_b]
    assert budgets == [12, 27, 27], f"budgets {budgets}"


async def random_run(dut, seed, iq_idle, desc_idle, drain_prob):
    env, rng = await setup(
        dut, seed, iq_idle=iq_idle, desc_idle=desc_idle, credit_delay=(8, 40)
    )
    ctrl = Ctrl()
    for s in range(NUM_STREAMS):
        ctrl.stream_budget[s] = int(rng.integers(0, 32))
    ctrl.stream_enable[int(rng.integers(0, NUM_STREAMS))] = False
    env.initial_ctrl = ctrl
    env.ctrl = ctrl
    env.apply_ctrl()
    env.drain_prob = drain_prob

    t = Traffic(rng, tag=int(rng.integers(0, 16)))
    for _ in range(150):
        kind = rng.random()
        prbs = int(rng.integers(1, 7))
        if kind < 0.6:
            t.good(prbs=prbs)
        elif kind < 0.65:
            t.descs.append(make_desc(rng, t.tag, 0))
        elif kind < 0.7:
            bad = make_desc(rng, t.tag, prbs, mask=1)
            bad.qam_bits = 0
            t.section(bad, section_beats(rng, prbs, t.tag))
        elif kind < 0.77:
            t.section(make_desc(rng, t.tag, prbs),
                      section_beats(rng, prbs, t.tag, beats=int(rng.integers(1, 2 * prbs))))
        elif kind < 0.84:
            t.section(make_desc(rng, t.tag, prbs),
                      section_beats(rng, prbs, t.tag, beats=2 * prbs + int(rng.integers(0, 4)),
                                    last_at=int(rng.choice([2 * prbs + 3, 999]))))
        elif kind < 0.88:
            t.beats += loose_beats(rng, int(rng.integers(1, 4)), last=bool(rng.random() < 0.5))
        elif kind < 0.92:
            t.section(make_desc(rng, t.tag, prbs), None)
        elif kind < 0.96:
            t.section(None, section_beats(rng, prbs, t.tag))
        else:
            t.section(make_desc(rng, t.tag, prbs),
                      section_beats(rng, prbs, t.tag, beats=int(rng.integers(1, 2 * prbs)),
                                    last_at=999))
    t.good()
    env.send(t)
    await env.drain(limit=60_000)
    model = env.check()
    dut._log.info("random seed %d: %d beats, errors %s", seed, len(model.out), model.errors)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_random_full_rate(dut):
    """Random framing faults at full input rate, egress draining freely."""
    await random_run(dut, 2001, iq_idle=0.0, desc_idle=0.0, drain_prob=0.9)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_random_gaps_backpressure(dut):
    """Random framing faults with idle inputs and a slow egress."""
    await random_run(dut, 2002, iq_idle=0.3, desc_idle=0.5, drain_prob=0.35)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_random_descriptor_starved(dut):
    """Random framing faults with descriptors arriving late."""
    await random_run(dut, 2003, iq_idle=0.1, desc_idle=0.85, drain_prob=0.6)
