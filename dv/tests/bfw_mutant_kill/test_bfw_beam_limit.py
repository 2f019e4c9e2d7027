# =============================================================================
# test_bfw_beam_limit.py : beam numbers at a configured count of 40
# =============================================================================

import dataclasses

import cocotb

from model.bfw_model import BfwConfig
from tb.bfw_checks import (check_absent, check_counts, check_section, check_sticky,
                           load_rows, raise_errors, random_rows, read_status)
from tb.bfw_env import BfwEnv, watchdog

CFG    = dataclasses.replace(BfwConfig.DEFAULT, beams=40)
LIMIT  = CFG.beams
CYCLES = 8_000

# Loaded beams: the first two and the highest valid one
LOADED = (0, 1, LIMIT - 1)


@cocotb.test(**watchdog(CYCLES))
async def test_beam_limit(dut):
    """With 40 beams, a descriptor naming beam 40 in a used layer is
    invalid and a weight transfer to beam 40 is discarded, while beam 39 and
    beam 40 in an unused layer field are accepted."""
    env = BfwEnv(dut, cfg=CFG, seed=71, max_cycles=CYCLES, backpressure=0.2)
    await env.start()
    rows = await load_rows(env, random_rows(env, LOADED))
    checks = []

    def send_valid(layers, beams):
        section = env.section(layers, 2, beams=beams, shift=9)
        assert section.desc.check(env.cfg) == "valid"
        env.send(section)
        checks.append(("whole", section))

    def send_invalid(layers, beams):
        section = env.section(layers, 2, beams=beams, shift=9)
        assert section.desc.check(env.cfg) == "invalid"
        env.send(section)
        checks.append(("absent", section))

    # Highest valid beam, then one past it in the first and in a later layer
    send_valid(1, [LIMIT - 1])
    send_invalid(1, [LIMIT])
    send_valid(2, [LIMIT - 1, 0])
    send_invalid(3, [0, LIMIT - 1, LIMIT])
    send_valid(1, [1])

    # Beam 40 in the fields beyond L is never read
    send_valid(2, [1, LIMIT - 1] + [LIMIT] * 14)
    send_invalid(1, [255])
    send_valid(3, [LIMIT - 1, 1, 0])

    # A transfer to beam 40 is discarded, beam 39 keeps its row
    env.write_beam(LIMIT)
    await env.wait_for(lambda: env.bfw.empty, 1_000, "transfer to beam 40")
    await env.drain()
    send_valid(1, [LIMIT - 1])
    await env.drain()

    errors = []
    for kind, section in checks:
        if kind == "whole":
            errors += check_section(env, section, rows)
        else:
            errors += check_absent(env, section)
    read = await env.read_counters()
    errors += check_counts(read, {"invalid": 3, "weights_written": len(rows),
                                  "weights_discarded": 1})
    errors += check_sticky(await read_status(env), {"invalid", "weights_discarded"})
    dut._log.info(f"counters: {read}")
    raise_errors(errors)
    await env.finish(log=dut._log)
