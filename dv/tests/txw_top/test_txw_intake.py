# =============================================================================
# test_txw_intake.py : request field limits and windows at the period wrap
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from model import txw_model
from model.txw_model import TxwRequest
from tb.txw_env import PERIOD_PS
from txw_common import CFG, FRAME, locked_env, records_of, set_window, watchdog

LAST_FRAME = CFG.sfn_frames - 1

OBSERVED = ("s_axis_req_tready", "m_axis_rel_tvalid", "m_axis_rel_tdata", "m_axis_rel_tuser",
            "time_valid", "sym_tick", "time_frame", "time_subframe", "time_slot",
            "time_symbol", "apb_pready", "apb_prdata", "apb_pslverr")


# =============================================================================
# Field limits
# =============================================================================

def invalid_by_spec(request):
    """Section 3.2, less the class enable, which stays set here."""
    return (request.frame >= CFG.sfn_frames or request.subframe > 9 or request.slot > 1
            or request.symbol > 13 or request.window_class >= CFG.num_classes)


@cocotb.test(**watchdog(9_000))
async def test_field_limits(dut):
    """Requests with the last valid slot, symbol, subframe and frame are
    accepted and released on time; one step past any of them is invalid."""
    env, time = await locked_env(dut, 9_000)
    targets = [
        (FRAME, 0, 1, 0),
        (FRAME, 0, 0, 13),
        (FRAME, 9, 1, 13),
        (LAST_FRAME, 9, 1, 13),
    ]
    openings = [time.alignment + 1_000 + 400 * c for c in range(4)]
    for c, fields in enumerate(targets):
        await set_window(env, time, c, CFG.target(*fields), openings[c])

    # Valid requests and neighbours one step past a limit
    valid = {c: [env.make_request(*targets[c], c) for _ in range(3)] for c in range(4)}
    invalid = []
    for c, (frame, subframe, slot, symbol) in enumerate(targets):
        invalid += [env.make_request(frame, subframe, 2, symbol, c),
                    env.make_request(frame, subframe, 3, symbol, c),
                    env.make_request(frame, subframe, slot, 14, c),
                    env.make_request(frame, subframe, slot, 15, c),
                    env.make_request(frame, 10, slot, symbol, c),
                    env.make_request(frame, 15, slot, symbol, c)]
    assert all(invalid_by_spec(TxwRequest.unpack(t)) for t in invalid)
    assert not any(invalid_by_spec(TxwRequest.unpack(t)) for c in range(4) for t in valid[c])

    sent = []
    for c in range(4):
        sent += [valid[c][0], invalid[6 * c], invalid[6 * c + 1], valid[c][1]]
        sent += invalid[6 * c + 2:6 * c + 6] + [valid[c][2]]
    env.source.extend(sent)
    await env.until(openings[-1] + 100)
    board = await env.finish(log=dut._log)

    # Checks against the section 3.2 limits, beside the model's own
    errors = []
    dropped = await env.read_data(txw_model.DROP_INVALID)
    if dropped != len(invalid):
        errors.append(f"DROP_INVALID reads {dropped}, {len(invalid)} requests were invalid")
    for record in records_of(board, invalid):
        if record.verdict != "invalid":
            errors.append(f"request {record.request} classified {record.verdict}")
    for c in range(4):
        for offset, record in enumerate(records_of(board, valid[c])):
            beat = record.beat
            if beat is None or beat.first != openings[c] + offset or beat.tuser:
                errors.append(f"class {c} request {record.request}: beat {beat}, expected "
                              f"on time in cycle {openings[c] + offset}")
    assert not errors, "\n".join(errors)


# =============================================================================
# Windows at the wrap of the SFN period
# =============================================================================

class WrapBench:
    """Plain cycle driver for long runs, where the environment's per-cycle
    loop would be too slow. Inputs are driven after the falling edge and
    outputs sampled in the read-only phase of the same cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0

    async def start(self):
        dut = self.dut
        idle = dict(rst_n=1, pps=0, tai_seconds=0, s_axis_req_tvalid=0, s_axis_req_tdata=0,
                    m_axis_rel_tready=1, apb_psel=0, apb_penable=0, apb_pwrite=0,
                    apb_paddr=0, apb_pwdata=0, apb_pstrb=0, apb_pprot=0)
        for name, value in idle.items():
            getattr(dut, name).value = value

        # A real falling edge on rst_n, since the start state is random
        await Timer(200, unit="ps")
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps", impl="gpi").start(
            start_high=False))
        for _ in range(4):
            await self.step()
        await self.step(rst_n=1)

    async def step(self, **drive):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        for name, value in drive.items():
            getattr(self.dut, name).value = value
        await ReadOnly()
        return {name: int(getattr(self.dut, name).value) for name in OBSERVED}

    async def skip(self, cycles):
        """Lets the clock run with no Python in the loop; the next step()
        is then the cycle `cycles` after the current one."""
        await Timer((cycles - 1) * PERIOD_PS + PERIOD_PS // 4, unit="ps")
        self.cycle += cycles - 1

    async def write(self, address, data):
        await self.step(apb_psel=1, apb_penable=0, apb_pwrite=1, apb_paddr=address,
                        apb_pwdata=data, apb_pstrb=0xF)
        sample = await self.step(apb_penable=1)
        assert sample["apb_pready"] == 1 and sample["apb_pslverr"] == 0, (
            f"write of {address:#05x} not completed at once")
        await self.step(apb_psel=0, apb_penable=0, apb_pwrite=0)

    async def read(self, address):
        await self.step(apb_psel=1, apb_penable=0, apb_pwrite=0, apb_paddr=address)
        sample = await self.step(apb_penable=1)
        for _ in range(4):
            if sample["apb_pready"]:
                break
            sample = await self.step()
        assert sample["apb_pready"] == 1, f"read of {address:#05x} never completed"
        await self.step(apb_psel=0, apb_penable=0)
        return sample["apb_prdata"]

    async def send(self, tdata):
        sample = await self.step(s_axis_req_tvalid=1, s_axis_req_tdata=tdata)
        while not sample["s_axis_req_tready"]:
            sample = await self.step()
        transfer = self.cycle
        await self.step(s_axis_req_tvalid=0, s_axis_req_tdata=0)
        return transfer


@cocotb.test(timeout_time=(CFG.frame + 20_000) * PERIOD_PS, timeout_unit="ps")
async def test_windows_at_wrap(dut):
    """One-cycle windows at P - 40, at 0 and at 30 each rise on TVALID in
    exactly the cycle now equals their open time, on time. The window at 0
    is a target equal to its advances."""
    bench = WrapBench(dut)
    await bench.start()

    # Windows: (class, target fields, advance, window time)
    windows = [
        (0, (0, 0, 0, 0), 0, 0),
        (1, (0, 0, 0, 0), 40, CFG.period - 40),
        (2, (0, 0, 0, 1), CFG.symbol_start(1) - 30, 30),
    ]
    for window_class, fields, advance, _ in windows:
        assert (CFG.target(*fields) - advance) % CFG.period == windows[window_class][3]
        await bench.write(txw_model.class_reg(window_class, txw_model.OPEN_ADVANCE), advance)
        await bench.write(txw_model.class_reg(window_class, txw_model.CLOSE_ADVANCE), advance)

    # Lock to the last frame with seconds 0, so the wrap is one frame on
    await bench.write(txw_model.FRAME_OFFSET, LAST_FRAME)
    for _ in range(8):
        await bench.step()
    await bench.step(pps=1)
    edge = bench.cycle + 1
    alignment = edge + CFG.pps_latency
    locked_at = None
    for _ in range(12):
        sample = await bench.step(pps=0)
        if sample["time_valid"] and locked_at is None:
            locked_at = bench.cycle
            first = (sample["time_frame"], sample["time_symbol"], sample["sym_tick"])
    assert locked_at == alignment, f"locked in cycle {locked_at}, alignment {alignment}"
    assert first == (LAST_FRAME, 0, 1), f"alignment cycle shows {first}"

    # One frame on is the wrap. The time outputs before it tie the cycle
    # count to the time line across the long run.
    wrap = alignment + CFG.frame
    await bench.skip(wrap - 200 - bench.cycle)
    sample = await bench.step()
    fields = CFG.time_fields(CFG.period - 200)
    shown = tuple(sample[name] for name in ("time_frame", "time_subframe", "time_slot",
                                             "time_symbol"))
    assert sample["time_valid"] == 1, "lock lost before the wrap"
    assert shown == tuple(fields[:4]), f"200 cycles before the wrap shows {shown}"

    # Requests well ahead of their windows
    payload = 0x5EED_0000
    sent = {}
    for window_class, fields, _, _ in windows:
        payload += 1
        tdata = TxwRequest(payload, *fields, window_class).pack()
        sent[window_class] = (tdata, await bench.send(tdata))
    for window_class, (_, transfer) in sent.items():
        assert transfer <= wrap - 40 - 16, f"class {window_class} sent too late"

    # Every cycle from before the first window to after the last
    beats = []
    times = {}
    while bench.cycle < wrap + 60:
        sample = await bench.step()
        cycle = bench.cycle
        if sample["m_axis_rel_tvalid"]:
            beats.append((cycle, sample["m_axis_rel_tdata"], sample["m_axis_rel_tuser"]))
        times[cycle] = (sample["time_frame"], sample["time_subframe"], sample["time_slot"],
                        sample["time_symbol"], sample["sym_tick"])

    errors = []
    if times.get(wrap - 1, (None,) * 4)[:4] != (LAST_FRAME, 9, 1, 13):
        errors.append(f"cycle before the wrap shows {times.get(wrap - 1)}")
    if times.get(wrap) != (0, 0, 0, 0, 1):
        errors.append(f"wrap cycle shows {times.get(wrap)}, expected frame 0 and a tick")
    expected = sorted((wrap + window_time - (CFG.period if window_time > CFG.half else 0),
                       sent[window_class][0], 0)
                      for window_class, _, _, window_time in windows)
    if beats != expected:
        def relative(rows):
            return [(cycle - wrap, tdata >> txw_model.CLASS_SHIFT & 3, tuser)
                    for cycle, tdata, tuser in rows]
        errors.append(f"beats (cycle from the wrap, class, TUSER) {relative(beats)}, "
                      f"expected {relative(expected)}")

    # Counters: each request released on time, none late or dropped
    for window_class, _, _, _ in windows:
        for name, offset, want in (("RELEASED", txw_model.RELEASED, 1),
                                   ("RELEASED_LATE", txw_model.RELEASED_LATE, 0),
                                   ("DROPPED_LATE", txw_model.DROPPED_LATE, 0)):
            value = await bench.read(txw_model.class_reg(window_class, offset))
            if value != want:
                errors.append(f"{name}[{window_class}] reads {value}, expected {want}")
    assert not errors, "\n".join(errors)
