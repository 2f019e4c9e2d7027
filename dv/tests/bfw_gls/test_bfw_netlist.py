# =============================================================================
# test_bfw_netlist.py : synthesized applicator from X, reset and traffic
# =============================================================================

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from model import bfw_model
from model.bfw_model import PRB_RES, BfwConfig
from tb.bfw_env import PERIOD_PS, BfwEnv, watchdog
from tb.signals import Driver, read_int

CFG = BfwConfig.SMALL

RESET_CYCLES = 4
IDLE_CYCLES  = 16
PREADY_LIMIT = 16
INPUT_SEED   = 31

# Inputs held at fixed values from time zero. The data buses carry random
# patterns rather than zero, so that nothing depends on a quiet bus.
HANDSHAKE_INPUTS = {
    "s_axis_desc_tvalid": 0,
    "s_axis_iq_tvalid":   0,
    "s_axis_bfw_tvalid":  0,
    "m_axis_out_tready":  1,
    "apb_psel":           0,
    "apb_penable":        0,
}

DATA_INPUTS = (
    "s_axis_desc_tdata",
    "s_axis_iq_tdata", "s_axis_iq_tuser", "s_axis_iq_tlast",
    "s_axis_bfw_tdata", "s_axis_bfw_tuser", "s_axis_bfw_tlast",
    "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot",
)

CONTROL_OUTPUTS = (
    "s_axis_desc_tready",
    "s_axis_iq_tready",
    "s_axis_bfw_tready",
    "m_axis_out_tvalid",
    "m_axis_out_tlast",
    "apb_pready",
    "apb_pslverr",
    "irq",
)

READY_OUTPUTS = ("s_axis_desc_tready", "s_axis_iq_tready", "s_axis_bfw_tready")

# Addresses outside the map
UNMAPPED = (0x018, 0x058, 0xFFC)

# Traffic
TRAFFIC_CYCLES = 3_000
TRAFFIC_SEED   = 41
BACKPRESSURE   = 0.3
LOADED         = tuple(range(6))
UNLOADED_BEAM  = 200
SHORT_BEATS    = 3


def reset_outputs(cfg):
    """Control outputs with a value given for reset, from the register reset
    values: the ready and valid outputs are low and irq follows the sticky
    bits and their enables."""
    values = bfw_model.reset_values(cfg)
    sticky = values[bfw_model.STATUS] & bfw_model.STICKY_MASK
    irq = int(bool(sticky & values[bfw_model.IRQ_ENABLE]))
    return {"s_axis_desc_tready": 0, "s_axis_iq_tready": 0, "s_axis_bfw_tready": 0,
            "m_axis_out_tvalid": 0, "irq": irq}


def idle_outputs(cfg):
    """Control outputs of the idle block after the release."""
    values = bfw_model.reset_values(cfg)
    enable = values[bfw_model.CTRL] & bfw_model.CTRL_ENABLE
    outputs = reset_outputs(cfg)
    outputs.update({"s_axis_desc_tready": int(bool(enable)), "s_axis_iq_tready": 1,
                    "s_axis_bfw_tready": 1})
    return outputs


# =============================================================================
# Reset bench
# =============================================================================

class ResetBench:
    """Drives every input from time zero and samples the control outputs once
    a cycle. Cycle n starts at rising edge n; inputs set for cycle n are
    driven after its falling edge and outputs are read in its read-only
    phase."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = -1
        rng = np.random.default_rng(INPUT_SEED)
        self.drive = {"rst_n": 0, **HANDSHAKE_INPUTS}
        for name in DATA_INPUTS:
            width = len(getattr(dut, name))
            self.drive[name] = int.from_bytes(rng.bytes((width + 7) // 8), "little") \
                & ((1 << width) - 1)
        self.drivers = {name: Driver(getattr(dut, name), value)
                        for name, value in self.drive.items()}
        self.sample = {}
        self.expected = {}
        self.unknown = {}
        self.errors = []

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        for name, value in self.drive.items():
            self.drivers[name].set(value)

        await ReadOnly()
        self.sample = {name: read_int(getattr(self.dut, name)) for name in CONTROL_OUTPUTS}
        self.sample["apb_prdata"] = read_int(self.dut.apb_prdata)
        for name in CONTROL_OUTPUTS:
            if self.sample[name] is None:
                self.unknown.setdefault(name, []).append(
                    (self.cycle, str(getattr(self.dut, name).value)))
        for name, value in self.expected.items():
            seen = self.sample[name]
            if seen is not None and seen != value:
                self.error(f"{name} is {seen}, not {value}")

    async def cycles(self, count):
        for _ in range(count):
            await self.step()

    async def read(self, address):
        """One APB read from the next cycle on; returns the data, PSLVERR, the
        wait states and the cycle of the setup phase."""
        self.drive.update(apb_psel=1, apb_penable=0, apb_pwrite=0, apb_paddr=address)
        await self.step()
        setup = self.cycle
        self.drive["apb_penable"] = 1
        for waits in range(PREADY_LIMIT):
            await self.step()
            ready = self.sample["apb_pready"]
            if ready is None:
                raise AssertionError(f"cycle {self.cycle}: PREADY unknown at {address:#05x}")
            if ready:
                break
        else:
            raise AssertionError(f"PREADY missing for {PREADY_LIMIT} cycles at {address:#05x}")
        result = (self.sample["apb_prdata"], self.sample["apb_pslverr"], waits, setup)
        self.drive.update(apb_psel=0, apb_penable=0)
        return result

    async def expect(self, address, value, slverr=0):
        data, error, waits, _ = await self.read(address)
        if (data, error) != (value, slverr):
            shown = "X" if data is None else f"{data:#010x}"
            self.error(f"read of {address:#05x} returned {shown} with PSLVERR {error}, "
                       f"not {value:#010x} with PSLVERR {slverr}")
        if waits != 1:
            self.error(f"read of {address:#05x} took {waits} wait states, not 1")

    def check(self):
        lines = list(self.errors)
        for name, seen in self.unknown.items():
            cycle, value = seen[0]
            lines.append(f"{name} = {value} first in cycle {cycle}, "
                         f"unknown in {len(seen)} of {self.cycle + 1} cycles")
        if lines:
            raise AssertionError("\n  ".join(["netlist checks failed:"] + lines[:40]))


# =============================================================================
# Reset from X
# =============================================================================

# This test must stay first in the module, as only the first test sees the
# netlist in its unknown start state.
@cocotb.test(**watchdog(RESET_CYCLES + IDLE_CYCLES + 200))
async def test_reset_from_x(dut):
    """With rst_n low and every input driven from time zero, every control
    output is known and at its reset value in reset, the TREADYs are high
    from the first edge after the release, a read of ID in the first cycle
    after the release returns its value, and every register reads its reset
    value."""
    bench = ResetBench(dut)
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start(start_high=False))

    # Reset
    bench.expected = reset_outputs(CFG)
    await bench.cycles(RESET_CYCLES)

    # Release, then ID in the first cycle after it
    bench.drive["rst_n"] = 1
    bench.expected = {}
    await bench.step()
    release = bench.cycle
    bench.expected = idle_outputs(CFG)
    data, slverr, waits, setup = await bench.read(bfw_model.ID)
    if setup != release + 1:
        bench.error(f"ID read set up in cycle {setup}, release in cycle {release}")
    if (data, slverr, waits) != (bfw_model.ID_VALUE, 0, 1):
        shown = "X" if data is None else f"{data:#010x}"
        bench.error(f"first read of ID returned {shown} with PSLVERR {slverr} after {waits} "
                    f"wait states, not {bfw_model.ID_VALUE:#010x} after 1")

    # Idle
    await bench.cycles(IDLE_CYCLES)

    # Reset values of the map, then unmapped addresses
    for address, value in sorted(bfw_model.reset_values(CFG).items()):
        await bench.expect(address, value)
    for address in UNMAPPED:
        await bench.expect(address, 0, slverr=1)

    dut._log.info(f"released in cycle {release}, {bench.cycle + 1} cycles in all")
    bench.check()


# =============================================================================
# Traffic
# =============================================================================

@cocotb.test(**watchdog(TRAFFIC_CYCLES))
async def test_traffic(dut):
    """A few beams loaded, then sections of L = 1, 4 and 16 and a short
    section, one layer on a beam never written, with the output ready low in
    a third of cycles: every beat and the counters against the model."""
    env = BfwEnv(dut, cfg=CFG, seed=TRAFFIC_SEED, max_cycles=TRAFFIC_CYCLES,
                 backpressure=BACKPRESSURE)
    rng = np.random.default_rng(TRAFFIC_SEED)
    await env.start()

    # Weights
    for beam in LOADED:
        env.write_beam(beam)
    await env.wait_for(lambda: env.bfw.empty, 200, "weight transfers")
    await env.cycles(16)

    def beams(layers):
        return [int(beam) for beam in rng.choice(LOADED, size=layers)]

    # Sections
    sections = [
        env.section(1, 2, beams=beams(1), start_prb=0, shift=0),
        env.section(4, 2, beams=beams(3) + [UNLOADED_BEAM], start_prb=100, shift=2),
        env.section(2, 3, beams=beams(2), start_prb=40, shift=1),
        env.section(16, 1, beams=beams(16), start_prb=272, shift=5),
    ]
    short = sections[2]
    short.beats = short.beats[:SHORT_BEATS]
    short.beats[-1].tlast = 1
    for index, section in enumerate(sections):
        env.send(section, beat_gaps=0.1 if index == 1 else None)

    await env.drain()
    models = await env.finish(log=dut._log)

    # Stimulus reached the block as intended
    final = models[-1]
    prbs = sum(section.prb_count for section in sections)
    taken = [beat for beat in env.out.beats if beat.epoch == env.epoch]
    stalled = int(np.sum(env.traces["out_valid"] & (1 - env.traces["out_ready"])))
    errors = []
    if len(final.jobs) != prbs or len(taken) != prbs * PRB_RES:
        errors.append(f"{len(final.jobs)} PRBs and {len(taken)} beats, not {prbs} and "
                      f"{prbs * PRB_RES}")
    if final.ingress.counts["short"] != 1:
        errors.append(f"{final.ingress.counts['short']} short sections, not 1")
    if not stalled:
        errors.append("no output beat waited for TREADY")
    dut._log.info(f"{len(taken)} beats taken, {stalled} cycles stalled, "
                  f"{env.cycle + 1} cycles in all")
    assert not errors, "\n".join(errors)
