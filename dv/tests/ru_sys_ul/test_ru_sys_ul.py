# =============================================================================
# test_ru_sys_ul.py : RU uplink output compressed by the engine
# =============================================================================

import cocotb

from model import fhc_model
from model.scoreboard import compare_packet
from tb import apb, ru_regs
from tb.apb import ApbMaster
from tb.axis import Accepted, DescItem, DescSource, EgressSink, IqBeat
from tb.checker import ModelChecker
from tb.ru_ul_env import RuEnv, figure, send_plan, watchdog
from tb.signals import read_bit
from tb.sys_reset import ResetDomain

LINK = ("ul_tvalid", "ul_tready", "ul_tdata", "ul_tuser", "ul_tlast")
RU_RESET_LOW = ("s_axis_uldesc_tready", "s_axis_src_tready", "ul_tvalid")
ENGINE_RESET_LOW = ("s_axis_desc_tready", "m_axis_egress_tvalid", "ul_tready")
MASKS = (0x7E, 0x7F, 0x02, 0x10, 0x40, 0x0A, 0x00)

# Engine descriptors sent ahead of the link's marked beats. After a reset of
# the RU block its master takes up the tags after the last engine descriptor
# sent, so the engine meets a tag jump of at most LEAD, within its tag rule
LEAD = 4


class Prefixed:
    """The engine's APB signals under the names the master expects."""

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix

    def __getattr__(self, name):
        return getattr(self._dut, self._prefix + name)


class LinkGuard:
    """Flags a link transfer in a cycle in which either block is still in
    reset, release cycle included, since the monitor records none there."""

    def __init__(self, env, dut):
        self.env = env
        self.tvalid = dut.ul_tvalid
        self.tready = dut.ul_tready

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if not (self.env.in_reset or self.env.engine.in_reset) or cycle == 0:
            return
        if read_bit(self.tvalid) and read_bit(self.tready):
            self.env.violation(f"cycle {cycle}: link beat taken while a block is in reset")


class DescFeeder:
    """Sends the engine's descriptors of a list in order, at most LEAD ahead
    of the marked beats that the link has carried."""

    def __init__(self, env):
        self.env = env
        self.values = []
        self.next = 0
        self.marks = 0
        self.seen = 0
        self.retired = 0

    def count_marks(self):
        beats = self.env.out.beats
        while self.seen < len(beats):
            self.marks += beats[self.seen].tuser & 1
            self.seen += 1

    def drive(self, cycle):
        self.count_marks()
        if self.env.engine.in_reset:
            return
        while self.next < len(self.values) and self.next - self.marks - self.retired < LEAD:
            self.env.engine_desc.push(DescItem(self.values[self.next]))
            self.next += 1

    def sample(self, cycle):
        pass


class SysEnv(RuEnv):
    """The RU uplink environment with the engine behind the link. Each block
    has its own reset (rst_n and fhc_rst_n), and the masters and the slave
    of each block's ports are reset with it only."""

    def __init__(self, dut, seed, cycles, backpressure=0.0):
        super().__init__(dut, seed=seed, max_cycles=cycles, out_names=LINK, monitor=True,
                         downlink=False, reset_low=RU_RESET_LOW)
        self.engine = ResetDomain(self, "engine", dut.fhc_rst_n, reset_low=ENGINE_RESET_LOW,
                                  ready_after=("s_axis_desc_tready", "ul_tready"))
        self.engine_desc, self.egress, self.engine_apb = self.engine.add(
            DescSource(self.engine, dut), EgressSink(self.engine, dut, backpressure, seed),
            ApbMaster(self.engine, Prefixed(dut, "fhc_")))
        self.feeder = DescFeeder(self)
        self.agents = ([self.engine.front, self.feeder] + self.agents
                       + [self.engine_desc, self.egress, self.engine_apb,
                          LinkGuard(self, dut), self.engine.back])
        self.engine_descs = []
        self.config_log = []

    async def start(self, reset_cycles=1):
        self.engine.start(reset_cycles)
        await super().start(reset_cycles)

    def engine_value(self, section, stream, mask):
        """The engine's descriptor of an RU section, with the same tag."""
        desc = section.desc
        qam, step = (2, 1000) if mask & 1 else (0, 0)
        return fhc_model.Descriptor(stream=stream, start_prb=desc.start_prb,
                                    prb_count=desc.prb_count, mask=mask, qam_bits=qam,
                                    step=step, recip=fhc_model.default_recip(step),
                                    tag=desc.tag).pack()

    def engine_descriptor(self, section, stream, mask):
        value = self.engine_value(section, stream, mask)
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


class EngineView:
    """The engine's descriptors, the link's beats and the engine's epoch
    under the names the model checker reads."""

    class _Link:
        def __init__(self, accepted):
            self.accepted = accepted

    def __init__(self, env):
        self.desc = env.engine_desc
        self.config_log = env.config_log
        self.epoch = env.engine.epoch
        self.iq = self._Link([
            Accepted(beat.cycle, env.engine.epoch_at(beat.cycle),
                     IqBeat(beat.tdata, beat.tuser & 0x1F, beat.tlast))
            for beat in env.out.beats])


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
    await env.start()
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
    await env.start()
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


# =============================================================================
# Reset of one block in traffic
# =============================================================================

POINTS = ("header", "record", "last", "between")


def queue_plan(env, rng, count):
    """Queues sections of two to eight PRBs from every source, and their
    engine descriptors on the feeder."""
    plan = []
    for _ in range(count):
        section = env.section(int(rng.integers(2, 9)), 0xF, shift=int(rng.integers(0, 3)),
                              low=-12000, high=12000)
        env.feeder.values.append(env.engine_value(section, int(rng.integers(0, 16)),
                                                  int(rng.choice(MASKS))))
        env.send(section, gaps=0.05)
        plan.append(section)
    return plan


class LinkPosition:
    """Where the link stands in its sections, updated once a cycle."""

    def __init__(self, env):
        self.env = env
        self.seen = 0
        self.sections = 0
        self.position = 0

    def update(self):
        beats = self.env.out.beats
        taken = None
        while self.seen < len(beats):
            beat = beats[self.seen]
            taken = (self.sections, self.position, beat.tlast)
            self.seen += 1
            if beat.tlast:
                self.sections += 1
                self.position = 0
            else:
                self.position += 1
        return taken if taken is not None and beats[-1].cycle == self.env.cycle else None


def reset_point(env, link, plan, point, warm):
    """A condition that holds in the sample phase of the cycle after which
    a reset must cut the link at a point: right after the marked beat of a
    section, right after a later beat inside it, right after its last beat
    but one, or right after its last beat."""

    def condition():
        taken = link.update()
        if link.sections < warm or taken is None:
            return False
        section, position, last = taken
        length = plan[section].length
        if point == "header":
            return position == 0 and not last
        if point == "record":
            return 0 < position < length - 2
        if point == "last":
            return position == length - 2
        return bool(last)

    return condition


def compare_engine(env, epochs):
    """Egress packets of every engine epoch against the engine model fed
    with the link's beats. An epoch ended by a reset may stop early, and a
    packet cut by it must be a prefix of its expected packet."""
    errors = []
    for result in epochs:
        label = f"engine epoch {result.epoch}"
        final = result.epoch == epochs[-1].epoch
        observed = [p for p in env.egress.packets if p.epoch == result.epoch]
        expected = result.packets
        if final and len(observed) != len(expected) or len(observed) > len(expected):
            errors.append(f"{label}: {len(observed)} packets, the model expects "
                          f"{len(expected)}")
        for number, (want, got) in enumerate(zip(expected, observed)):
            problems = compare_packet(want, got.data)
            if problems:
                errors.append(f"{label}: packet {number} (stream {want.stream} seq "
                              f"{want.seq}): " + "; ".join(problems[:3]))
        for packet in (p for p in env.egress.cut_packets if p.epoch == result.epoch):
            number = len(observed)
            if number >= len(expected) or not expected[number].data.startswith(packet.data):
                errors.append(f"{label}: packet cut by reset is not a prefix of packet "
                              f"{number}")
    return errors


async def engine_registers(env, want):
    errors = []
    for name, address in apb.ERROR_COUNTERS.items():
        value = await env.engine_apb.read_data(address)
        if value != want.get(name, 0):
            errors.append(f"engine ERR_{name.upper()}: expected {want.get(name, 0)}, "
                          f"got {value}")
    return errors


async def run_reset(dut, seed, block, point, cycles=9_000):
    """Sections through both blocks with one block reset for one cycle at a
    point of the link, and an APB access to it in the first cycle after the
    reset."""
    env = SysEnv(dut, seed=seed, cycles=cycles, backpressure=0.2)
    await env.start()
    rng = env.rng
    plan = queue_plan(env, rng, 24)
    link = LinkPosition(env)
    await env.wait_for(reset_point(env, link, plan, point, warm=4), 5_000,
                       f"reset point {point}")
    cut = not env.out.beats[-1].tlast
    env.feeder.count_marks()
    marks = env.feeder.marks
    errors = []
    if block == "ru":
        # The RU block's masters lose the queued sections, so the engine
        # descriptors sent for them are stale, and the next tags follow
        # the last descriptor sent
        stale = env.feeder.next - marks - env.feeder.retired
        del env.feeder.values[env.feeder.next:]
        env.feeder.retired += stale
        env.next_tag = (plan[env.feeder.next - 1].desc.tag + 1) & 0xF
        await env.reset(1)
        release = env.cycle
        result = await env.read(ru_regs.ID)
        if result.cycle - 1 - result.waits != release + 1:
            errors.append(f"RU access started in cycle {result.cycle - 1 - result.waits}, "
                          f"release in cycle {release}")
        if result.data != ru_regs.ID_VALUE or result.slverr:
            errors.append(f"RU ID read {result.data:#x} slverr {result.slverr} in the first "
                          "cycle after reset")
        queue_plan(env, rng, 10)
        want = {"short": int(cut), "orphan_desc": stale}
    else:
        await env.engine.reset(1)
        env.feeder.next = marks
        env.feeder.retired = 0
        release = env.engine.releases[-1]
        stream, budget = int(rng.integers(0, 16)), int(rng.integers(0, 32))
        result = await env.engine_apb.write(apb.stream_cfg(stream), 1 | budget << 8)
        env.config_log.append((result.cycle, env.engine.epoch, "stream",
                               (stream, True, budget)))
        if result.cycle - 1 - result.waits != release + 1:
            errors.append(f"engine access started in cycle {result.cycle - 1 - result.waits}"
                          f", release in cycle {release}")
        value = await env.engine_apb.read_data(apb.stream_cfg(stream))
        if result.slverr or value != 1 | budget << 8:
            errors.append(f"engine STREAM_CFG[{stream}] reads {value:#x} after a write of "
                          f"{1 | budget << 8:#x} in the first cycle after reset")
        want = None
    await env.drain(limit=6_000)
    await env.wait_for(lambda: not env.egress.in_packet, 500, "end of the last packet")
    await env.cycles(100)

    epochs = ModelChecker(EngineView(env)).replay()
    errors += compare_engine(env, epochs)
    if want is None:
        after = [beat for beat in env.out.beats if env.engine.epoch_at(beat.cycle) == 1]
        first = next((n for n, beat in enumerate(after) if beat.tuser & 1), len(after))
        want = {"unmarked": first}
    if epochs[-1].errors != {name: want.get(name, 0) for name in epochs[-1].errors}:
        errors.append(f"engine model errors {epochs[-1].errors}, the specification gives "
                      f"{want}")
    errors += await engine_registers(env, want)
    try:
        await env.finish(log=dut._log)
    except AssertionError as error:
        errors.append(f"RU against its model: {error}")
    figure(dut._log, "engine_packets", len(env.egress.packets))
    dut._log.info(f"{block} reset after link section {link.sections} "
                  f"({'cut' if cut else 'not cut'}), engine errors {want}")
    assert not errors, "\n".join(errors[:20])


@cocotb.test(**watchdog(9_000))
@cocotb.parametrize(point=POINTS)
async def test_sys_ru_reset_in_section(dut, point):
    """The RU block alone reset for one cycle at a point of an uplink section
    while the engine runs on: the engine closes the cut section short at
    the next mark, drops the descriptors of the lost sections as orphans,
    and pairs every later section with its own descriptor."""
    await run_reset(dut, 81 + POINTS.index(point), "ru", point)


@cocotb.test(**watchdog(9_000))
@cocotb.parametrize(point=POINTS)
async def test_sys_engine_reset_in_section(dut, point):
    """The engine alone reset for one cycle at a point of an uplink section
    while the RU block runs on: the engine discards the rest of the section
    as unmarked beats, and every later section is compressed whole and in
    order."""
    await run_reset(dut, 85 + POINTS.index(point), "engine", point)
