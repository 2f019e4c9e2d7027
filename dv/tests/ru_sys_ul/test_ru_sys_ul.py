# =============================================================================
# test_ru_sys_ul.py : RU uplink output compressed by the engine
# =============================================================================

import cocotb

from model import fhc_model
from model.scoreboard import compare_packet
from tb.apb import ApbMaster
from tb.axis import DescItem, DescSource, EgressSink
from tb.ru_ul_env import RuEnv, send_plan, watchdog

LINK = ("ul_tvalid", "ul_tready", "ul_tdata", "ul_tuser", "ul_tlast")
RESET_LOW = ("s_axis_uldesc_tready", "s_axis_src_tready", "ul_tvalid",
             "s_axis_desc_tready", "m_axis_egress_tvalid")
MASKS = (0x7E, 0x7F, 0x02, 0x10, 0x40, 0x0A, 0x00)

# The engine's energy-sum assertion looks at pipeline registers without a
# reset, and fired in the first cycle after a 4-cycle reset from a random
# start, so both blocks are held in reset for 8 cycles.
RESET_CYCLES = 8


class Prefixed:
    """The engine's APB signals under the names the master expects."""

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix

    def __getattr__(self, name):
        return getattr(self._dut, self._prefix + name)


class SysEnv(RuEnv):
    def __init__(self, dut, seed, cycles, backpressure=0.0):
        super().__init__(dut, seed=seed, max_cycles=cycles, out_names=LINK, monitor=True,
                         downlink=False, reset_low=RESET_LOW)
        self.engine_desc = DescSource(self, dut)
        self.egress = EgressSink(self, dut, backpressure, seed)
        self.engine_apb = ApbMaster(self, Prefixed(dut, "fhc_"))
        self.agents += [self.engine_desc, self.egress, self.engine_apb]
        self.engine_descs = []

    def engine_descriptor(self, section, stream, mask):
        """The engine's descriptor of an RU section, with the same tag."""
        desc = section.desc
        qam, step = (2, 1000) if mask & 1 else (0, 0)
        value = fhc_model.Descriptor(stream=stream, start_prb=desc.start_prb,
                                     prb_count=desc.prb_count, mask=mask, qam_bits=qam,
                                     step=step, recip=fhc_model.default_recip(step),
                                     tag=desc.tag).pack()
        self.engine_descs.append(value)
        self.engine_desc.push(DescItem(value))

    def check_engine(self, result):
        """Engine egress against the engine model fed with the RU model's
        uplink samples."""
        engine = fhc_model.Engine()
        for value in self.engine_descs:
            engine.push_descriptor(value)
        for beat in result.beats:
            engine.push_beat(beat.tdata, beat.tuser & 0x1F, beat.tlast)
        errors = []
        packets = self.egress.packets
        if len(packets) != len(engine.packets):
            errors.append(f"{len(packets)} packets, expected {len(engine.packets)}")
        for number, (want, got) in enumerate(zip(engine.packets, packets)):
            problems = compare_packet(want, got.data)
            if problems:
                errors.append(f"packet {number} (stream {want.stream} seq {want.seq}): "
                              + "; ".join(problems[:3]))
        errors += [f"engine {name} count {value}" for name, value in engine.errors.items()
                   if value]
        return errors, engine


def describe(env, plan, rng):
    for section, with_desc, _ in plan:
        if with_desc:
            env.engine_descriptor(section, int(rng.integers(0, 16)), int(rng.choice(MASKS)))


async def finish(env, dut):
    await env.drain(limit=8_000)
    await env.wait_for(lambda: not env.egress.in_packet, 500, "end of the last packet")
    await env.cycles(100)
    result = await env.finish(log=dut._log)
    errors, engine = env.check_engine(result)
    dut._log.info(f"{len(env.egress.packets)} packets, {len(result.beats)} uplink beats")
    assert not errors, "\n".join(errors[:20])
    return result, engine


@cocotb.test(**watchdog(6_000))
async def test_sys_uplink_compressed(dut):
    """Sections of one to twelve PRBs from four sources with skew, gaps,
    lost sections, short and long sections and output backpressure from
    the engine: the uplink link against the RU model, and every packet of
    the engine against the engine model fed with the RU model's samples."""
    env = SysEnv(dut, seed=71, cycles=6_000, backpressure=0.2)
    await env.start(reset_cycles=RESET_CYCLES)
    rng = env.rng
    plan = []
    for _ in range(40):
        section = env.section(int(rng.integers(1, 13)), int(rng.integers(1, 16)),
                              shift=int(rng.integers(0, 3)), low=-12000, high=12000)
        fates = {s: str(rng.choice(("normal", "lost", "short_tlast", "long_tlast"),
                                   p=(0.85, 0.05, 0.05, 0.05))) for s in section.beats}
        plan.append((section, True, fates))
    plan.append((env.section(1, 0xF), True, {}))
    describe(env, plan, rng)
    send_plan(env, plan, gaps=0.05)
    await finish(env, dut)


@cocotb.test(**watchdog(5_000))
async def test_sys_sixteen_zero_sections(dut):
    """RU-3 through the engine: sixteen consecutive sections whose sources
    have all lost them go out as zeros with consecutive tags, and the
    engine pairs every later section with its own descriptor."""
    env = SysEnv(dut, seed=72, cycles=5_000)
    await env.start(reset_cycles=RESET_CYCLES)
    rng = env.rng
    plan = [(env.section(3, 0xF, low=-8000, high=8000), True, {})]
    plan += [(env.section(int(rng.integers(1, 5)), int(rng.integers(1, 16))), True,
              {s: "lost" for s in range(4)}) for _ in range(16)]
    plan += [(env.section(int(rng.integers(1, 9)), 0xF, low=-8000, high=8000), True, {})
             for _ in range(10)]
    describe(env, plan, rng)
    send_plan(env, plan)
    result, engine = await finish(env, dut)
    zero = [section.number for section in result.sections if section.zero]
    assert zero == list(range(1, 17)), f"zero sections {zero}"
    assert len(engine.packets) == len(plan)
