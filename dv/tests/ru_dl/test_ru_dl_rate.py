# =============================================================================
# test_ru_dl_rate.py : output rate and record latency at full load
# =============================================================================

import cocotb
import numpy as np

from model.ru_dl_model import METHOD_MOD, PRB_COMPS, record_bytes
from ru_dl_common import (LATENCY_LIMIT, VALID_HEADERS, figure, mixed_packet, random_record,
                          start, watchdog)

SKIP_BEATS = 8


def passthrough(rng):
    return record_bytes(0, 0, [int(v) for v in rng.integers(0, 65536, PRB_COMPS)])


def four_byte(rng):
    return random_record(rng, METHOD_MOD, 1)


def any_record(rng):
    return random_record(rng, *VALID_HEADERS[int(rng.integers(0, len(VALID_HEADERS)))])


def record_size(record):
    method, param = record[0] >> 4, record[0] & 0xF
    return len(record) if method < 8 else None


async def run_mix(env, packets):
    """Sends packets back to back with the output always ready, and returns
    the beats taken and the cycles without a beat after the first few, with
    the input's TVALID and TREADY in the first of those cycles."""
    before = len(env.out.beats)
    for data in packets:
        env.send(data)
    await env.drain(limit=20_000)
    beats = env.out.beats[before + SKIP_BEATS:]
    taken = {beat.cycle for beat in beats}
    idle = [cycle for cycle in range(beats[0].cycle, beats[-1].cycle + 1)
            if cycle not in taken]
    shown = []
    for cycle in idle[:6]:
        window = range(cycle - 4, cycle + 1)
        trace = "".join(f"{env.traces['pkt_valid'][c]}{env.traces['pkt_ready'][c]} "
                        for c in window)
        shown.append(f"cycle {cycle} (input valid/ready from cycle {cycle - 4}: {trace})")
    return len(beats), len(idle), shown


# =============================================================================
# Rate
# =============================================================================

@cocotb.test(**watchdog(20_000))
async def test_full_rate_every_mix(dut):
    """One output beat every cycle with the output ready and a packet beat
    offered every cycle, for mixed methods and lengths from 1 to 273, for
    one-PRB passthrough sections, for eight 4-byte records in a beat and
    for 273-PRB sections, with a header in every packet."""
    env = await start(dut, 20_000, backpressure=0.0, seed=31)
    rng = np.random.default_rng(31)
    lengths = [1, 2, 3, 5, 8, 13, 40, 100, 273]
    mixes = {
        "mixed": [mixed_packet(env, rng, int(rng.choice(lengths)), start_prb=0)
                  for _ in range(20)],
        "pass_one_prb": [env.hand_packet(n % 16, [passthrough(rng)]) for n in range(60)],
        "four_byte_one_prb": [env.hand_packet(n % 16, [four_byte(rng)], 3)
                              for n in range(60)],
        "four_byte_eight": [env.hand_packet(n % 16, [four_byte(rng) for _ in range(8)], 3)
                            for n in range(20)],
        "pass_273": [env.hand_packet(n, [passthrough(rng) for _ in range(273)], start_prb=0)
                     for n in range(2)],
        "records_273": [env.hand_packet(n, [any_record(rng) for _ in range(273)], 17,
                                        start_prb=0) for n in range(2)],
        "alternating": [env.hand_packet(n % 16, [passthrough(rng) if i % 2 else four_byte(rng)
                                                 for i in range(int(rng.integers(1, 9)))], 3)
                        for n in range(30)],
    }
    errors = []
    for name, packets in mixes.items():
        taken, idle, shown = await run_mix(env, packets)
        rate = taken / (taken + idle)
        figure(dut._log, f"dl_beats_per_cycle_{name}", rate)
        figure(dut._log, f"dl_idle_cycles_{name}", idle)
        if idle:
            errors.append(f"{name}: {idle} cycles without an output beat in {taken + idle} "
                          f"({rate:.3f} beats a cycle), first at " + ", ".join(shown))
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)


# =============================================================================
# Latency
# =============================================================================

@cocotb.test(**watchdog(16_000))
async def test_ru4_latency_every_record(dut):
    """RU-4: the first beat of every record's PRB is valid no later than 24
    cycles after the later of the input beat completing the record and the
    taking of the previous PRB's last beat, for every record size, at full
    load with the output ready, then with input gaps and with zero fill."""
    env = await start(dut, 16_000, backpressure=0.0, seed=32)
    rng = np.random.default_rng(32)
    for _ in range(60):
        count = int(rng.choice([1, 1, 2, 4, 8, 16, 40]))
        records = [four_byte(rng) if rng.random() < 0.2 else any_record(rng)
                   for _ in range(count)]
        env.send(env.hand_packet(int(rng.integers(0, 16)), records, 41))
    for _ in range(30):
        env.send(mixed_packet(env, rng, int(rng.integers(1, 12))), gaps=0.3)
    for _ in range(12):
        data = env.hand_packet(int(rng.integers(0, 16)), [any_record(rng) for _ in range(6)],
                               41)
        env.send(data[:int(rng.integers(6, len(data)))])
    await env.drain(limit=16_000)
    model = await env.finish(log=dut._log)
    _, values = env.latencies()
    assert len(values) == len(model.prbs)
    by_size = {}
    fill = []
    for prb, latency in zip(model.prbs, values):
        if prb.fill:
            fill.append(latency)
            continue
        width = prb.param if prb.method == METHOD_MOD else \
            {0: 16, 1: 8, 2: 9, 3: 12, 4: 14, 5: 8, 6: 10}[prb.method]
        by_size.setdefault(1 + 3 * width, []).append(latency)
    for size in sorted(by_size):
        figure(dut._log, f"dl_latency_max_record_{size}_bytes", max(by_size[size]))
    figure(dut._log, "dl_latency_max_cycles", max(values))
    figure(dut._log, "dl_latency_max_fill_cycles", max(fill))
    assert sorted(by_size) == [4, 7, 10, 13, 16, 25, 28, 31, 37, 43, 49]
    late = [(n, prb.describe(), latency) for n, (prb, latency)
            in enumerate(zip(model.prbs, values)) if latency > LATENCY_LIMIT]
    assert not late, (f"{len(late)} PRBs later than {LATENCY_LIMIT} cycles, first "
                      f"{late[:6]}")
