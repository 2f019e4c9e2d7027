# =============================================================================
# test_ru_dl_errors.py : packet errors, sequence gaps, enable and reset
# =============================================================================

import cocotb
import numpy as np

from model.ru_dl_model import CTRL, METHOD_MOD, STATUS, ctrl_reset, record_bytes
from tb.ru_dl_env import ENABLE_SLACK, PktBeat
from ru_dl_common import (UNDEFINED_HEADERS, VALID_HEADERS, mixed_packet, random_record,
                          start, watchdog)

TKEEP_BROKEN = (0x0000_0002, 0xFFFF_FFFE, 0x8000_0000, 0x0000_FF0F, 0x0000_0005,
                0x7FFF_FFFD, 0xFFFF_0000)


def good(env, rng):
    return mixed_packet(env, rng, int(rng.integers(1, 4)))


def records(rng, count):
    return [random_record(rng, *VALID_HEADERS[int(rng.integers(0, len(VALID_HEADERS)))])
            for _ in range(count)]


def passthrough(rng, count):
    return [record_bytes(0, 0, [int(v) for v in rng.integers(0, 65536, 24)])
            for _ in range(count)]


def packet_errors(model):
    return [packet.error for packet in model.packets]


# =============================================================================
# Headers and records
# =============================================================================

@cocotb.test(**watchdog(6_000))
async def test_bad_headers(dut):
    """prb_count 0, start_prb + prb_count over 273, headers cut short and a
    packet with no byte, each between good packets."""
    env = await start(dut, 6_000, seed=21)
    rng = np.random.default_rng(21)
    for case in range(24):
        env.send(good(env, rng), gaps=0.2)
        kind = case % 4
        seq = int(rng.integers(0, 1024))
        if kind == 0:
            data = env.hand_packet(case % 16, records(rng, 3), 5, start_prb=10, seq=seq,
                                   count=0)
        elif kind == 1:
            start_prb = int(rng.integers(1, 273))
            data = env.hand_packet(case % 16, records(rng, 2), 5, start_prb=start_prb,
                                   seq=seq, count=274 - start_prb + int(rng.integers(0, 3)))
        elif kind == 2:
            data = env.hand_packet(case % 16, [], seq=seq, count=1)[:int(rng.integers(1, 6))]
        else:
            data = b""
        env.send(data, gaps=0.2)
    env.send(env.hand_packet(0, records(rng, 1), start_prb=272))
    await env.drain()
    model = await env.finish(log=dut._log)
    assert packet_errors(model).count("dl_bad_header") == 24


@cocotb.test(**watchdog(14_000))
async def test_undefined_records(dut):
    """Every undefined header byte, and modulation with step 0, at the first
    or a later record of a section, followed by bytes that are discarded."""
    env = await start(dut, 14_000, seed=22)
    rng = np.random.default_rng(22)
    cases = [(header, 100) for header in UNDEFINED_HEADERS]
    cases += [((METHOD_MOD << 4) | k, 0) for k in range(1, 6)]
    for number, (header, step) in enumerate(cases):
        before = records(rng, int(rng.integers(0, 3)))
        tail = bytes([header]) + bytes(int(v) for v in rng.integers(0, 256,
                                                                   int(rng.integers(0, 60))))
        count = len(before) + 1 + int(rng.integers(0, 3))
        if step == 0:
            before = [r for r in before if r[0] >> 4 != METHOD_MOD]
            count = len(before) + 2
        env.send(env.hand_packet(number % 16, before + [tail], step, count=count), gaps=0.2)
        if number % 4 == 3:
            env.send(good(env, rng), gaps=0.2)
    await env.drain(limit=14_000)
    model = await env.finish(log=dut._log)
    assert packet_errors(model).count("dl_bad_record") == len(cases)


# =============================================================================
# Packet length
# =============================================================================

@cocotb.test(**watchdog(8_000))
async def test_short_packets(dut):
    """TLAST right after the header, on a record's header byte, inside a
    record and at a record boundary, on full and partial beats."""
    env = await start(dut, 8_000, seed=23)
    rng = np.random.default_rng(23)
    for case in range(32):
        stream = case % 16
        data = env.hand_packet(stream, records(rng, 4), 321)
        sizes = []
        offset = 6
        for _ in range(4):
            sizes.append(offset)
            offset += 1 + 3 * {0: 16, 1: 8, 2: 9, 3: 12, 4: 14, 5: 8, 6: 10,
                               7: data[offset] & 0xF}[data[offset] >> 4]
        kind = case % 4
        if kind == 0:
            end = 6
        elif kind == 1:
            end = sizes[int(rng.integers(0, 4))] + 1
        elif kind == 2:
            end = int(rng.integers(7, len(data) - 1))
        else:
            end = sizes[int(rng.integers(1, 4))]
        cuts = env.random_cuts(data[:end], 0.3) if case % 3 == 0 else None
        env.send(data[:end], cuts, gaps=0.2)
        env.send(good(env, rng), gaps=0.2)
    await env.drain()
    model = await env.finish(log=dut._log)
    assert packet_errors(model).count("dl_short") == 32


@cocotb.test(**watchdog(8_000))
async def test_long_packets(dut):
    """Kept bytes after the last record, in its beat or in later beats, and
    a complete packet closed by an empty beat, which is not long."""
    env = await start(dut, 8_000, seed=24)
    rng = np.random.default_rng(24)
    for case in range(24):
        data = env.hand_packet(case % 16, records(rng, int(rng.integers(1, 4))), 99)
        if case % 6 == 5:
            env.send(data, [32] * (len(data) // 32) + [len(data) % 32, 0], gaps=0.2)
        else:
            extra = bytes(int(v) for v in rng.integers(0, 256, int(rng.integers(1, 80))))
            env.send(data + extra, gaps=0.2)
        env.send(good(env, rng), gaps=0.2)
    await env.drain()
    model = await env.finish(log=dut._log)
    assert packet_errors(model).count("dl_long") == 20


@cocotb.test(**watchdog(8_000))
async def test_tkeep_not_contiguous(dut):
    """A beat with TKEEP not contiguous on the first beat, after part of the
    header, among the records, after the last record, with TLAST on it or
    later, and after another error, which alone counts."""
    env = await start(dut, 8_000, seed=25)
    rng = np.random.default_rng(25)
    for case in range(28):
        kind = case % 7
        broken = TKEEP_BROKEN[case % len(TKEEP_BROKEN)]
        data = env.hand_packet(case % 16, passthrough(rng, 3), 77)
        cuts = [3] if kind == 1 else None
        beats = env.beats_of(data, cuts, gaps=0.2)
        if kind == 0:
            index = 0
        elif kind == 1:
            index = 1
        elif kind in (2, 3):
            index = int(rng.integers(1, len(beats) - 1))
        elif kind == 4:
            beats[-1].tlast = 0
            beats.append(PktBeat(int(rng.integers(0, 1 << 62)), 0, 1))
            index = len(beats) - 1
        elif kind == 5:
            extra = env.beats_of(data + bytes(5))
            beats = extra
            beats[-1].tlast = 0
            beats.append(PktBeat(0, 0, 1))
            index = len(beats) - 1
        else:
            beats = env.beats_of(data[:6] + bytes([0xF3]) + bytes(40))
            index = len(beats) - 1
        beats[index].tkeep = broken
        if kind == 3:
            beats[index].tlast = 1
            beats = beats[:index + 1]
        env.send(beats)
        env.send(good(env, rng), gaps=0.2)
    await env.drain()
    model = await env.finish(log=dut._log)
    errors = packet_errors(model)
    assert errors.count("dl_tkeep") == 20
    assert errors.count("dl_long") == 4 and errors.count("dl_bad_record") == 4


# =============================================================================
# Sequence numbers
# =============================================================================

@cocotb.test(**watchdog(6_000))
async def test_sequence_gaps(dut):
    """Gaps on some streams, none on others, the wrap from 1023 to 0, and
    bad headers with other numbers in between."""
    env = await start(dut, 6_000, seed=26)
    rng = np.random.default_rng(26)
    plan = {0: [5, 6, 7, 9, 10], 1: [1023, 0, 1, 2], 2: [100, 99, 100, 101],
            3: [0, 0, 0], 4: [512, 514, 516, 517], 5: [7]}
    rounds = max(len(v) for v in plan.values())
    for index in range(rounds):
        for stream, numbers in plan.items():
            if index < len(numbers):
                env.send(env.hand_packet(stream, records(rng, 2), 9, seq=numbers[index]),
                         gaps=0.2)
        env.send(env.hand_packet(0, records(rng, 1), seq=300, count=0))
    await env.drain()
    model = await env.finish(log=dut._log)
    gaps = model.counts()["dl_seq_gap"]
    assert gaps == 1 + 0 + 1 + 2 + 2, f"model counts {gaps} gaps"


# =============================================================================
# Enable
# =============================================================================

@cocotb.test(**watchdog(12_000))
async def test_dl_enable_mid_packet(dut):
    """DL_ENABLE cleared inside a long packet and inside a discard: the
    packet completes, and no beat of the next packet is taken until the bit
    is set again. Cleared between packets it holds the port at once."""
    env = await start(dut, 12_000, seed=27)
    rng = np.random.default_rng(27)
    cases = (env.hand_packet(1, passthrough(rng, 120)),
             env.hand_packet(2, passthrough(rng, 60), seq=0, count=0),
             None)
    for number, first in enumerate(cases):
        if first is not None:
            env.send(first)
            taken = len(env.pkt.accepted)
            await env.wait_for(lambda: len(env.pkt.accepted) >= taken + 20, 2_000,
                               "packet beats")
        await env.set_dl_enable(False)
        write = env.cycle
        next_first = len(env.pkt.accepted)
        await env.cycles(ENABLE_SLACK + 1)
        env.send(good(env, rng))
        await env.wait_for(lambda: env.pkt.accepted and env.pkt.accepted[-1].item.tlast
                           and env.pkt.current is not None, 4_000, "end of the packet")
        boundary = env.pkt.accepted[-1].cycle
        held_from = len(env.pkt.accepted)
        await env.cycles(120)
        assert len(env.pkt.accepted) == held_from, \
            f"case {number}: a beat of the next packet was taken with DL_ENABLE clear"
        ready = env.traces["pkt_ready"][max(boundary, write + ENABLE_SLACK) + 1:env.cycle]
        assert not ready.any(), f"case {number}: s_axis_pkt_tready high with DL_ENABLE clear"
        if first is not None:
            assert held_from > next_first, f"case {number}: the packet did not complete"
        await env.set_dl_enable(True)
        await env.wait_for(lambda: env.pkt.empty, 2_000, "the held packet")
    await env.drain()
    await env.finish(log=dut._log)


# =============================================================================
# Reset
# =============================================================================

@cocotb.test(**watchdog(12_000))
async def test_reset_mid_traffic(dut):
    """Resets inside a packet, inside a header and with output beats held,
    each followed by an APB read in the first cycle after the release and
    by traffic whose sequence numbers restart."""
    env = await start(dut, 12_000, seed=28)
    rng = np.random.default_rng(28)
    for round_number in range(3):
        for _ in range(8):
            env.send(mixed_packet(env, rng, int(rng.integers(1, 12))), gaps=0.2)
        if round_number == 1:
            fragment = env.beats_of(env.hand_packet(3, records(rng, 2))[:4], [2, 2])
            fragment[-1].tlast = 0
            env.send(fragment)
            await env.wait_for(lambda: env.pkt.empty, 4_000, "the header fragment")
        if round_number == 2:
            env.out.hold = True
        await env.cycles(int(rng.integers(60, 200)))
        await env.reset(int(rng.integers(1, 6)))
        env.out.hold = False
        read = await env.read(STATUS)
        ctrl = await env.read(CTRL)
        release = env.releases[-1]
        assert read.cycle == release + 2, (f"STATUS read completed in cycle {read.cycle}, "
                                           f"release in {release}")
        assert read.data == 0x3 and not read.slverr, f"STATUS {read.data:#x} after reset"
        assert ctrl.data == ctrl_reset(env.cfg), f"CTRL {ctrl.data:#x} after reset"
        await env.enable_traffic()
    for _ in range(10):
        env.send(mixed_packet(env, rng, int(rng.integers(1, 6))), gaps=0.2)
    await env.drain()
    await env.finish(log=dut._log)
    assert len(env.resets) == 3
