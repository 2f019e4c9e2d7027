"""Unit tests of the release unit against specification section 5."""

import cocotb

from release_env import CLASSES, ReleaseEnv

SEED_BASE = 7100


def seed_of(offset):
    return (cocotb.RANDOM_SEED or 0) + SEED_BASE + offset


async def start_env(dut, offset, now=1000, locked=True):
    env = ReleaseEnv(dut, seed=seed_of(offset))
    await env.start(now=now, locked=locked)
    await env.step(20)
    return env


async def settle_time(env, now, cycles=20):
    """Moves the time line to `now` by a time jump, which is a flush."""
    env.jump_to = now
    env.flush_next = True
    await env.step(cycles)


# =============================================================================
# Rule 3: exactly at the opening
# =============================================================================


@cocotb.test()
async def test_exact_opening(dut):
    """A lone head rises on TVALID in exactly the cycle now equals its open time."""
    env = await start_env(dut, 1)
    period = env.period
    half = period // 2
    starts = [100, half - 40, half + 7, period - 60, period - 31, period - 25, 3]
    leads = [16, 17, 24, 30, 29, 40, 25]
    for trial, (start, lead) in enumerate(zip(starts, leads)):
        await settle_time(env, start)
        cls = trial % CLASSES
        entry = env.window(cls, open_in=lead + 1, length=50 + trial)
        done = await env.run_until(lambda: entry.shown_at is not None, lead + 40)
        assert done, f"trial {trial}: request never presented"
        shown = [s for s in env.presented if s.entry is entry][0]
        assert shown.now == entry.open, (
            f"trial {trial}: presented at now {shown.now}, open {entry.open}"
        )
        assert shown.tuser == 0
        await env.drain()
    env.report()
    assert env.counts["released"] == [2, 2, 2, 1]


@cocotb.test()
async def test_opening_with_late_window(dut):
    """A one-cycle window goes on time at its open; an empty window goes late."""
    env = await start_env(dut, 2)
    env.late_send = [False, True, False, True]

    single = env.window(0, open_in=30, length=0)
    await env.drain()
    shown = [s for s in env.presented if s.entry is single][0]
    assert shown.now == single.open and shown.tuser == 0

    # Empty window: close 10 cycles before open, sent late by a SEND class
    # exactly at its open, dropped by a DROP class once its close passes
    now = env.now
    empty_send = env.request(1, now + 40, now + 30)
    empty_drop = env.request(2, now + 40, now + 30)
    await env.drain()
    shown = [s for s in env.presented if s.entry is empty_send][0]
    assert shown.now == empty_send.open and shown.tuser == 1
    assert empty_drop.outcome == "dropped_late"
    drop_cycle = [cycle for cycle, _, entry in env.dropped if entry is empty_drop][0]
    assert drop_cycle < shown.cycle
    env.report()


@cocotb.test()
async def test_late_entry_latency(dut):
    """Rule 6: a request whose window is already open leaves within 8 cycles."""
    env = await start_env(dut, 14)
    env.hide_prob = 0.5
    latencies = []
    for trial in range(12):
        entry = env.window(trial % CLASSES, open_in=-int(env.rng.integers(0, 100)), length=300)
        await env.drain()
        latencies.append(entry.shown_at - entry.pushed_at)
    env.report()
    dut._log.info(f"cycles from queue push to presentation: {sorted(set(latencies))}")
    assert max(latencies) <= 8


# =============================================================================
# Rule 5 and TXW-4: back-to-back releases
# =============================================================================


@cocotb.test()
async def test_back_to_back_64(dut):
    """64 requests of one class opening together leave in 64 consecutive cycles."""
    env = await start_env(dut, 3)
    open_time = env.now + 120
    batch = [env.request(2, open_time, open_time + 500) for _ in range(64)]
    await env.drain()
    env.report()
    shown = [s for s in env.presented if s.entry in batch]
    assert [s.entry for s in shown] == batch, "class order broken"
    cycles = [s.cycle for s in shown]
    assert shown[0].now == open_time, f"first presented at {shown[0].now}, open {open_time}"
    assert cycles == list(range(cycles[0], cycles[0] + 64)), f"gaps in {cycles}"
    assert all(s.tuser == 0 for s in shown)
    assert env.counts["released"][2] == 64


@cocotb.test()
async def test_back_to_back_two_classes(dut):
    """Two classes interleaved by close time keep one release a cycle."""
    env = await start_env(dut, 4)
    open_time = env.now + 120
    expected = []
    for k in range(32):
        a = env.request(0, open_time, open_time + 400 + 2 * k + 1)
        b = env.request(1, open_time, open_time + 400 + 2 * k)
        expected += [a, b]
    await env.drain()
    env.report()
    order = sorted(expected, key=lambda e: (e.close, e.cls))
    shown = [s for s in env.presented if s.entry in expected]
    assert [s.entry.ident for s in shown] == [e.ident for e in order]
    cycles = [s.cycle for s in shown]
    assert cycles == list(range(cycles[0], cycles[0] + 64)), f"gaps in {cycles}"
    assert shown[0].now == open_time


# =============================================================================
# Rule 4: earliest deadline across classes
# =============================================================================


def class_batch(env, cls, count, open_advance, close_advance, first, spread):
    """Requests of one class with rising targets and the class's advances."""
    targets = sorted(int(x) for x in env.rng.integers(first, first + spread, size=count))
    return [env.request(cls, t - open_advance, t - close_advance) for t in targets]


@cocotb.test()
async def test_edf_backpressure(dut):
    """Earliest close first across 4 classes with 50% TREADY."""
    env = await start_env(dut, 5)
    env.tready_prob = 0.5
    env.hide_prob = 0.25
    base = env.now + 400
    advances = [(300, 20), (250, 100), (380, 60), (200, 10)]
    batches = []
    for cls, (open_advance, close_advance) in enumerate(advances):
        batches.append(class_batch(env, cls, 40, open_advance, close_advance, base, 700))
    await env.drain(limit=4000)
    env.report()
    for cls, batch in enumerate(batches):
        shown = [s.entry for s in env.presented if s.entry.cls == cls]
        kept = [e for e in batch if e.outcome != "dropped_late"]
        assert shown == kept, f"class {cls} order broken"
    total = sum(env.counts["released"]) + sum(env.counts["released_late"])
    total += sum(env.counts["dropped_late"])
    assert total == 160


@cocotb.test()
async def test_txw3_late_send_first(dut):
    """TXW-3: a late SEND head closed at 990 ranks before 64 on-time heads at now 1,000."""
    env = await start_env(dut, 6, now=0, locked=False)
    env.late_send = [True, False, False, False]
    env.tready_prob = 0.5
    late = env.request(0, 900, 990)
    second = env.request(0, 900, 1100)
    on_time = [env.request(1, 900, 2000 + k) for k in range(64)]
    await env.step(80)
    assert not env.presented and not env.dropped

    # Lock with the time loaded so that the first decision falls at now 1,000
    env.jump_to = 995
    env.locked = True
    await env.drain(limit=1000)
    env.report()
    first, following = env.presented[0], env.presented[1]
    assert first.entry is late and first.tuser == 1, "late SEND head did not go first"
    assert following.entry is second and following.tuser == 0, (
        "class 0's next request did not rank before the class 1 heads"
    )
    assert [s.entry for s in env.presented[2:]] == on_time
    assert env.counts["released_late"] == [1, 0, 0, 0]
    assert env.counts["released"] == [1, 64, 0, 0]


@cocotb.test()
async def test_edf_across_wrap(dut):
    """Close order across the wrap of now from P - 1 to 0, ties to the lower class."""
    env = await start_env(dut, 13, now=0, locked=False)
    period = env.period
    heads = [
        env.request(0, period - 50, 10),
        env.request(1, period - 50, period - 5),
        env.request(2, period - 50, period - 5),
        env.request(3, period - 50, 0),
    ]
    await env.step(10)
    env.jump_to = period - 30
    env.locked = True
    await env.drain()
    env.report()
    assert [s.entry for s in env.presented] == [heads[1], heads[2], heads[3], heads[0]]
    assert all(s.tuser == 0 for s in env.presented)


@cocotb.test()
async def test_cyclic_close_order(dut):
    """Close times spread over more than P/2 form a cycle; the stream still moves."""
    env = await start_env(dut, 12, now=0, locked=False)
    env.late_send = [True, True, True, False]
    env.strict_order = False
    period = env.period
    now = 5000
    late = env.request(0, now - 2 * period // 5 - 100, now - 2 * period // 5)
    near = env.request(1, now - 10, now + period // 20)
    far = env.request(2, now - 10, now + 9 * period // 20)
    t = env.times
    assert t.earlier(late.close, near.close) and t.earlier(near.close, far.close)
    assert t.earlier(far.close, late.close)
    await env.step(10)
    env.jump_to = now - 4
    env.locked = True
    await env.step(12)
    assert [s.entry for s in env.presented] == [late, near, far]
    cycles = [s.cycle for s in env.presented]
    assert cycles == list(range(cycles[0], cycles[0] + 3))
    env.report()


# =============================================================================
# Late policies
# =============================================================================


@cocotb.test()
async def test_drop_versus_send(dut):
    """Late heads: DROP classes drop, SEND classes send with TUSER 1."""
    env = await start_env(dut, 7)
    env.late_send = [False, True, True, False]

    # Late on arrival, each followed by an on-time request of its class
    now = env.now
    late = [env.request(c, now - 200, now - 5) for c in range(CLASSES)]
    fresh = [env.request(c, now + 30, now + 300) for c in range(CLASSES)]
    await env.drain()
    for c in range(CLASSES):
        expected = "released_late" if env.late_send[c] else "dropped_late"
        assert late[c].outcome == expected, f"class {c}: {late[c].outcome}"
        assert fresh[c].outcome == "released"

    # Windows that close while the stream is held by TREADY low
    env.tready_prob = 0.0
    now = env.now
    blocker = env.request(3, now + 20, now + 1000)
    short_drop = env.request(0, now + 25, now + 60)
    short_send = env.request(1, now + 25, now + 60)
    await env.step(150)
    env.tready_prob = 1.0
    await env.drain()
    assert blocker.outcome == "released"
    assert short_drop.outcome == "dropped_late"
    assert short_send.outcome == "released_late"
    env.report()
    assert env.counts["dropped_late"] == [2, 0, 0, 1]
    assert env.counts["released_late"] == [0, 2, 1, 0]
    assert env.counts["released"] == [1, 1, 1, 2]


# =============================================================================
# TXW-5: flush around a release
# =============================================================================


async def flush_trial(env, offset, held, jump):
    """Two requests of one class opening at X, flush in the cycle now = X + offset.

    With TREADY high the first is presented at X and the second at X + 1.
    With `held`, TREADY is low from X - 5 to X + 10, so the first is presented
    at X and taken at X + 11, and the second is presented at X + 12.
    """
    t = env.times
    cls = (offset + 8) % CLASSES
    open_time = env.now + 40
    first = env.request(cls, open_time, open_time + 200)
    second = env.request(cls, open_time, open_time + 200)
    flush_now = t.add(open_time, offset)
    while True:
        coming = t.add(env.now, 1)
        if held:
            stalled = t.reached(open_time - 5, coming) and not t.reached(open_time + 11, coming)
            env.tready_prob = 0.0 if stalled else 1.0
        if coming == flush_now:
            env.flush_next = True
            if jump:
                env.jump_to = env.now + 20_000
            await env.step()
            break
        await env.step()
    env.tready_prob = 1.0
    await env.drain()
    second_shown_at = open_time + (12 if held else 1)
    expect_first = "flushed" if offset < 0 else "released"
    expect_second = "flushed" if offset < second_shown_at - open_time else "released"
    assert first.outcome == expect_first, (
        f"offset {offset} held {held} jump {jump}: first {first.outcome}")
    assert second.outcome == expect_second, (
        f"offset {offset} held {held} jump {jump}: second {second.outcome}")
    await env.step(20)


@cocotb.test()
async def test_flush_offsets(dut):
    """TXW-5: FLUSH in every cycle offset around a release; counts balance exactly."""
    env = await start_env(dut, 8)
    trials = 0
    for held in (False, True):
        for offset in range(-4, 15 if held else 5):
            await flush_trial(env, offset, held, jump=False)
            trials += 1
    for offset in (-2, -1, 0, 1, 2):
        await flush_trial(env, offset, False, jump=True)
        trials += 1
    env.report()
    total = 0
    for kind in ("released", "released_late", "dropped_late", "flushed"):
        total += sum(env.counts[kind])
    assert total == 2 * trials
    assert sum(env.counts["released_late"]) == 0
    assert sum(env.counts["dropped_late"]) == 0


# =============================================================================
# Spec 5.4: enable
# =============================================================================


@cocotb.test()
async def test_enable_toggles(dut):
    """ENABLE set presents within 4 cycles; cleared, nothing new after its effect cycle."""
    env = await start_env(dut, 9)
    env.late_send = [True, True, False, False]

    # Set: a waiting eligible head goes within 4 cycles of the effect cycle
    env.enable = False
    entry = env.window(1, open_in=10, length=400)
    await env.step(60)
    assert entry.shown_at is None
    env.enable = True
    await env.step()
    effect = env.cycle
    await env.step(6)
    assert entry.shown_at is not None and entry.shown_at <= effect + 3, (
        f"presented at {entry.shown_at}, effect cycle {effect}")
    dut._log.info(f"first presentation {entry.shown_at - effect} cycles after the effect cycle")

    # Clear in the middle of a back-to-back run
    open_time = env.now + 60
    batch = [env.request(2, open_time, open_time + 600) for _ in range(40)]
    await env.run_until(lambda: sum(1 for e in batch if e.shown_at is not None) >= 10, 400)
    env.enable = False
    await env.step()
    effect = env.cycle
    await env.step(40)
    shown = [e.shown_at for e in batch if e.shown_at is not None]
    assert max(shown) <= effect, f"presented at {max(shown)} after effect cycle {effect}"
    env.enable = True
    await env.drain()
    assert all(e.outcome == "released" for e in batch)

    # Cleared while heads close: every late one is dropped, SEND or not
    env.enable = False
    now = env.now
    closing = [env.request(c, now + 10, now + 40) for c in range(CLASSES)]
    await env.step(120)
    assert all(e.outcome == "dropped_late" for e in closing)
    env.enable = True

    # Random toggles under traffic
    env.tready_prob = 0.7
    now = env.now
    for c in range(CLASSES):
        class_batch(env, c, 30, 200, 20 + 30 * c, now + 250, 1500)
    for _ in range(1800):
        if env.rng.random() < 0.02:
            env.enable = not env.enable
        await env.step()
    env.enable = True
    env.tready_prob = 1.0
    await env.drain(limit=3000)
    env.report()


# =============================================================================
# Lock and time jumps
# =============================================================================


@cocotb.test()
async def test_lock_and_resync(dut):
    """Nothing moves while unlocked; a resync flush removes queued requests."""
    env = await start_env(dut, 10)
    now = env.now
    queued = [env.request(c, now + 100, now + 400) for c in range(CLASSES)]
    await env.step(30)

    # Resync: flush and LOCKED clear in the effect cycle
    env.flush_next = True
    env.locked = False
    await env.step()
    await env.step(200)
    assert all(e.outcome == "flushed" for e in queued)

    # Requests held while unlocked stay put
    now = env.now
    waiting = [env.request(c, now + 5, now + 30000) for c in range(CLASSES)]
    await env.step(100)
    assert all(e.outcome is None for e in waiting) and not env.presented

    # Lock again with a loaded time: every head is open, they leave in order
    env.jump_to = now + 10_000
    env.locked = True
    await env.drain()
    assert [s.entry for s in env.presented] == sorted(waiting, key=lambda e: (e.close, e.cls))
    env.report()


# =============================================================================
# Random traffic
# =============================================================================


async def random_traffic(env, cycles, flushes=True, near_wrap=False):
    """Requests in target order per class, some already late, with random
    backpressure, held-back next entries, enable and policy changes, flushes
    and time jumps."""
    t = env.times
    rng = env.rng
    env.late_send = [bool(x) for x in rng.integers(0, 2, size=CLASSES)]
    advances = [(int(rng.integers(50, 400)), int(rng.integers(0, 120))) for _ in range(CLASSES)]
    last_target = [env.now] * CLASSES
    for _ in range(cycles):
        if rng.random() < 0.05:
            env.tready_prob = float(rng.choice([0.2, 0.5, 0.9, 1.0]))
        if rng.random() < 0.01:
            env.hide_prob = float(rng.choice([0.0, 0.3, 0.8]))
        if rng.random() < 0.004:
            env.enable = not env.enable
        if rng.random() < 0.002:
            env.late_send[int(rng.integers(0, CLASSES))] ^= True
        if flushes and rng.random() < 0.002 and env.cycle > 8:
            env.flush_next = True
            if near_wrap:
                env.jump_to = env.period - int(rng.integers(0, 1500))
            elif rng.random() < 0.5:
                env.jump_to = env.now + int(rng.integers(1000, 100_000))
            last_target = [env.now] * CLASSES
        if len(env.pushes) < 4 and rng.random() < 0.5:
            cls = int(rng.integers(0, CLASSES))
            base = last_target[cls]
            behind = (env.now - base) % env.period
            if 150 < behind < env.period // 2:
                base = t.add(env.now, -int(rng.integers(0, 150)))
            target = t.add(base, int(rng.integers(0, 60)))
            if (target - env.now) % env.period < 700 or t.reached(target, env.now):
                last_target[cls] = target
                open_advance, close_advance = advances[cls]
                env.request(cls, target - open_advance, target - close_advance)
        await env.step()
    env.enable = True
    env.tready_prob = 1.0
    await env.drain(limit=5000)


@cocotb.test()
async def test_random_never_early(dut):
    """Random traffic: never early, late flag, order, drops and counts per spec 5."""
    env = await start_env(dut, 11)
    await random_traffic(env, 6000)
    env.report()
    assert len(env.presented) > 200
    assert sum(env.counts["dropped_late"]) > 0
    assert sum(env.counts["released_late"]) > 0
    assert sum(env.counts["flushed"]) > 0


# =============================================================================
# Heads held across the middle of the period
# =============================================================================


@cocotb.test()
async def test_heads_across_half_period(dut):
    """Heads that wait while now passes P/2 keep their windows: a head whose
    window opens after P/2 and an on-time head behind a held beat are neither
    dropped nor flagged late, and each goes on time."""
    env = await start_env(dut, 15)
    half = env.period // 2
    for lead in (20, 35):
        await settle_time(env, half - lead - 20)
        env.tready_prob = 0.0

        # Class 1 is presented first and held, class 3 waits behind it, and
        # class 0 waits for a window that opens after P/2
        now = env.now
        held = env.request(1, now - 20, half + 50)
        blocked = env.request(3, now - 10, half + 300)
        waiting = [env.request(0, half + 100, half + 200) for _ in range(2)]
        passed = await env.run_until(lambda: env.now == half + 20, lead + 100)
        assert passed, f"lead {lead}: now {env.now} never reached P/2 + 20"
        assert held.shown_at is not None and blocked.outcome is None, (
            f"lead {lead}: held shown {held.shown_at}, blocked {blocked.outcome}"
        )
        assert [entry.outcome for entry in waiting] == [None, None], (
            f"lead {lead}: waiting heads {[entry.outcome for entry in waiting]}"
        )

        env.tready_prob = 1.0
        await env.drain()
        outcomes = [entry.outcome for entry in [held, blocked] + waiting]
        assert outcomes == ["released"] * 4, f"lead {lead}: outcomes {outcomes}"
        shown = [s.now for s in env.presented if s.entry in waiting]
        assert shown == [half + 100, half + 101], f"lead {lead}: waiting heads shown at {shown}"
    env.report()
    assert all(s.tuser == 0 for s in env.presented)
    assert env.counts["released"] == [4, 2, 0, 2]
