# =============================================================================
# ru_dl_common.py : shared traffic of the RU downlink tests
# =============================================================================

from model import traffic
from model.ru_dl_model import (METHOD_MOD, METHOD_TABLE, PRB_COMPS, field_width,
                               record_bytes)
from tb.ru_dl_env import LATENCY_LIMIT, RuDlEnv, figure, watchdog

__all__ = ["RuDlEnv", "watchdog", "figure", "LATENCY_LIMIT", "start", "VALID_HEADERS",
           "UNDEFINED_HEADERS", "random_record", "engine_prb", "ENGINE_MASKS",
           "mixed_packet", "qam_step", "record_offsets"]

ENGINE_MASKS = (0x7F, 0x7E, 0x02, 0x04, 0x08, 0x10, 0x20, 0x40, 0x0A, 0x14, 0x60, 0x00)

# every defined (method, parameter)
VALID_HEADERS = ([(0, 0)] + [(m, e) for m in range(1, 5) for e in range(10)]
                 + [(m, s) for m in (5, 6) for s in range(16)]
                 + [(METHOD_MOD, k) for k in range(1, 6)])

# every header byte that is undefined whatever the step
UNDEFINED_HEADERS = [h for h in range(256) if field_width(h, 1) is None]


async def start(dut, cycles, backpressure=0.5, seed=1):
    env = RuDlEnv(dut, seed=seed, max_cycles=cycles, backpressure=backpressure)
    await env.start()
    return env


def qam_step(rng, k):
    top = 32767 // ((1 << k) - 1)
    return int(rng.choice([1, 3, top, int(rng.integers(1, top + 1))]))


def random_record(rng, method, param):
    width = param if method == METHOD_MOD else METHOD_TABLE[method][1]
    fields = [int(v) for v in rng.integers(0, 1 << width, PRB_COMPS)]
    return record_bytes(method, param, fields)


def engine_prb(rng, k=2, step=1000):
    """A PRB of one of the mission's traffic classes."""
    kind = int(rng.integers(0, 12))
    if kind < 2:
        return traffic.qam_prb(rng, k, step)
    if kind < 3:
        return traffic.qam_prb_off_by_one(rng, k, step)
    if kind < 7:
        return traffic.gaussian_prb(rng, float(rng.choice([30, 300, 2000, 6000, 12000])))
    if kind < 9:
        return traffic.low_level_prb(rng, int(rng.integers(1, 17)))
    if kind < 10:
        return traffic.zero_prb()
    return traffic.extreme_prb(rng)


def mixed_packet(env, rng, count, stream=None, start_prb=None):
    """A packet of count PRBs: engine-compressed or hand-made records of
    random methods."""
    stream = int(rng.integers(0, 16)) if stream is None else stream
    if rng.random() < 0.5:
        k = int(rng.integers(1, 6))
        step = qam_step(rng, k)
        mask = int(rng.choice(ENGINE_MASKS))
        prbs = [engine_prb(rng, k, step) for _ in range(count)]
        return env.engine_packet(stream, prbs, mask | int(rng.random() < 0.5), k, step,
                                 int(rng.integers(0, 32)), start_prb)
    step = int(rng.choice([1, 100, 1057, 20000, 65535]))
    records = []
    for _ in range(count):
        method, param = VALID_HEADERS[int(rng.integers(0, len(VALID_HEADERS)))]
        records.append(random_record(rng, method, param))
    return env.hand_packet(stream, records, step, start_prb)


def record_offsets(beats, model):
    """(record size, byte offset of its first byte in its beat) of every
    record of the accepted beats, from the model's packet view."""
    offsets = set()
    packet_bytes = bytearray()
    starts = []
    for beat in beats:
        count = bin(beat.tkeep).count("1") if beat.tkeep & (beat.tkeep + 1) == 0 else 0
        for index in range(count):
            starts.append(index)
        packet_bytes += int(beat.tdata).to_bytes(32, "little")[:count]
        if beat.tlast:
            _walk(packet_bytes, starts, offsets)
            packet_bytes = bytearray()
            starts = []
    return offsets


def _walk(data, starts, offsets):
    if len(data) < 6:
        return
    step = int.from_bytes(data[4:6], "big")
    count = (int.from_bytes(data[:6], "big") >> 26) & 0x1FF
    offset = 6
    for _ in range(count):
        if offset >= len(data):
            return
        width = field_width(data[offset], step)
        if width is None:
            return
        offsets.add((1 + 3 * width, starts[offset]))
        offset += 1 + 3 * width
