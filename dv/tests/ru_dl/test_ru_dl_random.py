# =============================================================================
# test_ru_dl_random.py : random traffic with errors, gaps and backpressure
# =============================================================================

import cocotb
import numpy as np

from model.ru_dl_model import DL_STICKY, STATUS_STICKY
from tb.ru_dl_env import PktBeat
from ru_dl_common import UNDEFINED_HEADERS, mixed_packet, start, watchdog

BROKEN = (0x2, 0xFFFF_FFFE, 0x0F0F_0F0F, 0x8000_0001)


def corrupt(env, rng, data):
    """A packet with one error of a random kind, as a list of beats."""
    kind = int(rng.integers(0, 6))
    if kind == 0:
        # prb_count 0: bits 34:26 of the header
        data = bytearray(data)
        data[1] &= 0xF8
        data[2] &= 0x03
        return env.beats_of(bytes(data), gaps=0.3)
    if kind == 1:
        return env.beats_of(data[:int(rng.integers(1, len(data)))], gaps=0.3)
    if kind == 2:
        return env.beats_of(data + bytes(int(rng.integers(1, 40))), gaps=0.3)
    if kind == 3:
        beats = env.beats_of(data, env.random_cuts(data, 0.3), gaps=0.3)
        index = int(rng.integers(0, len(beats)))
        beats[index].tkeep = int(rng.choice(BROKEN))
        return beats
    if kind == 4:
        return env.beats_of(data[:6] + bytes([int(rng.choice(UNDEFINED_HEADERS))])
                            + data[7:], gaps=0.3)
    beats = env.beats_of(data, gaps=0.3)
    beats.append(PktBeat(0, 0, 1))
    beats[-2].tlast = 0
    return beats


@cocotb.test(**watchdog(30_000))
async def test_random_mix(dut):
    """Random sections of 1 to 40 PRBs and a few of 273, about one packet
    in six broken, sequence gaps, flush-partial beats, input gaps and 50%
    output backpressure; a STATS_CLEAR and a sticky clear in quiet points,
    and irq enables."""
    env = await start(dut, 30_000, seed=41)
    rng = np.random.default_rng(41)
    enables = 0
    for bit in DL_STICKY.values():
        if rng.random() < 0.6:
            enables |= 1 << bit
    await env.set_irq_enable(enables)
    for phase in range(3):
        for _ in range(40):
            count = 273 if rng.random() < 0.02 else int(rng.integers(1, 41))
            stream = int(rng.integers(0, 16))
            if rng.random() < 0.05:
                env.seq[stream] = int(rng.integers(0, 1024))
            data = mixed_packet(env, rng, count, stream,
                                start_prb=0 if count == 273 else None)
            if rng.random() < 0.17:
                env.send(corrupt(env, rng, data))
            else:
                env.send(data, env.random_cuts(data, 0.1), gaps=0.3)
        await env.drain(limit=20_000)
        if phase == 0:
            await env.stats_clear()
        elif phase == 1:
            await env.clear_sticky(STATUS_STICKY)
    model = await env.finish(log=dut._log)
    errors = [packet.error for packet in model.packets if packet.error]
    dut._log.info(f"{len(model.packets)} packets, errors {errors}")
    assert len(set(errors)) == 5
