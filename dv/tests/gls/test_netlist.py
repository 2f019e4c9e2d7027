# =============================================================================
# test_netlist.py : synthesized top from X, reset and mixed traffic
# =============================================================================

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import tb.env
from model import fhc_model, traffic
from tb import FhcEnv, ModelChecker, SectionMaker
from tb.signals import Driver, read_int

PERIOD_PS = 2500
PERIOD_NS = PERIOD_PS / 1000
RESET_CYCLES = 4
IDLE_CYCLES = 16
TRAFFIC_CYCLES = 8000

# The netlist keeps no check_res net, so the inline check results are neither
# collected nor compared here. Packets, counters and protocol are still checked.
COMPARE_CHECK_RESULTS = False

CONTROL_OUTPUTS = (
    "s_axis_iq_tready",
    "s_axis_desc_tready",
    "m_axis_egress_tvalid",
    "m_axis_egress_tlast",
    "m_axis_egress_tkeep",
    "apb_pready",
    "apb_pslverr",
    "irq",
)

INPUTS = (
    "s_axis_iq_tvalid", "s_axis_iq_tdata", "s_axis_iq_tuser", "s_axis_iq_tlast",
    "s_axis_desc_tvalid", "s_axis_desc_tdata", "m_axis_egress_tready",
    "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata",
    "apb_pstrb", "apb_pprot",
)

# Stream and budget
STREAMS = {0: 12, 3: 4, 6: 20, 9: 8, 13: 31}


def watchdog(cycles):
    return dict(timeout_time=cycles * PERIOD_NS, timeout_unit="ns")


# =============================================================================
# Reset from X
# =============================================================================

# This test must stay first in the module, as only the first test sees the
# netlist in its unknown start state.
@cocotb.test(**watchdog(RESET_CYCLES + IDLE_CYCLES + 4))
async def test_reset_from_x(dut):
    """Every control output is known during reset, from the release on and
    after idle cycles, with every register and macro word starting at X."""
    rst_n = Driver(dut.rst_n, 0)
    for name in INPUTS:
        Driver(getattr(dut, name), 0)
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start(start_high=False))

    unknown = {}
    for cycle in range(RESET_CYCLES + IDLE_CYCLES):
        await FallingEdge(dut.clk)
        if cycle == RESET_CYCLES:
            rst_n.set(1)
        phase = "in reset" if cycle < RESET_CYCLES else "after release"
        await ReadOnly()
        for name in CONTROL_OUTPUTS:
            signal = getattr(dut, name)
            if read_int(signal) is None:
                unknown.setdefault(name, []).append((cycle, phase, str(signal.value)))

    if unknown:
        lines = []
        for name, seen in unknown.items():
            cycle, phase, value = seen[0]
            lines.append(f"{name} = {value} from cycle {cycle} ({phase}), "
                         f"{len(seen)} of {RESET_CYCLES + IDLE_CYCLES} cycles")
        raise AssertionError("control outputs unknown (reset released at cycle "
                             f"{RESET_CYCLES}):\n  " + "\n  ".join(lines))


# =============================================================================
# Mixed traffic
# =============================================================================

class CheckResultsSkipped:
    """Stands in for the check result monitor, whose net is not in the
    netlist."""

    def __init__(self, env, dut):
        self.results = []

    def sample(self, cycle):
        pass


class NetlistChecker(ModelChecker):
    def _compare_checks(self, result, final):
        if COMPARE_CHECK_RESULTS:
            super()._compare_checks(result, final)


def mixed_sections(rng, maker):
    """Sections that each force one kind of record, then a few with the full
    mask, over five streams."""
    sections = [
        maker.make(0, [traffic.gaussian_prb(rng, 2000) for _ in range(4)], mask=0x6A),
        maker.make(3, [traffic.low_level_prb(rng, bits) for bits in (6, 9, 12, 14)],
                   mask=0x14),
        maker.make(6, [traffic.qam_prb(rng, 2, 1000) for _ in range(4)], mask=0x01,
                   qam_bits=2, step=1000),
        maker.make(9, [traffic.gaussian_prb(rng, 5000) for _ in range(3)], mask=0x00),
        maker.make(13, [traffic.qam_prb(rng, 3, 700), traffic.gaussian_prb(rng, 300),
                        traffic.zero_prb(), traffic.extreme_prb(rng)],
                   mask=0x7F, qam_bits=3, step=700, start_prb=100),
        maker.make(0, [traffic.gaussian_prb(rng, 12000) for _ in range(3)], mask=0x02,
                   start_prb=4),
        maker.make(3, [traffic.low_level_prb(rng, 16) for _ in range(3)], mask=0x04,
                   start_prb=200),
        maker.make(6, [traffic.extreme_prb(rng) for _ in range(3)], mask=0x7E,
                   start_prb=40),
        maker.make(9, [traffic.gaussian_prb(rng, 30) for _ in range(2)], mask=0x7E),
    ]
    return sections


@cocotb.test(**watchdog(TRAFFIC_CYCLES))
async def test_mixed_traffic(dut):
    """BFP, mu-law, modulation and passthrough sections on five streams with
    the egress ready low in a fifth of cycles, every packet against the model."""
    if not COMPARE_CHECK_RESULTS:
        tb.env.CheckMonitor = CheckResultsSkipped
    env = FhcEnv(dut, backpressure=0.2, seed=17, max_cycles=TRAFFIC_CYCLES)
    await env.start()
    checker = NetlistChecker(env)

    for stream, budget in STREAMS.items():
        await env.set_stream(stream, 1, budget)
    rng = np.random.default_rng(909)
    sections = mixed_sections(rng, SectionMaker())
    env.send_all(sections)

    # A short hold of the egress as well
    await env.cycles(60)
    env.egress.hold = True
    await env.cycles(40)
    env.egress.hold = False

    final = await checker.finish(streams=sorted(STREAMS), drain_limit=TRAFFIC_CYCLES)

    kinds = {fhc_model.METHODS[prb.method][0] for packet in final.packets
             for prb in packet.prbs}
    dut._log.info(f"{len(final.packets)} packets, record kinds {sorted(kinds)}, egress "
                  f"ready low {env.egress.ready_low} cycles, {env.cycle} cycles in all")
    assert len(final.packets) == len(sections)
    missing = {"bfp", "mu", "mod", "pass"} - kinds
    assert not missing, f"record kinds never sent: {sorted(missing)}"
