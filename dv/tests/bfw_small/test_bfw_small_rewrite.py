# =============================================================================
# test_bfw_small_rewrite.py : beams in use rewritten at eight antennas
# =============================================================================

import dataclasses
import json

import cocotb
import numpy as np

from model.bfw_model import PRB_RES, BfwConfig
from tb.bfw_checks import load_rows
from tb.bfw_env import BfwEnv, watchdog

CFG       = dataclasses.replace(BfwConfig.SMALL, counter_w=4)
CYCLES    = 8_000
BEAMS     = (10, 11)
SECTIONS  = 4
PRBS      = 6
TRANSFERS = 40
RECORD    = "bfw_rewrite_record.json"
GENERATOR = ("dv/tests/bfw_small/test_bfw_small_rewrite.py, test_small_rewrite_near_boundaries,"
             " which writes this file into its run folder")


@cocotb.test(**watchdog(CYCLES))
async def test_small_rewrite_near_boundaries(dut):
    """Sections of two layers on two beams that are rewritten every few
    cycles, so that last beats of transfers fall just before and after the
    last sample beats of PRBs: every PRB against the table states that the
    write timing allows. The epoch is written to a JSON file, from which the
    model self-tests take a recorded output."""
    env = BfwEnv(dut, cfg=CFG, seed=71, max_cycles=CYCLES)
    rng = env.rng
    await env.start()
    await load_rows(env, {beam: env.random_row() for beam in BEAMS})

    for _ in range(SECTIONS):
        env.send(env.section(len(BEAMS), PRBS, beams=list(rng.permutation(BEAMS)),
                             shift=int(rng.integers(4, 11))))
    for _ in range(TRANSFERS):
        env.write_beam(int(rng.choice(BEAMS)), gap=int(rng.integers(0, 13)))
    await env.drain(limit=CYCLES)
    models = await env.finish(log=dut._log)

    # PRBs bound to a write by the exact rule and not by a slack of 8 cycles
    model = models[-1]
    cycles = np.asarray([event.cycle for event in model.port.writes], dtype=np.int64)
    near = sum(1 for job in model.jobs
               if np.any((job.ready_cycle - cycles >= 1) & (job.ready_cycle - cycles <= 7)))
    dut._log.info(f"{len(model.jobs)} PRBs, {len(model.port.writes)} writes, {near} PRBs "
                  "with a write 1 to 7 cycles before their last sample beat")
    assert len(model.jobs) == SECTIONS * PRBS
    assert len(model.log.outputs) == PRB_RES * SECTIONS * PRBS
    assert near >= 4, f"only {near} PRBs with a write just before their last sample beat"

    with open(RECORD, "w") as handle:
        json.dump({"generated_by": GENERATOR, "antennas": CFG.antennas,
                   "log": model.log.to_record()}, handle)
