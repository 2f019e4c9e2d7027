# =============================================================================
# checker.py : model replay, comparison, latency and rate measures
# =============================================================================

from model import fhc_model

from .apb import STAT_NAMES

MAX_CASES = 12

DESC_EVENT, BEAT_EVENT, CONFIG_EVENT = range(3)


def header_key(data):
    try:
        header = fhc_model.parse_section_header(data)
    except ValueError:
        return None
    return (header["stream"], header["seq"], header["start_prb"], header["prb_count"])


def describe_key(key):
    if key is None:
        return "packet without a header"
    return f"stream {key[0]} seq {key[1]} start {key[2]} count {key[3]}"


def record_offsets(packet):
    offsets = []
    offset = fhc_model.SEC_HDR_BYTES
    for prb in packet.prbs:
        offsets.append(offset)
        offset += len(prb.record)
    return offsets, offset


def prb_input(prb):
    """The PRB's input components, held by the model as the passthrough
    candidate's expansion."""
    return list(prb.candidates[fhc_model.CAND_PASS][3])


class EpochResult:
    def __init__(self, epoch, engine):
        self.epoch = epoch
        self.packets = list(engine.packets)
        self.prb_results = list(engine.prb_results)
        self.errors = dict(engine.errors)
        self.stats = [list(row) for row in engine.stats]


class ModelChecker:
    """Replays every accepted transfer into the model in acceptance order and
    compares the model with what the design sent."""

    def __init__(self, env):
        self.env = env
        self.epochs = []
        self.cases = []

    # =========================================================================
    # Replay
    # =========================================================================

    def events(self):
        env = self.env
        events = []
        for order, accepted in enumerate(env.desc.accepted):
            events.append((accepted.epoch, accepted.cycle, DESC_EVENT, order,
                           accepted.item))
        for order, accepted in enumerate(env.iq.accepted):
            events.append((accepted.epoch, accepted.cycle, BEAT_EVENT, order,
                           accepted.item))
        for order, (cycle, epoch, kind, args) in enumerate(env.config_log):
            events.append((epoch, cycle, CONFIG_EVENT, order, (kind, args)))
        events.sort(key=lambda event: event[:4])
        return events

    def replay(self):
        engine = fhc_model.Engine()
        self.epochs = []
        events = self.events()
        for epoch in range(self.env.epoch + 1):
            if epoch:
                engine.reset()
            for event_epoch, _, kind, _, item in events:
                if event_epoch != epoch:
                    continue
                if kind == DESC_EVENT:
                    engine.push_descriptor(item.tdata)
                elif kind == BEAT_EVENT:
                    engine.push_beat(item.tdata, item.tuser, item.tlast)
                elif item[0] == "stream":
                    engine.set_stream(*item[1])
                else:
                    engine.set_global_enable(item[1])
            self.epochs.append(EpochResult(epoch, engine))
        self.engine = engine
        return self.epochs

    @property
    def final(self):
        if not self.epochs:
            self.replay()
        return self.epochs[-1]

    # =========================================================================
    # Packets and inline check results
    # =========================================================================

    def compare(self):
        """Compares every epoch; returns the list of failing cases."""
        from model import scoreboard

        if not self.epochs:
            self.replay()
        self.cases = []
        for result in self.epochs:
            final = result.epoch == self.env.epoch
            self._compare_packets(result, final, scoreboard)
            self._compare_checks(result, final)
            self._check_invariants(result, scoreboard)
        return self.cases

    def assert_ok(self):
        cases = self.compare()
        if cases:
            shown = "\n".join(cases[:MAX_CASES])
            more = f"\n... {len(cases) - MAX_CASES} more" if len(cases) > MAX_CASES else ""
            raise AssertionError(f"{len(cases)} mismatches against the model:\n"
                                 f"{shown}{more}")

    def _case(self, text):
        self.cases.append(text)

    def _compare_packets(self, result, final, scoreboard):
        epoch = result.epoch
        expected = result.packets
        observed = [p for p in self.env.egress.packets if p.epoch == epoch]
        cut = [p for p in self.env.egress.cut_packets if p.epoch == epoch]
        label = f"epoch {epoch}: "

        exp_keys = [header_key(p.data) for p in expected]
        obs_keys = [header_key(p.data) for p in observed]
        if final and obs_keys != exp_keys or not final and obs_keys != exp_keys[:len(obs_keys)]:
            self._order_cases(label, exp_keys, obs_keys, final)

        for index, packet in enumerate(observed):
            if index >= len(expected):
                break
            problems = scoreboard.compare_packet(expected[index], packet.data)
            if problems:
                self._case(f"{label}packet {index} ({describe_key(exp_keys[index])}, "
                           f"{self._stimulus(expected[index])}): "
                           + "; ".join(problems[:5]))

        for packet in cut:
            index = len(observed)
            if index < len(expected) and not expected[index].data.startswith(packet.data):
                self._case(f"{label}packet cut by reset is not a prefix of the expected "
                           f"packet {index} ({describe_key(exp_keys[index])}): "
                           f"{self._first_difference(expected[index], packet.data, scoreboard)}")
            elif index >= len(expected):
                self._case(f"{label}packet cut by reset ({len(packet.data)} bytes, "
                           f"{describe_key(header_key(packet.data))}) has no expected "
                           "packet")

    def _order_cases(self, label, exp_keys, obs_keys, final):
        seen = {}
        for key in obs_keys:
            seen[key] = seen.get(key, 0) + 1
        for key, count in seen.items():
            if count > 1:
                self._case(f"{label}duplicated packet: {describe_key(key)} sent {count} "
                           "times")
            if key not in exp_keys:
                self._case(f"{label}extra packet: {describe_key(key)} was not expected")
        checked = exp_keys if final else exp_keys[:len(obs_keys)]
        for key in checked:
            if key not in seen:
                self._case(f"{label}lost packet: {describe_key(key)} never sent")
        common_obs = [k for k in obs_keys if k in exp_keys]
        common_exp = [k for k in exp_keys if k in seen]
        if common_obs != common_exp:
            for index, (want, got) in enumerate(zip(common_exp, common_obs)):
                if want != got:
                    self._case(f"{label}reordered packets: position {index} expected "
                               f"{describe_key(want)}, got {describe_key(got)}")
                    break
        if final and len(obs_keys) != len(exp_keys):
            self._case(f"{label}expected {len(exp_keys)} packets, got {len(obs_keys)}")

    def _stimulus(self, packet):
        methods = sorted({(p.method, p.param) for p in packet.prbs})[:4]
        text = (f"mask {packet.mask:#04x} budget {packet.budget} step {packet.step}"
                f"{' short' if packet.short else ''}, records "
                + ",".join(f"{m}/{q}" for m, q in methods))
        return text

    def _first_difference(self, packet, data, scoreboard):
        want = packet.data
        index = next((i for i, (a, b) in enumerate(zip(want, data)) if a != b),
                     min(len(want), len(data)))
        return (f"first difference at byte {index} "
                f"({scoreboard.describe_offset(packet, index)}): expected "
                f"{want[index:index + 4].hex() or 'end'}, got "
                f"{data[index:index + 4].hex() or 'end'}")

    def _compare_checks(self, result, final):
        epoch = result.epoch
        expected = result.prb_results
        observed = [r for r in self.env.checks.results if r.epoch == epoch]
        label = f"epoch {epoch}: "
        if final and len(observed) != len(expected):
            self._case(f"{label}expected {len(expected)} inline check results, got "
                       f"{len(observed)}")
        if not final and len(observed) > len(expected):
            observed = observed[:len(expected)]
        reported = 0
        for index, (want, got) in enumerate(zip(expected, observed)):
            differences = []
            if got.pass_vec != want.pass_vec:
                differences.append(f"pass {want.pass_vec:#04x} / {got.pass_vec:#04x}")
            if got.sig_energy != want.sig_energy:
                differences.append(f"sig_energy {want.sig_energy} / {got.sig_energy}")
            if list(got.err_energy) != list(want.err_energy):
                differences.append(f"err_energy {list(want.err_energy)} / "
                                   f"{list(got.err_energy)}")
            if differences and reported < MAX_CASES:
                reported += 1
                x24 = prb_input(want)
                self._case(f"{label}check result {index} (cycle {got.cycle}, input "
                           f"{x24[:6]}..., expected / got): " + ", ".join(differences))

    def _check_invariants(self, result, scoreboard):
        for packet in result.packets:
            for index, prb in enumerate(packet.prbs):
                try:
                    scoreboard.check_prb_invariants(prb_input(prb), prb, packet.mask,
                                                    packet.budget, packet.step)
                except AssertionError as error:
                    self._case(f"epoch {result.epoch}: model PRB {index} of stream "
                               f"{packet.stream} seq {packet.seq} breaks an invariant: "
                               f"{error}")

    # =========================================================================
    # Registers
    # =========================================================================

    async def compare_registers(self, streams=range(16)):
        """Reads the error and statistics counters and compares them with the
        model's. Call after the traffic has drained."""
        final = self.final
        cases = []
        errors = await self.env.read_errors()
        for name, value in errors.items():
            if value != final.errors[name]:
                cases.append(f"ERR_{name.upper()}: expected {final.errors[name]}, "
                             f"got {value}")
        stats = await self.env.read_stats(streams)
        for stream, values in stats.items():
            for category, value in enumerate(values):
                want = final.stats[stream][category]
                if value != want:
                    cases.append(f"STAT_{STAT_NAMES[category].upper()}[{stream}]: "
                                 f"expected {want}, got {value}")
        return cases

    # =========================================================================
    # Latency and rate
    # =========================================================================

    def latencies(self):
        """Cycles from the acceptance of each PRB's last beat to the first
        cycle its header byte is valid on the egress. Every section of the
        final epoch must be valid and complete."""
        env = self.env
        epoch = env.epoch
        last_beat = {}
        order = []
        for accepted in env.iq.accepted:
            if accepted.epoch != epoch or accepted.item.meta is None:
                continue
            uid, prb, half = accepted.item.meta
            if uid not in last_beat:
                order.append(uid)
                last_beat[uid] = {}
            if half == 1:
                last_beat[uid][prb] = accepted.cycle
        expected = self.final.packets
        observed = [p for p in env.egress.packets if p.epoch == epoch]
        if not (len(order) == len(expected) == len(observed)):
            raise AssertionError(f"latency needs one packet per section: {len(order)} "
                                 f"sections, {len(expected)} expected and "
                                 f"{len(observed)} observed packets")
        out = []
        for uid, want, got in zip(order, expected, observed):
            offsets, _ = record_offsets(want)
            ends = []
            total = 0
            for beat in got.beats:
                total += len(beat.data)
                ends.append(total)
            for prb, offset in enumerate(offsets):
                if prb not in last_beat[uid]:
                    continue
                beat = next(b for b, end in zip(got.beats, ends) if offset < end)
                out.append((uid, prb, beat.valid_cycle - last_beat[uid][prb]))
        return out

    def bad_stalls(self, lead=4):
        """Cycles in which the sample source was held although the engine
        should have taken the beat: any beat inside a section, or a marked
        beat whose descriptor was accepted at least lead cycles earlier."""
        env = self.env
        desc_cycle = {}
        for accepted in env.desc.accepted:
            if accepted.item.meta is not None:
                desc_cycle[accepted.item.meta] = (accepted.epoch, accepted.cycle)
        bad = []
        for cycle, item in env.iq.stalls:
            if item.tuser & 1:
                uid = item.meta[0] if item.meta else None
                entry = desc_cycle.get(uid)
                if entry is None or entry[1] > cycle - lead:
                    continue
            bad.append(cycle)
        return bad

    def beat_rate(self, skip=16):
        """Accepted sample beats per cycle, leaving out the first few beats,
        which wait for the first descriptor to reach the queue."""
        cycles = [a.cycle for a in self.env.iq.accepted if a.epoch == self.env.epoch]
        cycles = cycles[skip:]
        if len(cycles) < 2:
            return 0.0
        return (len(cycles) - 1) / (cycles[-1] - cycles[0])

    # =========================================================================
    # End of test
    # =========================================================================

    async def finish(self, registers=True, streams=range(16), drain_limit=20_000):
        """Drains the engine, then fails with every mismatch and protocol
        violation found."""
        await self.env.drain(drain_limit)
        self.replay()
        cases = list(self.compare())
        if registers:
            cases += await self.compare_registers(streams)
        cases += self.env.violations
        if cases:
            shown = "\n".join(cases[:MAX_CASES])
            more = f"\n... {len(cases) - MAX_CASES} more" if len(cases) > MAX_CASES else ""
            raise AssertionError(f"{len(cases)} failing checks:\n{shown}{more}")
        return self.final
