"""Unit tests of the scheduler's class queue against a deque."""

from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_NS = 10
DEPTH = 64
ENTRY_BITS = 192
VISIBLE_WITHIN = 3
WATCHDOG_CYCLES = 200_000


# =============================================================================
# Testbench environment
# =============================================================================


class QueueEnv:
    """Drives one cycle at a time and checks every output against a deque."""

    def __init__(self, dut):
        self.dut = dut
        self.rng = np.random.default_rng(cocotb.RANDOM_SEED)
        self.cycle = 0
        self.serial = 0
        self.model = deque()
        self.flush_windows = []
        self.stats = dict.fromkeys(
            ("pushes", "pops", "flushes", "full_blocked", "empty_blocked", "push_pop"), 0
        )
        self.latencies = []
        self.arrivals = {}
        self.ahead = {}

    def new_entry(self):
        self.serial += 1
        noise = int.from_bytes(self.rng.bytes(ENTRY_BITS // 8), "little")
        return (noise & ~0xFFFF) | (self.serial & 0xFFFF)

    def idle_inputs(self):
        dut = self.dut
        dut.push.value = 0
        dut.push_entry.value = 0
        dut.pop.value = 0
        dut.flush.value = 0

    async def start(self):
        dut = self.dut
        # reset before the first clock edge, since flops start random
        dut.rst_n.value = 0
        dut.clk.value = 0
        self.idle_inputs()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def reset(self, cycles=3):
        """Resets the queue between two cycles of traffic."""
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await ReadOnly()
            assert int(dut.head_valid.value) == 0, "head_valid high in reset"
            assert int(dut.next_valid.value) == 0, "next_valid high in reset"
            assert int(dut.level.value) == 0, "level not zero in reset"
            assert int(dut.full.value) == 0, "full high in reset"
            assert int(dut.flushed.value) == 0, "flushed count in reset"
            await FallingEdge(dut.clk)
        self.model.clear()
        self.flush_windows.clear()
        self.arrivals.clear()
        self.ahead.clear()
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    # -- one cycle -------------------------------------------------------------

    async def step(self, push=False, pop=False, flush=False):
        """Runs one cycle from a falling edge to the next; returns what was done."""
        dut = self.dut
        self.cycle += 1
        if self.cycle > WATCHDOG_CYCLES:
            raise AssertionError("watchdog: simulation ran too long")

        # requests follow the contract of the intake and the release
        is_full = int(dut.full.value) == 1
        has_head = int(dut.head_valid.value) == 1
        do_push = push and not is_full and not flush
        do_pop = pop and has_head and not flush
        self.stats["full_blocked"] += int(push and is_full and not flush)
        self.stats["empty_blocked"] += int(pop and not has_head and not flush)
        self.stats["push_pop"] += int(do_push and do_pop)

        entry = self.new_entry() if do_push else 0
        dut.push.value = int(do_push)
        dut.push_entry.value = entry
        dut.pop.value = int(do_pop)
        dut.flush.value = int(flush)

        if flush:
            self.flush_windows.append([len(self.model), self.cycle, 0, 0])
        await ReadOnly()
        self.check()

        await RisingEdge(dut.clk)
        if flush:
            self.model.clear()
            self.stats["flushes"] += 1
        else:
            if do_pop:
                self.model.popleft()
                self.stats["pops"] += 1
            if do_push:
                self.ahead[entry] = len(self.model)
                self.model.append((entry, self.cycle))
                self.stats["pushes"] += 1
        await FallingEdge(dut.clk)
        return do_push, do_pop

    def check(self):
        dut = self.dut
        cycle = self.cycle
        size = len(self.model)
        level = int(dut.level.value)
        assert level == size, f"cycle {cycle}: level {level}, model holds {size}"
        assert int(dut.full.value) == int(size == DEPTH), f"cycle {cycle}: full flag wrong"

        head_valid = int(dut.head_valid.value)
        next_valid = int(dut.next_valid.value)
        if head_valid:
            assert size >= 1, f"cycle {cycle}: head valid in an empty queue"
            head = int(dut.head.value)
            assert head == self.model[0][0], (
                f"cycle {cycle}: head {head:#x}, expected {self.model[0][0]:#x}"
            )
        if next_valid:
            assert head_valid, f"cycle {cycle}: next valid without a head"
            assert size >= 2, f"cycle {cycle}: next valid with {size} held"
            entry = int(dut.next_entry.value)
            assert entry == self.model[1][0], (
                f"cycle {cycle}: next {entry:#x}, expected {self.model[1][0]:#x}"
            )

        # head and next show within VISIBLE_WITHIN cycles of their push
        for position, valid in ((0, head_valid), (1, next_valid)):
            if size > position:
                entry, pushed = self.model[position]
                if valid and entry not in self.arrivals:
                    self.arrivals[entry] = cycle - pushed
                    if self.ahead.pop(entry, DEPTH) < 2:
                        self.latencies.append(cycle - pushed)
                assert valid or cycle - pushed < VISIBLE_WITHIN, (
                    f"cycle {cycle}: entry {position} pushed in cycle {pushed} not shown"
                )

        # every flush reports its count once, in its own cycle or the next
        value = int(dut.flushed.value)
        for window in self.flush_windows:
            if cycle <= window[1] + 1:
                window[2] += value
                window[3] += int(value != 0)
                value = 0
                break
        assert value == 0, f"cycle {cycle}: flushed count {value} outside a flush"
        for window in list(self.flush_windows):
            if cycle >= window[1] + 1:
                count, start, seen, pulses = window
                assert seen == count, (
                    f"flush in cycle {start}: reported {seen}, queue held {count}"
                )
                assert pulses <= 1, f"flush in cycle {start}: count split over {pulses} cycles"
                self.flush_windows.remove(window)

    async def settle(self, cycles=4):
        for _ in range(cycles):
            await self.step()

    async def fill(self, count):
        while len(self.model) < count:
            await self.step(push=True)

    async def drain(self):
        while self.model:
            await self.step(pop=True)


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def test_random_traffic(dut):
    """Random push, pop and flush in phases that reach full and empty."""
    env = QueueEnv(dut)
    await env.start()
    rng = env.rng
    phases = [
        (0.9, 0.2, 0.0),
        (0.5, 0.5, 0.002),
        (0.2, 0.9, 0.0),
        (0.95, 0.6, 0.0),
        (0.7, 0.7, 0.01),
        (1.0, 1.0, 0.0),
        (0.6, 0.95, 0.0),
        (0.95, 0.05, 0.005),
        (0.3, 0.3, 0.02),
    ]
    full_cycles = empty_cycles = 0
    for _ in range(3):
        for push_rate, pop_rate, flush_rate in phases:
            for _ in range(700):
                flush = rng.random() < flush_rate
                await env.step(
                    push=rng.random() < push_rate, pop=rng.random() < pop_rate, flush=flush
                )
                full_cycles += int(len(env.model) == DEPTH)
                empty_cycles += int(len(env.model) == 0)
    await env.drain()
    await env.settle()
    dut._log.info(
        "stats %s, cycles full %d, empty %d, push to shown with under two ahead %s",
        env.stats, full_cycles, empty_cycles, sorted(set(env.latencies)),
    )
    assert env.stats["full_blocked"] > 100, "traffic never pushed against a full queue"
    assert env.stats["empty_blocked"] > 100, "traffic never popped an empty queue"
    assert env.stats["flushes"] > 10, "too few flushes"
    assert env.stats["push_pop"] > 1000, "too few cycles with push and pop together"


@cocotb.test()
async def test_back_to_back_pops(dut):
    """A full queue empties in 64 consecutive pops, with and without pushes."""
    env = QueueEnv(dut)
    await env.start()

    await env.fill(DEPTH)
    assert int(dut.full.value) == 1, "queue not full after 64 pushes"
    popped = 0
    for _ in range(DEPTH):
        _, did_pop = await env.step(pop=True)
        popped += int(did_pop)
    assert popped == DEPTH, f"only {popped} of {DEPTH} pops in {DEPTH} cycles"
    assert not env.model, "queue not empty after draining"

    # pushes refill while every cycle pops, so entries stream through the RAM
    await env.fill(DEPTH)
    popped = 0
    for _ in range(4 * DEPTH):
        _, did_pop = await env.step(push=True, pop=True)
        popped += int(did_pop)
    assert popped == 4 * DEPTH, f"only {popped} of {4 * DEPTH} pops while streaming"

    # from half full, two pops a cycle would be needed to stall, so none may miss
    await env.drain()
    await env.fill(DEPTH // 2)
    popped = 0
    for _ in range(DEPTH // 2):
        _, did_pop = await env.step(pop=True)
        popped += int(did_pop)
    assert popped == DEPTH // 2, "pops missed from a half-full queue"
    await env.settle()


@cocotb.test()
async def test_push_then_pop(dut):
    """An entry pushed behind a few others is popped as soon as it shows."""
    env = QueueEnv(dut)
    await env.start()
    rng = env.rng
    waits = {}
    for held in (0, 1, 2, 3, 4, 5, 8):
        for _ in range(20):
            await env.fill(held)
            await env.step(push=True)
            pushed = env.cycle
            target = env.model[-1][0]
            while True:
                assert env.cycle - pushed < DEPTH + 8, "entry never left the queue"
                head = env.model[0][0]
                _, did_pop = await env.step(pop=True)
                if did_pop and head == target:
                    break
            waits.setdefault(held, set()).add(env.cycle - pushed)
            for _ in range(int(rng.integers(0, 3))):
                await env.step()

    # entries pushed while the queue drains through the RAM
    await env.fill(DEPTH)
    for _ in range(3 * DEPTH):
        await env.step(push=bool(rng.random() < 0.5), pop=True)
    await env.drain()
    await env.settle()
    dut._log.info("push to pop cycles by entries held ahead %s", waits)
    dut._log.info(
        "push to shown with under two ahead %s", sorted(set(env.latencies))
    )
    assert waits[0] == {1}, f"push into an empty queue popped after {waits[0]} cycles"
    for held, seen in waits.items():
        assert max(seen) <= VISIBLE_WITHIN + held, (
            f"{held} entries ahead: popped after {max(seen)} cycles"
        )


@cocotb.test()
async def test_flush_counts(dut):
    """Flushes at many levels report the count held and leave the queue empty."""
    env = QueueEnv(dut)
    await env.start()
    rng = env.rng
    for level in (0, 1, 2, 3, 4, 5, 6, 17, 62, 63, 64):
        await env.fill(level)
        await env.step(flush=True)
        assert int(dut.level.value) == 0, "level not zero after a flush"
        await env.step(push=True)
        await env.step(push=True, pop=True)
        await env.step(flush=True)
        await env.step(flush=True)
        await env.settle()

    # flush while RAM reads are in flight and pops stream out
    for _ in range(40):
        await env.fill(int(rng.integers(4, DEPTH + 1)))
        for _ in range(int(rng.integers(0, 6))):
            await env.step(push=True, pop=True)
        await env.step(flush=True)
        for _ in range(int(rng.integers(0, 4))):
            await env.step(push=True)
        await env.step(flush=bool(rng.random() < 0.5))
        await env.drain()
    await env.settle()
    assert env.stats["flushes"] > 60, "too few flushes"


@cocotb.test()
async def test_reset_mid_operation(dut):
    """Reset in mid-traffic empties the queue, which then works as new."""
    env = QueueEnv(dut)
    await env.start()
    rng = env.rng
    for round_index in range(6):
        target = int(rng.integers(3, DEPTH + 1))
        while len(env.model) < target:
            await env.step(push=True, pop=bool(rng.random() < 0.3))
        for _ in range(int(rng.integers(0, 5))):
            await env.step(push=bool(rng.random() < 0.5), pop=True)
        if round_index % 2:
            await env.step(flush=True)
        await env.reset(cycles=int(rng.integers(1, 4)))
        for _ in range(300):
            await env.step(push=bool(rng.random() < 0.6), pop=bool(rng.random() < 0.5))
    await env.drain()
    await env.settle()
