# =============================================================================
# test_ru_netlist.py : synthesized RU block from X, reset and traffic
# =============================================================================

from dataclasses import asdict

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from model import fhc_model, traffic
from model.ru_dl_model import (DL_COUNTERS, DL_METHOD_BASE, ID, ID_VALUE, IRQ_ENABLE,
                               IRQ_ENABLE_MASK, METHOD_MOD, METHOD_TABLE, METHODS, PRB_COMPS,
                               STATUS, STATUS_DL_IDLE, STATUS_STICKY, RuConfig, RuDownlink,
                               check_counters, compare_beats, ctrl_reset, is_mapped,
                               method_counter, read_waits, record_bytes, reset_values,
                               section_header_bytes, split_beats)
from model.ru_ul_model import RuConfig as UplinkConfig
from tb.ru_dl_env import DlSink
from tb.ru_ul_env import PERIOD_PS, PktBeat, RuEnv, arithmetic_rows, watchdog
from tb.signals import Driver, read_int

# Each half of the model has its own copy of the configuration class
CFG    = RuConfig.DEFAULT
UL_CFG = UplinkConfig(**asdict(CFG))

RESET_CYCLES = 4
IDLE_CYCLES  = 16
PREADY_LIMIT = 16
INPUT_SEED   = 53

# Inputs held at fixed values from time zero. The data buses carry random
# patterns rather than zero, so that nothing depends on a quiet bus.
HANDSHAKE_INPUTS = {
    "s_axis_pkt_tvalid":    0,
    "s_axis_uldesc_tvalid": 0,
    "s_axis_src_tvalid":    0,
    "m_axis_dl_tready":     1,
    "m_axis_ul_tready":     1,
    "apb_psel":             0,
    "apb_penable":          0,
}

DATA_INPUTS = (
    "s_axis_pkt_tdata", "s_axis_pkt_tkeep", "s_axis_pkt_tlast",
    "s_axis_uldesc_tdata",
    "s_axis_src_tdata", "s_axis_src_tuser", "s_axis_src_tlast",
    "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot",
)

CONTROL_OUTPUTS = (
    "s_axis_pkt_tready",
    "s_axis_uldesc_tready",
    "s_axis_src_tready",
    "m_axis_dl_tvalid",
    "m_axis_ul_tvalid",
    "apb_pready",
    "apb_pslverr",
    "irq",
)

# Addresses outside the map, the last two past the counters of source 3
UNMAPPED = (0x018, 0x0FC, 0x124, 0x160, 0x214, 0x258, 0x2C0, 0xFFC)

# Traffic
TRAFFIC_CYCLES = 6_000
TRAFFIC_SEED   = 61
BACKPRESSURE   = 0.3
WINDOW         = 128
SKEW_CYCLES    = 40


def reset_outputs(cfg):
    """Control outputs with a value given for reset: every TREADY and TVALID
    low, and irq low because IRQ_ENABLE resets to zero."""
    return {"s_axis_pkt_tready": 0, "s_axis_uldesc_tready": 0, "s_axis_src_tready": 0,
            "m_axis_dl_tvalid": 0, "m_axis_ul_tvalid": 0, "irq": 0}


def idle_outputs(cfg):
    """Control outputs of the idle block after the release."""
    ctrl = ctrl_reset(cfg)
    outputs = reset_outputs(cfg)
    outputs.update({"s_axis_pkt_tready": ctrl & 1,
                    "s_axis_uldesc_tready": (ctrl >> 1) & 1,
                    "s_axis_src_tready": (1 << cfg.sources) - 1})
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
                self.error(f"{name} is {seen:#x}, not {value:#x}")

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

    async def expect(self, address, value, slverr=0, waits=None):
        data, error, seen_waits, _ = await self.read(address)
        if (data, error) != (value, slverr):
            shown = "X" if data is None else f"{data:#010x}"
            self.error(f"read of {address:#05x} returned {shown} with PSLVERR {error}, "
                       f"not {value:#010x} with PSLVERR {slverr}")
        if waits is not None and seen_waits != waits:
            self.error(f"read of {address:#05x} took {seen_waits} wait states, not {waits}")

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
@cocotb.test(**watchdog(RESET_CYCLES + IDLE_CYCLES + 400))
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
    data, slverr, waits, setup = await bench.read(ID)
    if setup != release + 1:
        bench.error(f"ID read set up in cycle {setup}, release in cycle {release}")
    if (data, slverr, waits) != (ID_VALUE, 0, read_waits(ID)):
        shown = "X" if data is None else f"{data:#010x}"
        bench.error(f"first read of ID returned {shown} with PSLVERR {slverr} after {waits} "
                    f"wait states, not {ID_VALUE:#010x} after {read_waits(ID)}")

    # Idle
    await bench.cycles(IDLE_CYCLES)

    # Reset values of the map, then unmapped addresses
    for address, value in sorted(reset_values(CFG).items()):
        await bench.expect(address, value, waits=read_waits(address))
    for address in UNMAPPED:
        assert not is_mapped(CFG, address), f"{address:#05x} is mapped"
        await bench.expect(address, 0, slverr=1)

    dut._log.info(f"released in cycle {release}, {bench.cycle + 1} cycles in all")
    bench.check()


# =============================================================================
# Traffic
# =============================================================================

def random_record(rng, method, param):
    width = param if method == METHOD_MOD else METHOD_TABLE[method][1]
    fields = [int(v) for v in rng.integers(0, 1 << width, PRB_COMPS)]
    return record_bytes(method, param, fields)


def engine_records(rng, count, k, step):
    """Records of PRBs compressed as the engine compresses them."""
    recip = fhc_model.default_recip(step)
    prbs = [traffic.qam_prb(rng, k, step), traffic.gaussian_prb(rng, 2000.0),
            traffic.extreme_prb(rng), traffic.low_level_prb(rng, 5), traffic.zero_prb(),
            traffic.gaussian_prb(rng, 300.0)]
    return [fhc_model.compress_prb(prbs[index % len(prbs)], 0x7F, k, step, recip, 12).record
            for index in range(count)]


def downlink_packets(rng):
    """(bytes, beat cuts) of four packets: engine records, one record of
    every method in partial beats, a short packet and a sequence gap."""
    packets = []

    step = 1000
    records = engine_records(rng, 4, 2, step)
    packets.append((section_header_bytes(3, 10, len(records), 0, step) + b"".join(records),
                    None))

    step = 1057
    params = [0, int(rng.integers(0, 10)), int(rng.integers(0, 10)), int(rng.integers(0, 10)),
              9, int(rng.integers(0, 16)), int(rng.integers(0, 16)), 3]
    records = [random_record(rng, method, param) for method, param in enumerate(params)]
    data = section_header_bytes(5, 200, len(records), 0, step) + b"".join(records)
    cuts = [int(rng.integers(1, 32)) for _ in range(len(data) // 16)]
    packets.append((data, cuts))

    # Three PRBs announced, one and a half sent: one record, then two fills
    records = engine_records(rng, 2, 2, step)
    data = section_header_bytes(3, 40, 3, 1, step) + records[0] + records[1][:20]
    packets.append((data, None))

    # Stream 3 expects seq 2 next
    records = engine_records(rng, 3, 3, 500)
    packets.append((section_header_bytes(3, 270, 3, 7, 500) + b"".join(records), [20]))
    return packets


def uplink_sections(env):
    """Sections of full-scale, tie and random rows on four sources, on two, on
    three with one skewed, and on one alone."""
    sections = []
    for prbs, mask, shift in ((3, 0xF, 2), (2, 0x5, 0), (4, 0xB, 1), (1, 0x2, 0)):
        data = {source: arithmetic_rows(env, 2 * prbs, shift)
                for source in range(env.cfg.sources) if (mask >> source) & 1}
        sections.append(env.section(prbs, mask, shift=shift, data=data))
    return sections


async def check_downlink(env, irq_enable):
    """Downlink beats, counters, sticky bits, DL_IDLE and irq against the
    model of the accepted packet beats."""
    model = RuDownlink(CFG)
    for accepted in env.pkt.accepted:
        if accepted.epoch == env.epoch:
            beat = accepted.item
            model.push_beat(beat.tdata, beat.tkeep, beat.tlast, accepted.cycle)
    beats = [beat for beat in env.dl.beats if beat.epoch == env.epoch]
    errors = compare_beats(model.prbs, beats)

    read = {name: await env.read_data(offset) for name, offset in DL_COUNTERS.items()}
    for method in range(METHODS):
        read[method_counter(method)] = await env.read_data(DL_METHOD_BASE + 4 * method)
    counts = model.counts()
    errors += check_counters(CFG, counts, read)

    status = await env.read_data(STATUS)
    if status & 0x7F00 != model.sticky():
        errors.append(f"STATUS downlink sticky bits {status & 0x7F00:#06x}, expected "
                      f"{model.sticky():#06x}")
    if not status & STATUS_DL_IDLE:
        errors.append(f"STATUS {status:#x}: DL_IDLE clear after the packets drained")
    await env.cycles(2)
    irq = read_int(env.dut.irq)
    want = int(bool(status & STATUS_STICKY & irq_enable))
    if irq != want:
        errors.append(f"irq {irq} with STATUS {status:#x} and IRQ_ENABLE {irq_enable:#x}, "
                      f"expected {want}")
    return model, counts, beats, errors


@cocotb.test(**watchdog(TRAFFIC_CYCLES))
async def test_traffic(dut):
    """Four downlink packets (engine records, every method in partial beats,
    a short packet and a sequence gap) and four uplink sections (four
    sources, two, three with one skewed, one alone), both paths at once with
    each output ready low in a third of cycles: every beat, the counters,
    STATUS and irq against the reference model."""
    env = RuEnv(dut, cfg=UL_CFG, seed=TRAFFIC_SEED, max_cycles=TRAFFIC_CYCLES,
                backpressure=BACKPRESSURE)
    env.expect_downlink = True

    # Downlink sink with backpressure of its own
    env.agents.remove(env.dl)
    env.dl = DlSink(env, dut, BACKPRESSURE, TRAFFIC_SEED + 1)
    env.agents.append(env.dl)

    rng = np.random.default_rng(TRAFFIC_SEED)
    await env.start()
    await env.set_window(WINDOW)
    await env.write(IRQ_ENABLE, IRQ_ENABLE_MASK)

    # Both paths at once
    for data, cuts in downlink_packets(rng):
        env.pkt.extend([PktBeat(*beat) for beat in split_beats(data, cuts)])
    sections = uplink_sections(env)
    for number, section in enumerate(sections):
        env.send_desc(section.desc)
        for source, beats in section.beats.items():
            skewed = number == 2 and source == 3
            env.send_beats(source, beats, gaps=0.1, first_gap=SKEW_CYCLES if skewed else None)

    await env.wait_for(lambda: env.pkt.empty and not env.dl.waiting, 2_000, "end of packets")
    await env.drain(limit=4_000)

    # Downlink, then uplink with its own counters and STATUS bits
    model, counts, beats, errors = await check_downlink(env, IRQ_ENABLE_MASK)
    try:
        result = await env.finish(log=dut._log)
    except AssertionError as error:
        errors.append(f"uplink: {error}")
        result = None

    # Stimulus reached the block as intended
    if counts["dl_fill"] != 2 or counts["dl_short"] != 1 or counts["dl_seq_gap"] != 1:
        errors.append(f"model counts {counts}: not 2 fills, 1 short packet and 1 gap")
    if len(model.prbs) != 4 + 8 + 3 + 3:
        errors.append(f"{len(model.prbs)} downlink PRBs in the model, not 18")
    ul_beats = sum(2 * section.desc.prb_count for section in sections)
    if result is not None and len(result.beats) != ul_beats:
        errors.append(f"{len(result.beats)} uplink beats in the model, not {ul_beats}")
    if result is not None and not result.counters["ul_saturated"][0]:
        errors.append("no uplink beat saturated")
    stalled = int(np.sum(env.traces["out_valid"] & (1 - env.traces["out_ready"])))
    dl_stalled = sum(beat.cycle - beat.valid_cycle for beat in beats)
    if not stalled or not dl_stalled:
        errors.append(f"{dl_stalled} downlink and {stalled} uplink cycles with a beat "
                      "waiting for TREADY, not both above zero")
    dut._log.info(f"{len(beats)} downlink and {len(env.epoch_beats())} uplink beats taken, "
                  f"{dl_stalled} downlink and {stalled} uplink cycles stalled, "
                  f"{env.cycle + 1} cycles in all")
    assert not errors, "\n".join(errors)
