# =============================================================================
# test_txw_netlist.py : synthesized scheduler from X, reset and release
# =============================================================================

from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from model import txw_model as txm
from model.txw_model import TxwConfig, request_for_time
from tb.signals import Driver, read_int

CFG = TxwConfig.DEFAULT

PERIOD_PS     = 2712
RESET_EDGE_PS = 200
RESET_CYCLES  = 4
IDLE_CYCLES   = 16
PREADY_LIMIT  = 16

INPUTS = (
    "rst_n", "pps", "tai_seconds",
    "s_axis_req_tvalid", "s_axis_req_tdata", "m_axis_rel_tready",
    "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata",
    "apb_pstrb", "apb_pprot",
)

CONTROL_OUTPUTS = (
    "s_axis_req_tready",
    "m_axis_rel_tvalid",
    "m_axis_rel_tuser",
    "sym_tick",
    "time_valid",
    "apb_pready",
    "apb_pslverr",
    "irq",
    "time_frame",
    "time_subframe",
    "time_slot",
    "time_symbol",
)

OUTPUTS = CONTROL_OUTPUTS + ("m_axis_rel_tdata", "apb_prdata")

RESET_LOW_OUTPUTS = ("s_axis_req_tready", "m_axis_rel_tvalid", "sym_tick", "time_valid", "irq")

# Lock
SECONDS         = 1000
FRAME_OFFSET    = 7
PPS_DELAY       = 40
PPS_HIGH_CYCLES = 12
TAI_SETUP       = 8

# Windows: cycles from the alignment to each opening, and the target symbol
OPENINGS       = {0: 1500, 1: 2500}
TARGET_SYMBOLS = {0: 1, 1: 2}
CLOSE_ADVANCES = {0: 0, 1: CFG.sym_cycles}
REQUESTS       = 3

# The release stream is held off around the opening of class 1
HOLD_CLASS  = 1
HOLD_BEFORE = 5
HOLD_AFTER  = 4

# Quiet time from the last request to the opening (Section 5.2, rule 3)
OPENING_QUIET = 16


def watchdog(cycles):
    return dict(timeout_time=cycles * PERIOD_PS, timeout_unit="ps")


def time_lo(fields, locked):
    return (fields.frame | fields.subframe << 10 | fields.slot << 14
            | fields.symbol << 16 | locked << 31)


# =============================================================================
# Cycle loop
# =============================================================================

class Bench:
    """One loop drives and samples the block. Cycle n starts at rising edge
    n. Inputs set for cycle n are driven after its falling edge and sampled
    by edge n + 1, and outputs are read in the read-only phase of cycle n,
    so a handshake is stamped with the cycle in which both sides are high."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = -1
        self.drivers = {name: Driver(getattr(dut, name), 0) for name in INPUTS}
        self.drive = {name: 0 for name in INPUTS}
        self.drive["m_axis_rel_tready"] = 1
        self.sample = {}
        self.requests = deque()
        self.transfers = []
        self.presented = []
        self.taken = []
        self.ready_low = set()
        self.beat = None
        self.checking = False
        self.unknown = {}
        self.errors = []

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1

        # Drive
        drive = self.drive
        drive["s_axis_req_tvalid"] = int(bool(self.requests))
        if self.requests:
            drive["s_axis_req_tdata"] = self.requests[0]
        drive["m_axis_rel_tready"] = int(self.cycle not in self.ready_low)
        for name, value in drive.items():
            self.drivers[name].set(value)

        # Sample
        await ReadOnly()
        sample = {name: read_int(getattr(self.dut, name)) for name in OUTPUTS}
        self.sample = sample
        if self.checking:
            for name in CONTROL_OUTPUTS:
                if sample[name] is None:
                    self.unknown.setdefault(name, []).append(
                        (self.cycle, str(getattr(self.dut, name).value)))

        # IRQ_ENABLE is never written here, so irq stays low throughout
        if sample["irq"] == 1:
            self.error("irq high while IRQ_ENABLE is clear")

        # Request stream
        if drive["s_axis_req_tvalid"] and sample["s_axis_req_tready"] == 1:
            self.transfers.append((self.cycle, self.requests.popleft()))

        # Release stream
        if sample["m_axis_rel_tvalid"] == 1:
            beat = (sample["m_axis_rel_tdata"], sample["m_axis_rel_tuser"])
            if None in beat:
                self.error("release beat with unknown TDATA or TUSER")
            if self.beat is None:
                self.presented.append((self.cycle, *beat))
            elif beat != self.beat:
                self.error("release beat changed while held")
            self.beat = beat
            if drive["m_axis_rel_tready"]:
                self.taken.append((self.cycle, *beat))
                self.beat = None
        elif self.beat is not None and sample["m_axis_rel_tvalid"] == 0:
            self.error("release beat withdrawn before it was taken")
            self.beat = None

    async def cycles(self, count):
        for _ in range(count):
            await self.step()

    async def until(self, cycle):
        while self.cycle < cycle:
            await self.step()

    # =========================================================================
    # APB
    # =========================================================================

    async def access(self, write, address, data=0):
        """One APB access; returns read data, PSLVERR, wait states and the
        first cycle of the access phase."""
        self.drive.update(apb_psel=1, apb_penable=0, apb_pwrite=write, apb_paddr=address,
                          apb_pwdata=data, apb_pstrb=0xF if write else 0)
        await self.step()
        access = self.cycle + 1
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
        result = (self.sample["apb_prdata"], self.sample["apb_pslverr"], waits, access)
        self.drive.update(apb_psel=0, apb_penable=0)
        return result

    async def write(self, address, data):
        _, slverr, waits, _ = await self.access(1, address, data)
        if slverr != 0:
            self.error(f"write to {address:#05x} ended with PSLVERR {slverr}")
        if waits != 0:
            self.error(f"write to {address:#05x} took {waits} wait states, not 0")

    async def read(self, address, slverr_expected=0):
        data, slverr, waits, access = await self.access(0, address)
        if slverr != slverr_expected:
            self.error(f"read of {address:#05x} ended with PSLVERR {slverr}, "
                       f"not {slverr_expected}")
        if waits != 1:
            self.error(f"read of {address:#05x} took {waits} wait states, not 1")
        if data is None:
            self.error(f"read of {address:#05x} returned unknown PRDATA")
        return data, access

    async def expect(self, address, expected, name):
        data, _ = await self.read(address)
        if data is not None and data != expected:
            self.error(f"{name} reads {data:#010x}, not {expected:#010x}")

    # =========================================================================
    # Results
    # =========================================================================

    def check(self):
        lines = list(self.errors)
        for name, seen in self.unknown.items():
            cycle, value = seen[0]
            lines.append(f"{name} = {value} first in cycle {cycle}, "
                         f"unknown in {len(seen)} cycles")
        if lines:
            raise AssertionError("\n  ".join(["netlist checks failed:"] + lines))


async def start(dut):
    """Pulls rst_n low with a real edge before the first clock edge and
    starts the clock."""
    dut.rst_n.value = 1
    await Timer(RESET_EDGE_PS, unit="ps")
    bench = Bench(dut)
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start(start_high=False))
    return bench


async def reset(bench):
    """Holds rst_n low for RESET_CYCLES and releases it; returns the release
    cycle."""
    for _ in range(RESET_CYCLES):
        await bench.step()
        for name in RESET_LOW_OUTPUTS:
            if bench.sample[name] not in (0, None):
                bench.error(f"{name} is {bench.sample[name]} in reset, not 0")
    bench.drive["rst_n"] = 1
    await bench.step()
    return bench.cycle


# =============================================================================
# Reset from X
# =============================================================================

# This test must stay first in the module, as only the first test sees the
# netlist in its unknown start state.
@cocotb.test(**watchdog(RESET_CYCLES + IDLE_CYCLES + 400))
async def test_reset_from_x(dut):
    """Every control output is known during reset and after its release, with
    every register and macro word starting at X, and every register reads its
    reset value."""
    bench = await start(dut)
    bench.checking = True
    release = await reset(bench)

    # Idle after release
    for _ in range(IDLE_CYCLES):
        await bench.step()
        if bench.sample["s_axis_req_tready"] != 1:
            bench.error(f"s_axis_req_tready is {bench.sample['s_axis_req_tready']} "
                        f"after the release in cycle {release}")

    # Reset values of the map
    registers = txm.register_map(CFG)
    data, _ = await bench.read(txm.TIME_HI)
    if data not in (None, 0):
        bench.error(f"TIME_HI reads {data:#010x} before any capture, not 0")
    for address, register in sorted(registers.items()):
        if register.reset is None:
            continue
        await bench.expect(address, register.reset, register.name)
    data, _ = await bench.read(txm.TIME_LO)
    if data is not None and data >> 31:
        bench.error("TIME_LO shows LOCKED before any PPS")

    # Unmapped addresses
    class_end = txm.class_reg(CFG.num_classes, 0)
    for address in (txm.DROP_UNLOCKED + 4, class_end, 0xFFC):
        data, _ = await bench.read(address, slverr_expected=1)
        if data not in (None, 0):
            bench.error(f"unmapped {address:#05x} reads {data:#010x}, not 0")

    dut._log.info(f"{len(registers)} registers read over {bench.cycle + 1} cycles")
    bench.check()


# =============================================================================
# Lock and release
# =============================================================================

@cocotb.test(**watchdog(max(OPENINGS.values()) + PPS_DELAY + 1200))
async def test_lock_and_release(dut):
    """One PPS locks the timer to a frame set by FRAME_OFFSET, and requests of
    two classes leave in their windows, one class with the release stream
    held off at its opening. Beats, cycles and counters follow the
    specification."""
    bench = await start(dut)
    bench.checking = True
    await reset(bench)
    await bench.cycles(2)

    # Configuration
    frame = CFG.frame_start(SECONDS, FRAME_OFFSET)
    origin = frame * CFG.frame
    targets = {window_class: CFG.target(frame, 0, 0, symbol)
               for window_class, symbol in TARGET_SYMBOLS.items()}
    open_advances = {window_class: targets[window_class] - origin - opening
                     for window_class, opening in OPENINGS.items()}
    await bench.write(txm.PPS_DELAY, PPS_DELAY)
    await bench.write(txm.FRAME_OFFSET, FRAME_OFFSET)
    for window_class in OPENINGS:
        await bench.write(txm.class_reg(window_class, txm.OPEN_ADVANCE),
                          open_advances[window_class])
        await bench.write(txm.class_reg(window_class, txm.CLOSE_ADVANCE),
                          CLOSE_ADVANCES[window_class])

    # Request before the lock
    early = request_for_time(CFG, targets[0], 0, payload=0xEA71).pack()
    bench.requests.append(early)
    while bench.requests:
        await bench.step()

    # PPS
    bench.drive["tai_seconds"] = SECONDS
    await bench.cycles(TAI_SETUP)
    bench.drive["pps"] = 1
    await bench.step()
    alignment = bench.cycle + 1 + CFG.pps_latency + PPS_DELAY
    pps_low = bench.cycle + PPS_HIGH_CYCLES
    locked = None
    while locked is None and bench.cycle < alignment + 8:
        await bench.step()
        if bench.cycle >= pps_low:
            bench.drive["pps"] = 0
        if bench.sample["time_valid"] == 1:
            locked = bench.cycle
        elif bench.sample["sym_tick"] == 1:
            bench.error("sym_tick high while time_valid is low")
    if locked is None:
        bench.check()
        raise AssertionError(f"time_valid still low {bench.cycle - alignment} cycles "
                             f"after the expected alignment in cycle {alignment}")
    if locked != alignment:
        bench.error(f"alignment in cycle {locked}, not {alignment}")
    shown = tuple(bench.sample[name] for name in
                  ("time_frame", "time_subframe", "time_slot", "time_symbol", "sym_tick"))
    if shown != (frame, 0, 0, 0, 1):
        bench.error(f"alignment cycle shows frame, subframe, slot, symbol and sym_tick "
                    f"{shown}, not {(frame, 0, 0, 0, 1)}")
    await bench.until(pps_low)
    bench.drive["pps"] = 0

    def now(cycle):
        return (origin + cycle - locked) % CFG.period

    def cycle_of(time):
        return locked + (time - origin) % CFG.period

    # Requests of two classes, interleaved
    sent = {window_class: [] for window_class in OPENINGS}
    for index in range(REQUESTS):
        for window_class in OPENINGS:
            payload = (0xC0DE << 80) | (window_class << 64) | (index << 32) | 0x5EC7
            request = request_for_time(CFG, targets[window_class], window_class,
                                       payload=payload, reserved=index * 0x155)
            sent[window_class].append(request.pack())
            bench.requests.append(request.pack())
    while bench.requests:
        await bench.step()
    last_transfer = bench.transfers[-1][0]

    # Queue levels
    await bench.cycles(8)
    for window_class in OPENINGS:
        await bench.expect(txm.class_reg(window_class, txm.LEVEL), REQUESTS,
                           f"LEVEL[{window_class}]")

    # Expected presentation
    openings = {window_class: cycle_of(targets[window_class] - open_advances[window_class])
                for window_class in OPENINGS}
    hold_start = openings[HOLD_CLASS] - HOLD_BEFORE
    hold_end = openings[HOLD_CLASS] + HOLD_AFTER
    bench.ready_low = set(range(hold_start, hold_end))
    for window_class, opening in openings.items():
        if opening - OPENING_QUIET <= last_transfer:
            raise AssertionError(f"class {window_class} opens in cycle {opening}, too soon "
                                 f"after the last request in cycle {last_transfer}")
    expected_presented = []
    expected_taken = []
    for window_class in sorted(openings, key=openings.get):
        first_take = openings[window_class]
        if window_class == HOLD_CLASS:
            first_take = hold_end
        for index, tdata in enumerate(sent[window_class]):
            presented = openings[window_class] if index == 0 else first_take + index
            expected_presented.append((presented, tdata, 0))
            expected_taken.append((first_take + index, tdata, 0))

    await bench.until(max(openings.values()) + HOLD_AFTER + 2 * REQUESTS + 16)

    # Release stream
    if bench.presented != expected_presented or bench.taken != expected_taken:
        def describe(beats):
            return "\n    ".join(f"cycle {cycle} (now {now(cycle)}) tuser {tuser} "
                                 f"tdata {tdata:#034x}" if tdata is not None else
                                 f"cycle {cycle} tdata unknown"
                                 for cycle, tdata, tuser in beats)
        bench.error("release stream differs from the specification\n  presented:\n    "
                    + describe(bench.presented) + "\n  expected:\n    "
                    + describe(expected_presented) + "\n  taken:\n    "
                    + describe(bench.taken) + "\n  expected:\n    "
                    + describe(expected_taken))

    # Counters and status
    for window_class in range(CFG.num_classes):
        released = REQUESTS if window_class in OPENINGS else 0
        for name, offset, value in (("RELEASED", txm.RELEASED, released),
                                    ("RELEASED_LATE", txm.RELEASED_LATE, 0),
                                    ("DROPPED_LATE", txm.DROPPED_LATE, 0),
                                    ("FLUSHED", txm.FLUSHED, 0),
                                    ("LEVEL", txm.LEVEL, 0)):
            await bench.expect(txm.class_reg(window_class, offset), value,
                               f"{name}[{window_class}]")
    await bench.expect(txm.DROP_INVALID, 0, "DROP_INVALID")
    await bench.expect(txm.DROP_ORDER, 0, "DROP_ORDER")
    await bench.expect(txm.DROP_UNLOCKED, 1, "DROP_UNLOCKED")
    await bench.expect(txm.PPS_ERROR, 0, "PPS_ERROR")
    await bench.expect(txm.STATUS, txm.STATUS_LOCKED | txm.STATUS_IDLE | txm.STATUS_UNLOCKED,
                       "STATUS")

    # Time snapshot
    data, access = await bench.read(txm.TIME_LO)
    captured = now(access)
    expected = time_lo(CFG.time_fields(captured), 1)
    if data is not None and data != expected:
        bench.error(f"TIME_LO reads {data:#010x}, not {expected:#010x} for now {captured}")
    await bench.expect(txm.TIME_HI, captured, "TIME_HI")

    dut._log.info(f"locked to frame {frame} in cycle {locked}, {len(bench.taken)} beats "
                  f"taken, openings {openings}, {bench.cycle + 1} cycles in all")
    bench.check()
