# =============================================================================
# test_ru_small.py : RU block at its test size
# =============================================================================

import cocotb

from model.fhc_model import section_header
from model.ru_ul_model import RuConfig, UlDescriptor, check_counters
from tb import ru_regs
from tb.ru_ul_env import PktBeat, RuEnv, SrcBeat, figure, send_plan, watchdog

CFG         = RuConfig.SMALL
FIFO_DEPTH  = 16
QUEUE_DEPTH = 4
WRAP        = 17


def small_env(dut, seed, cycles, backpressure=0.0):
    return RuEnv(dut, cfg=CFG, seed=seed, max_cycles=cycles, backpressure=backpressure)


# =============================================================================
# Skew and queue
# =============================================================================

async def skew_run(dut, seed, skew):
    env = small_env(dut, seed, 2_500)
    await env.start()
    await env.set_window(400)
    plan = [env.section(30, 0x3, shift=1) for _ in range(3)]
    for section in plan:
        env.send_desc(section.desc)
    for source in range(2):
        env.send_beats(source, [b for s in plan for b in s.beats[source]],
                       first_gap=skew if source == 1 else 0)
    await env.drain()
    result = await env.finish(log=dut._log)
    stalls = [env.stall_cycles(source, 0, env.cycle) for source in range(2)]
    absent = [s.absent for s in result.sections if s.absent]
    return stalls, absent


@cocotb.test(**watchdog(2_500))
async def test_small_skew_within_fifo(dut):
    """Source 1 starts 8 cycles after source 0, inside the 16-beat FIFO: no
    TREADY drop and no source absent."""
    stalls, absent = await skew_run(dut, 61, 8)
    figure(dut._log, "small_skew8_stall_cycles", stalls)
    assert not any(stalls), f"TREADY low with TVALID high: {stalls} cycles"
    assert not absent, f"sources absent: {absent}"


@cocotb.test(**watchdog(2_500))
async def test_small_skew_beyond_fifo(dut):
    """Source 1 starts 40 cycles after source 0, beyond the 16-beat FIFO:
    TREADY drops on source 0 only, and nothing is lost."""
    stalls, absent = await skew_run(dut, 62, 40)
    figure(dut._log, "small_skew40_stall_cycles", stalls)
    assert stalls[0] > 0 and stalls[1] == 0, f"stall cycles {stalls}"
    assert not absent, f"sources absent: {absent}"


@cocotb.test(**watchdog(1_500))
async def test_small_queue_full(dut):
    """Ten descriptors offered with the sources held: the queue takes four
    and holds TREADY low, then every section completes in order once the
    sources run."""
    env = small_env(dut, 63, 1_500)
    await env.start()
    plan = [env.section(2, int(env.rng.integers(1, 4))) for _ in range(10)]
    for source in range(2):
        env.src[source].paused = True
    for section in plan:
        env.send(section)
    await env.cycles(60)
    taken = len(env.desc.accepted)
    valid = env.traces["desc_valid"][:env.cycle]
    stalled = int((valid & (1 - env.traces["desc_ready"][:env.cycle])).sum())
    for source in range(2):
        env.src[source].paused = False
    await env.drain()
    await env.finish(log=dut._log)
    figure(dut._log, "small_queue_descriptors_taken", taken)
    assert taken == QUEUE_DEPTH, f"{taken} descriptors taken with the sources held"
    assert stalled > 0, "descriptor TREADY never low with a full queue"


# =============================================================================
# Counter wrap
# =============================================================================

async def dead_run(env, live, count):
    """count 1-PRB sections masking both sources while only source live
    sends, then the other source returns before its next descriptor."""
    for _ in range(count):
        section = env.section(1, 0x3)
        env.send(section, sources=(live,))
    await env.drain(limit=3_000)
    back = env.section(1, 0x3)
    env.send(back, desc=False)
    await env.wait_for(lambda: env.src.empty, 200, "returning beats")
    await env.cycles(30)
    env.send_desc(back.desc)
    await env.drain(limit=1_000)


@cocotb.test(**watchdog(5_000))
async def test_small_uplink_counter_wrap(dut):
    """More than 16 events of every uplink counter on both sources with
    4-bit counters: each reads its count modulo 16, and STATS_CLEAR clears
    them all."""
    env = small_env(dut, 64, 5_000, backpressure=0.2)
    await env.start()

    # Lost sections, zero sections, stale sections and invalid descriptors
    plan = [(env.section(1, 0x3), True, {0: "lost", 1: "lost"}) for _ in range(WRAP)]
    plan += [(env.section(1, 0x3), False, {}) for _ in range(WRAP)]
    plan += [(env.section(1, 0x3), True, {})]
    send_plan(env, plan)
    for number in range(WRAP):
        env.send_desc(UlDescriptor(section_id=env.take_id(), tag=env.next_tag, start_prb=0,
                                   prb_count=1, mask=0x4 << (number % 2)))

    # Unmarked beats, short and long sections, saturated beats
    junk = env.section(1, 0x3)
    for source in range(2):
        env.send_beats(source, [SrcBeat(0, 0, 0) for _ in range(WRAP)])
    env.send(junk)
    plan = [(env.section(2, 0x3), True, {0: "short_tlast", 1: "short_tlast"})
            for _ in range(WRAP)]
    plan += [(env.section(1, 0x3), True, {0: "long_tlast", 1: "long_tlast"})
             for _ in range(WRAP)]
    send_plan(env, plan)
    full = [[32767] * 12 for _ in range(2 * 9)]
    env.send(env.section(9, 0x3, shift=0, data={0: full, 1: full}))
    await env.drain(limit=3_000)

    # Late sections, one source dead at a time
    await dead_run(env, 0, WRAP)
    await dead_run(env, 1, WRAP)
    result = await env.finish(log=dut._log)

    errors = []
    for name, (low, high) in result.counters.items():
        if name.startswith(("ul_sections", "ul_beats")):
            continue
        if low < WRAP:
            errors.append(f"model counts {low} of {name}, the test needs {WRAP}")

    # Clear and read back
    await env.stats_clear()
    read = await env.read_counters()
    status = await env.read_data(ru_regs.STATUS)
    cleared = {name: value for name, value in read.items() if value}
    if cleared:
        errors.append(f"counters not zero after STATS_CLEAR: {cleared}")
    sticky = [name for name in ("ul_invalid", "lost", "stale", "unmarked", "late", "ul_short",
                                "ul_long", "zero_section", "ul_saturated")
              if not (status >> ru_regs.STATUS_BITS[name]) & 1]
    if sticky:
        errors.append(f"sticky bits cleared by STATS_CLEAR: {sticky}")
    assert not errors, "\n".join(errors)


# =============================================================================
# Downlink counter wrap
# =============================================================================

STREAM = 3


def packet_beats(data):
    beats = []
    for offset in range(0, len(data), 32):
        chunk = data[offset:offset + 32]
        beats.append(PktBeat(int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1,
                             int(offset + 32 >= len(data))))
    return beats


def passthrough_packet(start_prb, seq, fields):
    record = bytes([0x00]) + b"".join((v & 0xFFFF).to_bytes(2, "big") for v in fields)
    return section_header(STREAM, start_prb, 1, seq, 0) + record


@cocotb.test(**watchdog(2_000))
async def test_small_downlink_counter_wrap(dut):
    """Eighteen one-record passthrough packets of one stream with sequence
    gaps, and seventeen packets whose header has prb_count 0: DL_SECTIONS,
    DL_METHOD[0], DL_BAD_HEADER and DL_SEQ_GAP read their counts modulo 16,
    and every downlink beat carries its record."""
    env = small_env(dut, 65, 2_000)
    env.expect_downlink = True
    await env.start()
    rng = env.rng
    expected = []
    for number in range(18):
        start = int(rng.integers(0, 273))
        seq = 2 * number
        fields = [int(v) for v in rng.integers(-32768, 32768, size=24)]
        env.pkt.extend(packet_beats(passthrough_packet(start, seq, fields)))
        if number < 17:
            env.pkt.extend(packet_beats(section_header(STREAM, 0, 0, 1000, 0)))
        user = STREAM << 1 | start << 5 | seq << 14
        expected.append((fields[:12], user | 1, 0))
        expected.append((fields[12:], user, 1))
    await env.wait_for(lambda: env.pkt.empty and len(env.dl.beats) >= 36, 1_500,
                       "downlink beats")
    await env.cycles(64)

    errors = []
    got = [([((data >> (16 * j)) & 0xFFFF) - (((data >> (16 * j)) & 0x8000) << 1)
             for j in range(12)], user, last) for data, user, last, _, _ in env.dl.beats]
    if got != expected:
        first = next((i for i, (a, b) in enumerate(zip(got, expected)) if a != b),
                     min(len(got), len(expected)))
        errors.append(f"downlink beat {first} differs ({len(got)} beats, 36 expected)")
    counts = {"dl_sections": 18, "dl_bad_header": 17, "dl_seq_gap": 17, "dl_fill": 0,
              "dl_short": 0, "dl_long": 0, "dl_tkeep": 0, "dl_bad_record": 0}
    read = {name: await env.read_data(ru_regs.DL_COUNTERS[name]) for name in counts}
    read["method0"] = await env.read_data(ru_regs.dl_method_addr(0))
    counts["method0"] = 18
    errors += check_counters(CFG, {name: (value, value) for name, value in counts.items()},
                             read)
    assert not errors, "\n".join(errors)
