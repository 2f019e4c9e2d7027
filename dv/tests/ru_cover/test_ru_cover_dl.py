# =============================================================================
# test_ru_cover_dl.py : downlink packet ends and counter clears
# =============================================================================

import cocotb
import numpy as np

from model.ru_dl_model import record_bytes
from tb.ru_dl_env import RuDlEnv, watchdog


def bfp8_record(rng):
    return record_bytes(1, int(rng.integers(0, 10)), [int(v) for v in rng.integers(0, 256, 24)])


def pass_record(rng):
    return record_bytes(0, 0, [int(v) for v in rng.integers(0, 65536, 24)])


# =============================================================================
# Packet end after the last record
# =============================================================================

@cocotb.test(**watchdog(6_000))
async def test_long_after_tail(dut):
    """The section's last record ends a beat without TLAST, and the packet
    end comes some cycles later: kept bytes in that beat make the packet
    long, an empty beat with TLAST ends it as normal, and kept bytes spread
    over several beats are discarded through TLAST."""
    env = RuDlEnv(dut, seed=71, max_cycles=6_000, backpressure=0.3)
    await env.start()
    rng = np.random.default_rng(71)
    longs = 0
    for case in range(24):
        kind = case % 3
        count = 1 + case % 2
        data = env.hand_packet(case % 16, [bfp8_record(rng) for _ in range(count)], 9)
        size = len(data)
        section_cuts = [32, size - 32] if size > 32 else [size]
        if kind == 0:
            extra = bytes(int(v) for v in rng.integers(0, 256, int(rng.integers(1, 33))))
            cuts = section_cuts + [len(extra)]
        elif kind == 1:
            extra = b""
            cuts = section_cuts + [0]
        else:
            extra = bytes(int(v) for v in rng.integers(0, 256, int(rng.integers(33, 90))))
            cuts = section_cuts
        beats = env.beats_of(data + extra, cuts)
        beats[len(section_cuts)].gap = 4 + case
        env.send(beats)
        longs += kind != 1
        env.send(env.hand_packet(int(rng.integers(0, 16)), [pass_record(rng)]), gaps=0.2)
    await env.drain()
    model = await env.finish(log=dut._log)
    errors = [packet.error for packet in model.packets]
    assert errors.count("dl_long") == longs, f"model errors {errors}"
    assert errors.count(None) == len(errors) - longs


# =============================================================================
# STATS_CLEAR at a section end
# =============================================================================

@cocotb.test(**watchdog(6_000))
async def test_stats_clear_at_section_end(dut):
    """Eight one-PRB sections wait behind a held output, so that every record
    is expanded and counted before the output runs. STATS_CLEAR is written
    as the output drains at one beat a cycle, at four offsets from the
    release: a section end taken in the access cycle of the write is
    cleared with the counters before it, and every later one is counted."""
    env = RuDlEnv(dut, seed=72, max_cycles=6_000)
    await env.start()
    rng = np.random.default_rng(72)
    met = 0
    errors = []
    for offset in range(4):
        env.out.hold = True
        for stream in range(8):
            env.send(env.hand_packet(stream, [pass_record(rng)]))
        await env.wait_for(lambda: env.pkt.empty, 500, "the eight packets")
        await env.cycles(80)
        release = env.cycle
        env.out.hold = False
        await env.cycles(offset)
        clear = await env.stats_clear()
        ends = [beat.cycle for beat in env.outputs() if beat.tlast and beat.cycle > release]
        met += clear.cycle in ends
        await env.drain()
        found, read = await env.check_registers(env.model())
        errors += [f"offset {offset}: {text}" for text in found]
        dut._log.info(f"offset {offset}: clear in cycle {clear.cycle}, section ends {ends}, "
                      f"DL_SECTIONS {read['dl_sections']}")
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)
    assert met, "no STATS_CLEAR write met a section end in its access cycle"
