# =============================================================================
# apb.py : APB4 master and register map
# =============================================================================

from collections import deque
from dataclasses import dataclass

from cocotb.triggers import Event

from .signals import Driver, read_bit, read_int

# =============================================================================
# Register map
# =============================================================================

ID            = 0x000
VERSION       = 0x004
CTRL          = 0x008
STATUS        = 0x00C
IRQ_ENABLE    = 0x010
STREAM_CFG    = 0x040
STAT_BASE     = 0x100

ID_VALUE      = 0x46484331
VERSION_VALUE = 0x00010000

ERROR_COUNTERS = {
    "invalid":     0x020,
    "disabled":    0x024,
    "short":       0x028,
    "long":        0x02C,
    "unmarked":    0x030,
    "orphan_desc": 0x034,
    "orphan_sec":  0x038,
}

STATUS_BITS = {
    "invalid":     8,
    "disabled":    9,
    "short":       10,
    "long":        11,
    "unmarked":    12,
    "orphan_desc": 13,
    "orphan_sec":  14,
}

STAT_NAMES = ("mod", "bfp", "mulaw", "pass", "fallback")

PREADY_LIMIT = 16


def stream_cfg(stream):
    return STREAM_CFG + 4 * stream


def stat_addr(stream, category):
    return STAT_BASE + 32 * stream + 4 * category


# =============================================================================
# Master
# =============================================================================

@dataclass
class ApbResult:
    data: int
    slverr: int
    waits: int
    cycle: int


class _Request:
    def __init__(self, write, addr, data, strb, setup_cycle=None):
        self.write = write
        self.addr = addr
        self.data = data
        self.strb = strb
        self.setup_cycle = setup_cycle
        self.done = Event()
        self.result = None
        self.waits = 0


class ApbMaster:
    def __init__(self, env, dut):
        self.env = env
        self.psel = Driver(dut.apb_psel)
        self.penable = Driver(dut.apb_penable)
        self.pwrite = Driver(dut.apb_pwrite)
        self.paddr = Driver(dut.apb_paddr)
        self.pwdata = Driver(dut.apb_pwdata)
        self.pstrb = Driver(dut.apb_pstrb)
        self.pprot = Driver(dut.apb_pprot)
        self.prdata = dut.apb_prdata
        self.pready = dut.apb_pready
        self.pslverr = dut.apb_pslverr
        self.queue = deque()
        self.active = None
        self.phase = None

    async def write(self, addr, data, strb=0xF):
        return await self._issue(_Request(1, addr, data, strb))

    async def read(self, addr):
        return await self._issue(_Request(0, addr, 0, 0))

    async def read_data(self, addr):
        result = await self.read(addr)
        return result.data

    async def read_at(self, addr, setup_cycle):
        """Reads with the setup phase in the given cycle, or as soon as the
        bus is free after it."""
        return await self._issue(_Request(0, addr, 0, 0, setup_cycle))

    async def _issue(self, request):
        self.queue.append(request)
        await request.done.wait()
        if request.result is None:
            raise AssertionError(f"APB access to {request.addr:#05x} cut by reset")
        return request.result

    def reset(self):
        for request in ([self.active] if self.active else []) + list(self.queue):
            request.done.set()
        self.queue.clear()
        self.active = None
        self.phase = None

    def drive(self, cycle):
        if self.env.in_reset:
            self.psel.set(0)
            self.penable.set(0)
            return
        if self.phase == "setup":
            self.penable.set(1)
            self.phase = "access"
            return
        if self.phase == "access":
            return
        if not self.queue or (self.queue[0].setup_cycle or 0) > cycle:
            self.psel.set(0)
            self.penable.set(0)
            return
        request = self.queue.popleft()
        self.active = request
        self.psel.set(1)
        self.penable.set(0)
        self.pwrite.set(request.write)
        self.paddr.set(request.addr)
        self.pwdata.set(request.data)
        self.pstrb.set(request.strb)
        self.pprot.set(0)
        self.phase = "setup"

    def sample(self, cycle):
        if self.phase != "access" or self.env.in_reset:
            return
        request = self.active
        ready = read_bit(self.pready)
        if not ready:
            request.waits += 1
            if request.waits > PREADY_LIMIT:
                self.env.violation(f"cycle {cycle}: PREADY missing for "
                                   f"{request.waits} cycles at {request.addr:#05x}")
                self.active = None
                self.phase = None
                request.done.set()
            return
        data = read_int(self.prdata) if not request.write else 0
        slverr = read_bit(self.pslverr)
        if data is None or slverr is None:
            self.env.violation(f"cycle {cycle}: PRDATA or PSLVERR is X at "
                               f"{request.addr:#05x}")
            data, slverr = data or 0, slverr or 0
        request.result = ApbResult(data, slverr, request.waits, cycle)
        self.active = None
        self.phase = None
        request.done.set()
