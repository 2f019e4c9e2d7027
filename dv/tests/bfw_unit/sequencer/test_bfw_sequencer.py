# =============================================================================
# test_bfw_sequencer.py : applicator sequencer against its neighbours
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_NS = 4
MAX_LAYERS = 16
DESC_BEAMS = 16
BEAM_W = 8
RESULT_SLOTS = 3
HALF_RES = 6
WATCHDOG_CYCLES = 300_000


# =============================================================================
# Jobs
# =============================================================================


@dataclass
class Job:
    serial: int
    section_id: int
    prb: int
    section_last: int
    shift: int
    layers: int
    beams: list
    slot: int = 0
    visible_from: int = 0

    @property
    def beams_word(self):
        word = 0
        for index, beam in enumerate(self.beams):
            word |= beam << (BEAM_W * index)
        return word


def random_job(rng, serial, layers=None):
    layers = int(rng.integers(1, MAX_LAYERS + 1)) if layers is None else layers
    return Job(
        serial=serial,
        section_id=int(rng.integers(0, 1 << 16)),
        prb=int(rng.integers(0, 273)),
        section_last=int(rng.integers(0, 2)),
        shift=int(rng.integers(0, 16)),
        layers=layers,
        beams=[int(b) for b in rng.integers(0, 1 << BEAM_W, size=DESC_BEAMS)],
    )


# =============================================================================
# Neighbour models
# =============================================================================


class JobSource:
    """The PRB buffer as the sequencer sees it: two slots filled in turn,
    jobs shown in fill order from the cycle after their fill completes, and
    a slot free again from the cycle after its job_release."""

    def __init__(self, rng):
        self.rng = rng
        self.pending = deque()
        self.queue = deque()
        self.free_from = [0, 0]
        self.fill_slot = 0
        self.fill_cycles = (1, 1)
        self.serial = 0

    def reset(self):
        self.pending.clear()
        self.queue.clear()
        self.free_from = [0, 0]
        self.fill_slot = 0

    def add(self, jobs):
        self.pending.extend(jobs)

    def add_random(self, count, layers=None):
        for _ in range(count):
            self.serial += 1
            self.pending.append(random_job(self.rng, self.serial, layers))

    @property
    def done(self):
        return not self.pending and not self.queue

    def head(self, cycle):
        # the fill of the next slot completes once that slot is free
        slot = self.fill_slot
        if self.pending and len(self.queue) < 2 and self.free_from[slot] is not None:
            start = max(cycle, self.free_from[slot])
            low, high = self.fill_cycles
            job = self.pending.popleft()
            job.slot = slot
            job.visible_from = start + int(self.rng.integers(low, high + 1))
            self.free_from[slot] = None
            self.fill_slot ^= 1
            self.queue.append(job)
        if self.queue and self.queue[0].visible_from <= cycle:
            return self.queue[0]
        return None

    def release(self, cycle):
        job = self.queue.popleft()
        self.free_from[job.slot] = cycle + 1
        return job


class BeamTable:
    """Raises beam_request for staged beams and clears; a boundary writes."""

    def __init__(self, rng):
        self.rng = rng
        self.rate = 0.0
        self.always = False
        self.request = False
        self.boundaries = 0
        self.writes = 0

    def reset(self):
        self.request = False

    def drive(self):
        if self.always:
            self.request = True
        elif not self.request and self.rng.random() < self.rate:
            self.request = True
        return self.request

    def observe(self, boundary):
        if boundary:
            self.boundaries += 1
            if self.request:
                self.writes += 1
                self.request = False


class Egress:
    """Result slots sent in order, six beats each, a credit per slot when
    its sixth beat is taken."""

    def __init__(self, rng, depth):
        self.rng = rng
        self.depth = depth
        self.returns = deque()
        self.last_end = -1
        self.stall_rate = 0.0
        self.hold = (0, 0)

    def reset(self):
        self.returns.clear()
        self.last_end = -1

    def result(self, issue_cycle):
        start = max(issue_cycle + self.depth + 1, self.last_end + 1)
        if self.hold[1]:
            start += int(self.rng.integers(self.hold[0], self.hold[1] + 1))
        end = start + HALF_RES - 1
        for _ in range(HALF_RES):
            while self.rng.random() < self.stall_rate:
                end += 1
        self.last_end = end
        self.returns.append(end)

    def credit(self, cycle):
        if self.returns and self.returns[0] == cycle:
            self.returns.popleft()
            return 1
        assert not self.returns or self.returns[0] > cycle, "testbench: credit skipped"
        return 0


# =============================================================================
# Testbench environment
# =============================================================================


@dataclass
class Progress:
    job: Job
    start: int
    half: int = 0
    layer: int = 0
    stalls: int = 0


@dataclass
class Stats:
    steps: int = 0
    jobs: int = 0
    stalls: int = 0
    waits: int = 0
    credit_waits: int = 0
    boundary_waits: list = field(default_factory=list)
    spans: dict = field(default_factory=dict)
    starts: list = field(default_factory=list)


class SequencerEnv:
    """Runs one cycle at a time, drives the neighbours and checks every step."""

    def __init__(self, dut):
        self.dut = dut
        self.rng = np.random.default_rng(cocotb.RANDOM_SEED)
        self.cycle = 0
        self.depth = None
        self.source = JobSource(self.rng)
        self.table = BeamTable(self.rng)
        self.egress = None
        self.stats = Stats()
        self.reset_model()

    def reset_model(self):
        self.current = None
        self.credits = RESULT_SLOTS
        self.next_rslot = 0
        self.grace = False
        self.expect_step = None
        self.waited = 0
        self.released = set()

    def drive_idle(self):
        dut = self.dut
        dut.job_valid.value = 0
        dut.job_section_id.value = 0
        dut.job_prb.value = 0
        dut.job_section_last.value = 0
        dut.job_shift.value = 0
        dut.job_layers.value = 0
        dut.job_beams.value = 0
        dut.job_slot.value = 0
        dut.beam_request.value = 0
        dut.credit_return.value = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.clk.value = 0
        self.drive_idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.depth = int(dut.mac_depth.value)
        self.egress = Egress(self.rng, self.depth)
        await FallingEdge(dut.clk)

    async def reset(self, cycles=2):
        dut = self.dut
        dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            self.cycle += 1
            await ReadOnly()
            for name in ("buf_rd_en", "beam_rd_en", "step_valid", "job_release"):
                assert int(getattr(dut, name).value) == 0, f"cycle {self.cycle}: {name} in reset"
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
        self.reset_model()
        self.source.reset()
        self.table.reset()
        self.egress.reset()
        dut.rst_n.value = 1

    # -- one cycle -------------------------------------------------------------

    async def tick(self):
        dut = self.dut
        self.cycle += 1
        cycle = self.cycle
        if cycle > WATCHDOG_CYCLES:
            raise AssertionError("watchdog: simulation ran too long")

        head = self.source.head(cycle)
        request = self.table.drive()
        credit = self.egress.credit(cycle)
        dut.job_valid.value = int(head is not None)
        if head is not None:
            dut.job_section_id.value = head.section_id
            dut.job_prb.value = head.prb
            dut.job_section_last.value = head.section_last
            dut.job_shift.value = head.shift
            dut.job_layers.value = head.layers
            dut.job_beams.value = head.beams_word
            dut.job_slot.value = head.slot
        else:
            # a stale job on the bus while job_valid is low
            dut.job_layers.value = int(self.rng.integers(0, 32))
            dut.job_slot.value = int(self.rng.integers(0, 2))
        dut.beam_request.value = int(request)
        dut.credit_return.value = credit

        await ReadOnly()
        released = self.check(cycle, head, request, credit)

        if released:
            self.source.release(cycle)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    def read(self, name):
        return int(getattr(self.dut, name).value)

    def check(self, cycle, head, request, credit):
        read = self.read
        issue = read("buf_rd_en")
        boundary = read("beam_boundary")
        release = read("job_release")
        at = f"cycle {cycle}"
        assert read("beam_rd_en") == issue, f"{at}: beam_rd_en differs from buf_rd_en"

        # step_valid in the cycle after each issue
        self.check_step(cycle)
        step_valid = read("step_valid")

        current = self.current
        taken = 0
        expect = None
        if issue:
            assert head is not None, f"{at}: read with job_valid low"
            assert not boundary, f"{at}: read in a boundary cycle"
            if current is None:
                assert not request or self.grace, (
                    f"{at}: first step while beam_request waits for its boundary"
                )
                self.stats.boundary_waits.append(self.waited)
                self.stats.starts.append((cycle, head.layers))
                current = self.current = Progress(head, cycle)
            job = current.job
            assert head is job, f"{at}: job {head.serial} shown while job {job.serial} runs"
            half, layer = current.half, current.layer
            assert read("buf_rd_slot") == job.slot, f"{at}: rd_slot, expected {job.slot}"
            assert read("buf_rd_layer") == layer, (
                f"{at}: rd_layer {read('buf_rd_layer')}, expected {layer} (job {job.serial})"
            )
            assert read("buf_rd_half") == half, f"{at}: rd_half, expected {half}"
            assert read("beam_rd_beam") == job.beams[layer], (
                f"{at}: beam {read('beam_rd_beam')}, expected {job.beams[layer]} for layer {layer}"
            )
            assert read("beam_rd_count") == int(half == 0), f"{at}: rd_count on half {half}"
            last = layer == job.layers - 1
            rslot = None
            if last:
                assert self.credits + credit > 0, f"{at}: last step with no credit"
                taken = 1
                rslot = self.next_rslot
                self.next_rslot = (self.next_rslot + 1) % RESULT_SLOTS
                self.egress.result(cycle)
            assert release == int(last and half == 1), (
                f"{at}: job_release {release} on half {half} layer {layer} of L={job.layers}"
            )
            expect = dict(
                step_first=int(layer == 0), step_last=int(last), step_shift=job.shift,
                step_section_id=job.section_id, step_prb=job.prb, step_half=half,
                step_section_last=job.section_last, step_rslot=rslot,
            )
            self.stats.steps += 1
            if last and half == 1:
                self.stats.jobs += 1
                self.stats.spans.setdefault(job.layers, []).append(
                    (cycle - current.start + 1, current.stalls)
                )
                assert job.serial not in self.released, f"{at}: job {job.serial} released twice"
                self.released.add(job.serial)
                self.current = None
            elif last:
                current.half, current.layer = 1, 0
            else:
                current.layer += 1
            self.waited = 0
        else:
            assert not release, f"{at}: job_release without a read"
            if current is not None:
                assert not boundary, f"{at}: boundary inside a PRB"
                job = current.job
                assert current.layer == job.layers - 1 and self.credits == 0, (
                    f"{at}: stall before half {current.half} layer {current.layer} of "
                    f"L={job.layers} with {self.credits} credits"
                )
                current.stalls += 1
                self.stats.stalls += 1
            else:
                assert boundary, f"{at}: no step and no boundary between PRBs"
                if head is not None:
                    blocked = head.layers == 1 and self.credits == 0
                    assert blocked or (request and not self.grace), (
                        f"{at}: job {head.serial} waits with beam_request {int(request)} after "
                        f"{self.waited} boundary cycles and {self.credits} credits"
                    )
                    if blocked:
                        self.stats.credit_waits += 1
                    else:
                        self.waited += 1
                        self.stats.waits += 1

        # busy covers a PRB in progress and a pending step_valid
        busy = read("busy")
        if current is not None and current.start < cycle:
            assert busy, f"{at}: busy low inside a PRB"
        if step_valid:
            assert busy, f"{at}: busy low with step_valid"
        if current is None and not issue and not step_valid and head is None:
            assert not busy, f"{at}: busy high with nothing held"

        self.grace = bool(boundary and head is not None)
        self.table.observe(boundary)
        self.credits += credit - taken
        assert 0 <= self.credits <= RESULT_SLOTS, f"{at}: credit count {self.credits}"
        self.expect_step = expect
        return release

    def check_step(self, cycle):
        expect = self.expect_step
        valid = self.read("step_valid")
        assert valid == int(expect is not None), (
            f"cycle {cycle}: step_valid {valid}, expected {int(expect is not None)}"
        )
        if expect is None:
            return
        for name, value in expect.items():
            if value is None:
                continue
            got = self.read(name)
            assert got == value, f"cycle {cycle}: {name} {got}, expected {value}"

    # -- runs ------------------------------------------------------------------

    async def run_until_done(self, limit=100_000):
        for _ in range(limit):
            if self.source.done and self.current is None:
                break
            await self.tick()
        assert self.source.done and self.current is None, "jobs left after the run"
        for _ in range(self.depth + 2 * HALF_RES + 4):
            await self.tick()

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()


async def start_env(dut):
    env = SequencerEnv(dut)
    await env.start()
    return env


def prb_interval(starts, layers, skip=4):
    cycles = [cycle for cycle, count in starts if count == layers]
    cycles = cycles[skip:]
    return (cycles[-1] - cycles[0]) / (len(cycles) - 1)


# =============================================================================
# Tests
# =============================================================================


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_random_traffic(dut):
    """Random jobs, beam requests and output backpressure in phases."""
    env = await start_env(dut)
    phases = [
        # fill cycles, request rate, always, egress stall rate, egress hold
        ((1, 1), 0.0, False, 0.0, (0, 0)),
        ((1, 40), 0.05, False, 0.3, (0, 0)),
        ((1, 8), 0.3, False, 0.5, (0, 20)),
        ((1, 3), 0.0, True, 0.0, (0, 0)),
        ((5, 60), 0.1, False, 0.1, (0, 0)),
        ((1, 2), 0.5, False, 0.7, (0, 50)),
    ]
    for _ in range(2):
        for fill, rate, always, stall, hold in phases:
            env.source.fill_cycles = fill
            env.table.rate = rate
            env.table.always = always
            env.egress.stall_rate = stall
            env.egress.hold = hold
            env.source.add_random(60)
            await env.run_until_done()
    stats = env.stats
    dut._log.info(
        "%d jobs, %d steps, %d credit stalls, %d boundary waits, %d boundaries, %d writes, "
        "largest wait before a PRB %d", stats.jobs, stats.steps, stats.stalls, stats.waits,
        env.table.boundaries, env.table.writes, max(stats.boundary_waits),
    )
    assert stats.jobs == 720, f"{stats.jobs} of 720 jobs ran"
    assert stats.stalls > 50, "credit stalls were not reached"
    assert env.table.writes > 100, "too few weight writes"


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_step_counts(dut):
    """Each job takes 2L step cycles with credits free, back to back with no bubble."""
    env = await start_env(dut)
    for layers in range(1, MAX_LAYERS + 1):
        env.source.add_random(12, layers)
        await env.run_until_done()
    rates = {}
    for layers, spans in sorted(env.stats.spans.items()):
        for span, stalls in spans:
            assert span == 2 * layers + stalls, (
                f"L={layers}: job took {span} cycles with {stalls} credit stalls"
            )
            if layers >= 6:
                assert stalls == 0, f"L={layers}: {stalls} credit stalls with the output ready"
        rates[layers] = prb_interval(env.stats.starts, layers)
    assert env.stats.waits == 0, f"{env.stats.waits} boundary cycles with a job waiting"
    dut._log.info("cycles a PRB with the output ready: %s",
                  ", ".join(f"L={k} {v:.2f}" for k, v in rates.items()))
    for layers, rate in rates.items():
        assert rate <= max(2 * layers, 12), (
            f"L={layers}: one PRB every {rate:.2f} cycles, target {max(2 * layers, 12)}"
        )


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_reduced_layer_rate(dut):
    """Long back-to-back runs at L = 1, 6, 8 and 16 reach max(2L, 12) cycles a PRB."""
    env = await start_env(dut)
    rates = {}
    for layers in (1, 6, 8, 16):
        env.source.add_random(60, layers)
        await env.run_until_done()
        rates[layers] = prb_interval(env.stats.starts, layers)
    dut._log.info("cycles a PRB: %s", ", ".join(f"L={k} {v:.2f}" for k, v in rates.items()))
    for layers, rate in rates.items():
        assert rate <= max(2 * layers, 12), (
            f"L={layers}: one PRB every {rate:.2f} cycles, target {max(2 * layers, 12)}"
        )


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_weight_writes(dut):
    """A staged beam costs one boundary cycle a PRB, even when requests never stop."""
    env = await start_env(dut)
    env.table.always = True
    for layers in (1, 3, 6, 16):
        env.source.add_random(20, layers)
        await env.run_until_done()
    writes = env.table.writes
    assert max(env.stats.boundary_waits) <= 1, (
        f"a PRB waited {max(env.stats.boundary_waits)} boundary cycles"
    )
    for layers in (6, 16):
        rate = prb_interval(env.stats.starts, layers)
        assert rate <= 2 * layers + 1, f"L={layers}: {rate:.2f} cycles a PRB with a write each"
    env.table.always = False

    # requests at random and jobs that arrive while a request waits
    env.table.rate = 0.4
    env.source.fill_cycles = (1, 30)
    env.source.add_random(150)
    await env.run_until_done()
    dut._log.info("%d writes with requests always high, %d in all, largest wait %d",
                  writes, env.table.writes, max(env.stats.boundary_waits))
    assert writes >= 70, f"only {writes} writes with requests always high"


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_credit_stalls(dut):
    """A held output stops the sequencer only before a last step."""
    env = await start_env(dut)
    env.egress.hold = (20, 120)
    env.egress.stall_rate = 0.5
    for layers in (1, 2, 5, 16, None):
        env.source.add_random(25, layers)
        await env.run_until_done()
    dut._log.info("%d credit stalls over %d jobs, %d boundary waits",
                  env.stats.stalls, env.stats.jobs, env.stats.waits)
    assert env.stats.stalls > 500, "credit stalls were not reached"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_idle_boundaries(dut):
    """With no job, every cycle is a boundary and busy stays low."""
    env = await start_env(dut)
    env.table.rate = 0.2
    await env.idle(200)
    assert env.table.boundaries == 200, f"{env.table.boundaries} boundaries in 200 idle cycles"
    env.source.add_random(3)
    await env.run_until_done()
    before = env.table.boundaries
    await env.idle(50)
    assert env.table.boundaries - before == 50, "idle cycles after jobs were not boundaries"


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_reset_mid_job(dut):
    """A reset drops the job in progress and restores credits and slot order."""
    env = await start_env(dut)
    rng = env.rng
    env.egress.hold = (30, 60)
    for cut in (1, 5, 17, 31, 40, 64, 90, 130):
        env.source.add_random(8)
        for _ in range(cut):
            await env.tick()
        await env.reset(cycles=int(rng.integers(1, 4)))

        # three passes issue on the credits of the reset alone
        env.egress.hold = (200, 200)
        env.source.add_random(1, 1)
        env.source.add_random(1, 2)
        await env.idle(8)
        assert env.credits == 0, f"cut {cut}: {env.credits} credits left after four passes"
        assert env.current is not None and env.current.half == 1, (
            f"cut {cut}: fourth pass did not wait for a credit"
        )
        env.egress.hold = (30, 60)
        await env.run_until_done()
    dut._log.info("%d jobs over resets", env.stats.jobs)
