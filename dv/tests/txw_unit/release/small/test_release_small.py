"""Release unit tests that need a short SFN period (P = 72,960)."""

import pathlib
import sys

import cocotb

# The environment and the common tests live in the parent suite's folder
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from release_env import CLASSES  # noqa: E402
from test_release import (  # noqa: E402, F401
    random_traffic,
    start_env,
    test_back_to_back_64,
    test_drop_versus_send,
    test_edf_across_wrap,
    test_exact_opening,
    test_flush_offsets,
    test_txw3_late_send_first,
)

SMALL_PERIOD = 72_960


@cocotb.test()
async def test_txw1_disabled_beyond_half_period(dut):
    """TXW-1: ENABLE clear for longer than P/2 with requests queued drops them all late."""
    env = await start_env(dut, 21)
    assert env.period == SMALL_PERIOD
    half = env.period // 2
    env.late_send = [False, True, False, True]

    # Windows from 2,000 to 6,000 cycles ahead, SEND and DROP classes alike
    env.enable = False
    now = env.now
    queued = []
    for c in range(CLASSES):
        for k in range(12):
            target = now + 2000 + 300 * k + 17 * c
            queued.append(env.request(c, target - 400, target - 100))
    await env.step(half + 4000)
    assert all(e.outcome == "dropped_late" for e in queued), (
        [(e.ident, e.outcome) for e in queued if e.outcome != "dropped_late"])
    assert not env.presented

    # Each was dropped as its close time passed, never a half period later
    for _, now_at_drop, entry in env.dropped:
        lag = (now_at_drop - entry.close) % env.period
        assert lag <= 2, f"request {entry.ident} dropped {lag} cycles after its close"

    env.enable = True
    await env.step(2000)
    assert not env.presented
    env.report()
    assert env.counts["dropped_late"] == [12, 12, 12, 12]
    assert sum(env.counts["released"]) + sum(env.counts["released_late"]) == 0


@cocotb.test()
async def test_random_across_wrap(dut):
    """Random traffic with every time jump landing shortly before the wrap of now."""
    env = await start_env(dut, 23, now=SMALL_PERIOD - 1500)
    await random_traffic(env, 12000, near_wrap=True)
    env.report()
    assert len(env.presented) > 200
