# =============================================================================
# test_ru_sys_dl.py : engine and RU block, every sample against the engine
# =============================================================================

import cocotb
import numpy as np

from model import traffic
from model.ru_dl_model import ID, ID_VALUE, DlPrb, compare_beats, ctrl_reset
from tb import apb
from tb.apb import ApbMaster
from tb.axis import DescSource, IqSource
from tb.checker import ModelChecker
from tb.ru_dl_env import PacketMonitor, RuDlEnv, figure, watchdog
from tb.sections import SectionMaker
from tb.signals import read_bit
from tb.sys_reset import ResetDomain

MASKS = (0x7F, 0x7E, 0x02, 0x04, 0x08, 0x10, 0x20, 0x40, 0x0A, 0x14, 0x60, 0x00)
KINDS = ("qam", "qam_off", "gauss", "low", "zero", "extreme")


# =============================================================================
# Environment
# =============================================================================

class LinkGuard:
    """Flags a packet transfer in a cycle in which either block is still in
    reset, release cycle included, since the monitor records none there."""

    def __init__(self, env, dut):
        self.env = env
        self.tvalid = dut.pkt_tvalid
        self.tready = dut.pkt_tready

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if not (self.env.in_reset or self.env.engine.in_reset) or cycle == 0:
            return
        if read_bit(self.tvalid) and read_bit(self.tready):
            self.env.violation(f"cycle {cycle}: packet beat taken while a block is in reset")


class EngineView:
    """The engine's transfers and epoch under the names the model checker
    reads."""

    def __init__(self, env):
        self.desc = env.desc
        self.iq = env.iq
        self.config_log = env.config_log
        self.epoch = env.engine.epoch


class SysEnv(RuDlEnv):
    """The RU environment with the engine's sample, descriptor and APB
    masters in front, and a monitor on the packets between the blocks. The
    engine has a reset of its own (fhc_rst_n), and its masters are reset
    with it only."""

    def __init__(self, dut, seed, max_cycles, backpressure):
        super().__init__(dut, seed=seed, max_cycles=max_cycles, backpressure=backpressure,
                         drive_packets=False, apb_prefix="ru_apb")
        self.engine = ResetDomain(self, "engine", dut.fhc_rst_n,
                                  reset_low=("s_axis_iq_tready", "s_axis_desc_tready",
                                             "pkt_tvalid"),
                                  ready_after=("s_axis_iq_tready", "s_axis_desc_tready"))
        self.iq, self.desc, self.fhc_apb = self.engine.add(
            IqSource(self.engine, dut), DescSource(self.engine, dut),
            ApbMaster(self.engine, dut))
        self.monitor = PacketMonitor(self, dut, "pkt")
        self.config_log = []
        self.agents = ([self.engine.front, self.iq, self.desc] + self.agents
                       + [self.fhc_apb, self.monitor, LinkGuard(self, dut), self.engine.back])
        self.handles.update({"pkt_valid": dut.pkt_tvalid, "pkt_ready": dut.pkt_tready})
        self.reset_low = ["pkt_tready", "m_axis_dl_tvalid"]
        self.ready_after_reset = []

    async def start(self, reset_cycles=1):
        self.engine.start(reset_cycles)
        await super().start(reset_cycles)

    def _begin_reset(self):
        # The RU block's reset leaves the engine's masters running
        self.in_reset = True
        self.rst_n.set(0)
        self.resets.append(self.cycle)
        self.epoch += 1
        self.dl_enable = bool(self.cfg.dl_enable_reset)
        self.ctrl = ctrl_reset(self.cfg)
        self.irq_enable = 0
        self.seq = [0] * 16
        self.out.reset()
        self.apb.reset()

    def _check_ready(self, cycle):
        super()._check_ready(cycle)
        if self.dl_enable and read_bit(self.dut.pkt_tready) != 1:
            self.violation(f"cycle {cycle}: pkt_tready not high at the first edge after "
                           "reset")

    def send_section(self, section):
        self.desc.push(section.desc_item())
        self.iq.extend(section.beats)

    async def set_stream(self, stream, enable, budget):
        result = await self.fhc_apb.write(apb.stream_cfg(stream),
                                          (int(enable) & 1) | ((budget & 0x1F) << 8))
        self.config_log.append((result.cycle, self.engine.epoch, "stream",
                                (stream, bool(enable), budget)))
        return result

    async def drain(self, quiet=64, limit=30_000):
        await self.wait_for(lambda: self.iq.empty and self.desc.empty, limit,
                            "end of sample traffic")
        start = self.cycle
        await self.wait_for(
            lambda: (not self.out.waiting and self.cycle - max(
                self.out.last_activity, start,
                self.monitor.accepted[-1].cycle if self.monitor.accepted else 0) >= quiet),
            limit, "quiet output")

    def link_packets(self, engine_epoch):
        """The link's packets sent in an engine epoch, as bytes, and the
        bytes of a packet that the epoch's end cut off."""
        packets, current = [], bytearray()
        for accepted in self.monitor.accepted:
            if self.engine.epoch_at(accepted.cycle) != engine_epoch:
                continue
            beat = accepted.item
            count = bin(beat.tkeep).count("1")
            current += beat.tdata.to_bytes(32, "little")[:count]
            if beat.tlast:
                packets.append(bytes(current))
                current = bytearray()
        return packets, bytes(current)


def class_prb(rng, kind, k, step):
    if kind == "qam":
        return traffic.qam_prb(rng, k, step)
    if kind == "qam_off":
        return traffic.qam_prb_off_by_one(rng, k, step)
    if kind == "gauss":
        return traffic.gaussian_prb(rng, float(rng.choice([30, 300, 2000, 6000, 12000])))
    if kind == "low":
        return traffic.low_level_prb(rng, int(rng.integers(1, 17)))
    if kind == "zero":
        return traffic.zero_prb()
    return traffic.extreme_prb(rng)


def engine_expected(packets):
    """The RU output PRBs that the engine's inline results give, packet by
    packet."""
    prbs = []
    for number, packet in enumerate(packets):
        for index, result in enumerate(packet.prbs):
            prbs.append(DlPrb(comps=list(result.recon), stream=packet.stream,
                              prb=packet.start_prb + index, seq=packet.seq, fill=False,
                              first=index == 0, last=index == packet.prb_count - 1,
                              ready_cycle=0, section=number, packet=number,
                              method=result.method, param=result.param))
    return prbs


def queue_sections(env, rng, maker, sections, gaps, counts=(1, 2, 4, 8, 16)):
    """Queues sections of every traffic class with random streams, masks,
    lengths and sample gaps."""
    for number in range(sections):
        k = number % 5 + 1
        step = int(rng.choice([1, 3, 32767 // ((1 << k) - 1), int(rng.integers(1, 32767
                                                                               >> k))]))
        kind = KINDS[number % len(KINDS)]
        count = int(rng.choice(counts))
        prbs = [class_prb(rng, kind if rng.random() < 0.7 else str(rng.choice(KINDS)), k,
                          step) for _ in range(count)]
        mask = int(rng.choice(MASKS)) | (1 if kind.startswith("qam") else 0)
        section = maker.make(int(rng.integers(0, 16)), prbs, mask=mask, qam_bits=k,
                             step=step, start_prb=int(rng.integers(0, 273 - count + 1)))
        for beat in section.beats[1:]:
            beat.gap = int(rng.integers(1, 12)) if rng.random() < gaps else 0
        env.send_section(section)


async def run(dut, seed, sections, gaps, cycles):
    env = SysEnv(dut, seed, cycles, backpressure=0.5)
    await env.start()
    rng = np.random.default_rng(seed)
    for stream in range(16):
        await env.set_stream(stream, 1, int(rng.integers(0, 32)))
    queue_sections(env, rng, SectionMaker(), sections, gaps)
    await env.drain()

    checker = ModelChecker(EngineView(env))
    final = checker.replay()[-1]
    expected = engine_expected(final.packets)
    errors = [f"against the engine: {text}"
              for text in compare_beats(expected, env.outputs())]
    streams = {}
    for prb in expected:
        streams.setdefault(prb.stream, []).append(prb)
    beats = env.outputs()
    for stream, wanted in streams.items():
        got = [(b.tuser >> 14) & 0x3FF for b in beats[0::2] if (b.tuser >> 1) & 0xF == stream]
        if got != [prb.seq for prb in wanted]:
            errors.append(f"stream {stream}: PRBs out of order, sequence numbers {got[:8]}")
    try:
        model = await env.finish(log=dut._log)
    except AssertionError as error:
        errors.append(str(error))
        model = None
    if model is not None:
        counts = model.counts()
        if counts["dl_seq_gap"] or model.counts()["dl_fill"]:
            errors.append(f"the RU model sees gaps or fills in engine traffic: {counts}")
    partial = sum(1 for a in env.monitor.accepted
                  if not a.item.tlast and a.item.tkeep != 0xFFFF_FFFF)
    figure(dut._log, "engine_packets", len(final.packets))
    figure(dut._log, "engine_prbs_checked", len(expected))
    figure(dut._log, "flush_partial_beats_inside_packets", partial)
    methods = sorted({prb.method for prb in expected})
    dut._log.info(f"methods sent by the engine: {methods}")
    assert not errors, "\n".join(errors[:20])
    return expected, partial


# =============================================================================
# Reset of one block in traffic
# =============================================================================

POINTS = ("header", "record", "last", "between")


class LinkPosition:
    """Where the link stands in its packets, updated once a cycle."""

    def __init__(self, env):
        self.env = env
        self.seen = 0
        self.packets = 0
        self.position = 0

    def update(self):
        accepted = self.env.monitor.accepted
        taken = None
        while self.seen < len(accepted):
            beat = accepted[self.seen].item
            taken = (self.position, beat.tlast)
            self.seen += 1
            if beat.tlast:
                self.packets += 1
                self.position = 0
            else:
                self.position += 1
        return taken if taken is not None and accepted[-1].cycle == self.env.cycle else None


def reset_point(env, link, point, warm):
    """A condition that holds in the sample phase of the cycle after which
    a reset must cut the link at a point: right after the first beat of a
    packet, right after a later beat inside a packet, while the last beat of
    a packet waits on the bus, or right after the last beat of a packet."""
    dut = env.dut

    def condition():
        taken = link.update()
        if link.packets < warm:
            return False
        if point == "last":
            return (link.position > 0 and read_bit(dut.pkt_tvalid) == 1
                    and read_bit(dut.pkt_tlast) == 1 and read_bit(dut.pkt_tready) == 0)
        if taken is None:
            return False
        position, last = taken
        if point == "header":
            return position == 0 and not last
        if point == "record":
            return position > 0 and not last
        return bool(last)

    return condition


async def stall_output(env, rng, found):
    """Holds the RU output in bursts, so that the link backs up and stops
    on beats that move from burst to burst, until a reset point is found."""
    while not found[0]:
        env.out.hold = True
        await env.cycles(int(rng.integers(30, 60)))
        if found[0]:
            break
        env.out.hold = False
        await env.cycles(int(rng.integers(1, 8)))


def prbs_before(model, packet):
    return sum(1 for prb in model.prbs if prb.packet < packet)


def describe_outcome(model, number):
    if number >= len(model.packets):
        return "no packet"
    outcome = model.packets[number]
    header = "no header" if outcome.header is None else (
        f"header stream {outcome.header['stream']} start {outcome.header['start_prb']} "
        f"count {outcome.header['prb_count']} seq {outcome.header['seq']}")
    return (f"{header}, error {outcome.error}, {outcome.records} records, "
            f"{outcome.prbs} PRBs")


def check_link(env, engine_epochs):
    """The link bytes of every engine epoch against the engine model's
    packets. A packet cut by the engine's reset must be a prefix of its
    expected packet when the model has one."""
    errors = []
    last = len(engine_epochs) - 1
    for result in engine_epochs:
        sent, cut = env.link_packets(result.epoch)
        want = [packet.data for packet in result.packets]
        label = f"engine epoch {result.epoch}"
        for number, data in enumerate(sent):
            if number >= len(want):
                errors.append(f"{label}: link packet {number} has no engine packet")
            elif data != want[number]:
                errors.append(f"{label}: link packet {number} differs from the engine model")
        if result.epoch == last:
            if cut or len(sent) != len(want):
                errors.append(f"{label}: {len(sent)} link packets and {len(cut)} cut bytes, "
                              f"the engine model sends {len(want)} packets")
        elif cut and len(sent) < len(want) and not want[len(sent)].startswith(cut):
            errors.append(f"{label}: the cut packet is not a prefix of its engine packet")
    return errors


async def check_engine_registers(env, final):
    errors = []
    for name, address in apb.ERROR_COUNTERS.items():
        value = await env.fhc_apb.read_data(address)
        if value != final.errors[name]:
            errors.append(f"engine ERR_{name.upper()}: expected {final.errors[name]}, "
                          f"got {value}")
    return errors


async def first_access_ru(env):
    """A read of the RU block's ID register from the first cycle after its
    release."""
    release = env.releases[-1]
    result = await env.read(ID)
    start = result.cycle - 1 - result.waits
    errors = []
    if start != release + 1:
        errors.append(f"RU access started in cycle {start}, release in cycle {release}")
    if result.data != ID_VALUE or result.slverr:
        errors.append(f"RU ID read {result.data:#x} slverr {result.slverr} in the first "
                      "cycle after reset")
    return errors


async def first_access_engine(env, rng):
    """A STREAM_CFG write to the engine from the first cycle after its
    release, read back."""
    release = env.engine.releases[-1]
    stream, budget = int(rng.integers(0, 16)), int(rng.integers(0, 32))
    result = await env.set_stream(stream, 1, budget)
    start = result.cycle - 1 - result.waits
    errors = []
    if start != release + 1:
        errors.append(f"engine access started in cycle {start}, release in cycle {release}")
    value = await env.fhc_apb.read_data(apb.stream_cfg(stream))
    if result.slverr or value != 1 | budget << 8:
        errors.append(f"engine STREAM_CFG[{stream}] reads {value:#x} after a write of "
                      f"{1 | budget << 8:#x} in the first cycle after reset")
    return errors


async def run_reset(dut, seed, block, point, cycles=14_000):
    """Traffic through both blocks with one block reset for one cycle at a
    point of the link, and an APB access to it in the first cycle after the
    reset."""
    env = SysEnv(dut, seed, cycles, backpressure=0.3)
    await env.start()
    rng = np.random.default_rng(seed)
    for stream in range(16):
        await env.set_stream(stream, 1, int(rng.integers(0, 32)))
    maker = SectionMaker()
    queue_sections(env, rng, maker, 36, 0.02, counts=(2, 4, 8, 16))
    link = LinkPosition(env)
    found = [False]
    if point == "last":
        cocotb.start_soon(stall_output(env, rng, found))
    await env.wait_for(reset_point(env, link, point, warm=4), 8_000, f"reset point {point}")
    found[0] = True
    errors = []
    if block == "ru":
        await env.reset(1)
        env.out.hold = False
        errors += await first_access_ru(env)
    else:
        await env.engine.reset(1)
        env.out.hold = False
        errors += await first_access_engine(env, rng)
        queue_sections(env, rng, maker, 16, 0.02, counts=(2, 4, 8, 16))
    await env.drain()

    engine_epochs = ModelChecker(EngineView(env)).replay()
    errors += check_link(env, engine_epochs)
    errors += await check_engine_registers(env, engine_epochs[-1])
    try:
        await env.finish(log=dut._log)
    except AssertionError as error:
        errors.append(f"RU against its model on the link bytes: {error}")
    models = [env.model(epoch) for epoch in range(env.epoch + 1)]

    if block == "ru":
        # Packets before the reset, the rest of the cut packet, and the
        # engine's packets after it
        packets = engine_epochs[0].packets
        cut = False
        for accepted in env.accepted_beats(0):
            cut = not accepted.item.tlast
        whole = sum(1 for accepted in env.accepted_beats(0) if accepted.item.tlast)
        errors += [f"RU epoch 0 against the engine: {text}" for text in
                   compare_beats(engine_expected(packets[:whole + 1]), env.outputs(0),
                                 complete=False)]
        rest = 1 if cut else 0
        skip = prbs_before(models[1], rest)
        errors += [f"RU after the rest of the cut packet against the engine: {text}"
                   for text in compare_beats(engine_expected(packets[whole + rest:]),
                                             env.outputs(1)[2 * skip:])]
        figure(dut._log, "packets_before_reset", whole)
        dut._log.info(f"RU reset at cycle {env.resets[-1]}, "
                      f"{'rest of a cut packet' if cut else 'no packet cut'}: "
                      f"{describe_outcome(models[1], 0) if cut else 'none'}")
    else:
        # Packets before the reset, the joined packet, and the engine's
        # packets after the one that the joined packet took
        before, after = engine_epochs[0].packets, engine_epochs[1].packets
        sent, cut_bytes = env.link_packets(0)
        whole = len(sent)
        cut = bool(cut_bytes)
        joined = whole + 1 if cut else whole
        errors += [f"RU before the engine reset against the engine: {text}" for text in
                   compare_beats(engine_expected(before[:whole]),
                                 env.outputs(0)[:2 * prbs_before(models[0], whole)])]
        skip = prbs_before(models[0], joined)
        errors += [f"RU after the joined packet against the engine: {text}"
                   for text in compare_beats(engine_expected(after[1 if cut else 0:]),
                                             env.outputs(0)[2 * skip:])]
        if cut and len(after) == 0:
            errors.append("the engine sent no packet after its reset")
        figure(dut._log, "packets_before_reset", whole)
        dut._log.info(f"engine reset at cycle {env.engine.resets[-1]}, "
                      f"{len(cut_bytes)} bytes cut: "
                      f"{describe_outcome(models[0], whole) if cut else 'no packet cut'}")
    assert not errors, "\n".join(errors[:20])
    return models[-1].packets[0] if block == "ru" and cut else None


@cocotb.test(**watchdog(16_000))
async def test_engine_traffic_classes(dut):
    """Every traffic class of the mission through the engine into the RU
    block, 50% random backpressure on the RU output, and every RU sample
    equal to the engine's inline result."""
    expected, _ = await run(dut, 51, 60, 0.02, 16_000)
    assert {prb.method for prb in expected} >= {0, 1, 7}


@cocotb.test(**watchdog(16_000))
async def test_engine_flush_partial_beats(dut):
    """Sample gaps long enough for the engine's flush timeout, so that the
    packets reach the RU block with partial beats inside them."""
    _, partial = await run(dut, 52, 40, 0.25, 16_000)
    assert partial > 10, f"only {partial} partial beats inside packets"


@cocotb.test(**watchdog(14_000))
@cocotb.parametrize(point=POINTS)
async def test_ru_reset_in_traffic(dut, point):
    """The RU block alone reset for one cycle at a point of the engine's
    packets while the engine goes on sending: the rest of a cut packet is
    read as a packet by the RU model, and every later sample equals the
    engine's inline result."""
    await run_reset(dut, 61 + POINTS.index(point), "ru", point)


@cocotb.test(**watchdog(14_000))
@cocotb.parametrize(point=POINTS)
async def test_engine_reset_in_traffic(dut, point):
    """The engine alone reset for one cycle at a point of its packets while
    the RU block runs on: the RU block reads the cut packet joined with the
    next one as the RU model does, and every sample after that packet
    equals the engine's inline result."""
    await run_reset(dut, 65 + POINTS.index(point), "engine", point)


@cocotb.test(**watchdog(14_000))
@cocotb.parametrize(seed=(100, 123))
async def test_ru_reset_rest_with_valid_header(dut, seed):
    """An RU reset inside a packet whose rest happens to start with a valid
    section header: its section is expanded, and its packet error, a long
    packet or an undefined record, is handled as for any packet. The seeds
    are those that give such a rest."""
    outcome = await run_reset(dut, seed, "ru", "record")
    assert outcome is not None and outcome.header is not None \
        and outcome.error != "dl_bad_header", \
        f"the rest of the cut packet has no valid header with seed {seed}: {outcome}"
