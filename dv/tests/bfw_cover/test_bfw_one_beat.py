# =============================================================================
# test_bfw_one_beat.py : discarded sections of a single beat
# =============================================================================

import cocotb

from tb.axis import IqBeat
from tb.bfw_checks import (check_absent, check_counts, check_section, cut_beats, load_rows,
                           raise_errors, random_rows)
from tb.bfw_env import BfwEnv, watchdog

CYCLES = 6_000
BEAMS = tuple(range(4))


@cocotb.test(**watchdog(CYCLES))
async def test_one_beat_discards(dut):
    """An invalid section and an orphan section whose marked beat also
    carries TLAST. Each is discarded with its one beat. The section is then
    closed, so the unmarked beat after each is counted as unmarked and the
    next marked beat is paired."""
    env = BfwEnv(dut, seed=51, max_cycles=CYCLES, backpressure=0.2)
    await env.start()
    rows = await load_rows(env, random_rows(env, BEAMS))
    whole = []
    absent = []

    def send_good(layers, prb_count):
        section = env.section(layers, prb_count, beams=[b % len(BEAMS) for b in range(layers)],
                              shift=8)
        env.send(section)
        whole.append(section)

    def send_stray():
        env.send_beats([IqBeat(int(env.rng.integers(0, 1 << 62)), 0, 1)])

    send_good(2, 2)

    # invalid: 17 layers, one beat marked and last
    invalid = env.section(17, 1, shift=3)
    assert invalid.desc.check(env.cfg) == "invalid"
    env.send_descriptor(invalid.desc)
    env.send_beats(cut_beats(invalid, 1, tlast=True))
    absent.append(invalid)
    send_stray()
    send_good(3, 1)

    # orphan: the one-beat section's descriptor is never sent, so its mark
    # meets the next descriptor with a tag one ahead
    orphan = env.section(2, 1, beams=[0, 1], shift=8)
    env.send_beats(cut_beats(orphan, 1, tlast=True))
    absent.append(orphan)
    send_stray()
    send_good(1, 3)
    send_good(4, 1)

    await env.drain()
    errors = []
    for section in whole:
        errors += check_section(env, section, rows)
    for section in absent:
        errors += check_absent(env, section)
    read = await env.read_counters()
    dut._log.info(f"counters: {read}")
    errors += check_counts(read, {"invalid": 1, "orphan_sec": 1, "unmarked": 2,
                                "weights_written": len(rows)})
    raise_errors(errors)
    await env.finish(log=dut._log)
