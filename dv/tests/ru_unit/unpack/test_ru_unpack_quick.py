# =============================================================================
# test_ru_unpack_quick.py : short unpack tests with tight cycle limits
# =============================================================================

import cocotb

from test_ru_unpack import ERROR_KINDS, ERRORS, check_latency, start_env

# Cycles a phase may take to send its beats and again to drain its items.
# A phase of 24 packets of at most 12 PRBs needs well under 1,500 cycles at
# one item every two cycles, even with credits returned 12 cycles late.
PHASE_LIMIT = 4000


# =============================================================================
# Tests
# =============================================================================


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_quick_traffic(dut):
    """Sections of every method at full rate, then with input gaps, flushes,
    empty beats and late credits."""
    env = await start_env(dut)
    phases = [
        # valid rate, flush, empty beats, credit delay
        (1.0, 0.0, 0.0, (1, 1)),
        (0.5, 0.3, 0.1, (1, 12)),
        (0.9, 0.6, 0.0, (1, 4)),
    ]
    for valid, flush, empty, delay in phases:
        env.valid_rate = valid
        env.credit_delay = delay
        env.send_packets(24, flush=flush, empty=empty)
        await env.drain(limit=PHASE_LIMIT)
    dut._log.info("%s", dict(env.totals))
    assert env.totals["items"] > 0, "no item came out"
    check_latency(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_quick_errors(dut):
    """One packet of every error kind of Section 3.5, each followed by a
    good packet."""
    env = await start_env(dut)
    env.valid_rate = 0.8
    env.credit_delay = (1, 8)
    for kind in ERROR_KINDS:
        env.send(env.traffic.error_packet(kind, 0.2))
        env.send_packets(1, flush=0.2)
    await env.drain(limit=PHASE_LIMIT)
    dut._log.info("%s", dict(env.totals))
    for name in ERRORS:
        assert env.totals[name] > 0, f"no case of {name}"
    check_latency(env)
