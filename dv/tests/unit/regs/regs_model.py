# =============================================================================
# regs_model.py : cycle model of the register map
# =============================================================================

MASK32 = 0xFFFF_FFFF

NUM_STREAMS = 16
NUM_STAT = 5
NUM_ERR = 7

ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
IRQ_ENABLE = 0x010
ERR_BASE = 0x020
STREAM_CFG_BASE = 0x040
STAT_BASE = 0x100
STAT_STRIDE = 0x20

ID_VALUE = 0x4648_4331
VERSION_VALUE = 0x0001_0000

ERR_NAMES = ["INVALID", "DISABLED", "SHORT", "LONG", "UNMARKED", "ORPHAN_DESC", "ORPHAN_SEC"]
STAT_NAMES = ["MOD", "BFP", "MULAW", "PASS", "FALLBACK"]

# Field masks of the writable registers
CTRL_ENABLE = 0x0000_0001
CTRL_STATS_CLEAR = 0x0000_0002
CTRL_FLUSH_TIMEOUT = 0x0000_FF00
STATUS_IDLE = 0x0000_0001
STATUS_ERRORS = 0x0000_7F00
STREAM_ENABLE = 0x0000_0001
STREAM_BUDGET = 0x0000_1F00


def err_addr(index):
    return ERR_BASE + 4 * index


def cfg_addr(stream):
    return STREAM_CFG_BASE + 4 * stream


def stat_addr(stream, category):
    return STAT_BASE + STAT_STRIDE * stream + 4 * category


def decode(addr):
    """Register kind and index of a byte address, or None when unmapped."""
    addr &= 0xFFC
    fixed = {ID: "id", VERSION: "version", CTRL: "ctrl", STATUS: "status", IRQ_ENABLE: "irq_enable"}
    if addr in fixed:
        return fixed[addr], 0
    if ERR_BASE <= addr < ERR_BASE + 4 * NUM_ERR:
        return "err", (addr - ERR_BASE) // 4
    if STREAM_CFG_BASE <= addr < STREAM_CFG_BASE + 4 * NUM_STREAMS:
        return "cfg", (addr - STREAM_CFG_BASE) // 4
    if STAT_BASE <= addr < STAT_BASE + STAT_STRIDE * NUM_STREAMS:
        stream, offset = divmod(addr - STAT_BASE, STAT_STRIDE)
        if offset // 4 < NUM_STAT:
            return "stat", (stream, offset // 4)
    return None


def mapped_addresses():
    return [a for a in range(0, 0x1000, 4) if decode(a) is not None]


def strobe_mask(strb):
    return sum(0xFF << (8 * b) for b in range(4) if (strb >> b) & 1)


class RegModel:
    def __init__(self, global_enable=1, stream_enable=1, budget=12, flush_timeout=8):
        self.resets = (global_enable, stream_enable, budget, flush_timeout)
        self.reset()

    def reset(self):
        global_enable, stream_enable, budget, flush_timeout = self.resets
        self.enable = global_enable
        self.flush_timeout = flush_timeout
        self.sticky = 0
        self.irq_enable = 0
        self.err = [0] * NUM_ERR
        self.stream_enable = [stream_enable] * NUM_STREAMS
        self.budget = [budget] * NUM_STREAMS
        self.stat = [[0] * NUM_STAT for _ in range(NUM_STREAMS)]

    # -------------------------------------------------------------------------
    # Register views
    # -------------------------------------------------------------------------

    def value(self, addr, idle=1):
        kind = decode(addr)
        if kind is None:
            return 0
        name, index = kind
        if name == "id":
            return ID_VALUE
        if name == "version":
            return VERSION_VALUE
        if name == "ctrl":
            return self.enable | (self.flush_timeout << 8)
        if name == "status":
            return (idle & 1) | (self.sticky << 8)
        if name == "irq_enable":
            return self.irq_enable << 8
        if name == "err":
            return self.err[index]
        if name == "cfg":
            return self.stream_enable[index] | (self.budget[index] << 8)
        stream, category = index
        return self.stat[stream][category]

    def irq(self):
        return int((self.sticky & self.irq_enable) != 0)

    def ctrl(self):
        return {
            "global_enable": self.enable,
            "stream_enable": sum(e << n for n, e in enumerate(self.stream_enable)),
            "stream_budget": sum(b << (5 * n) for n, b in enumerate(self.budget)),
            "flush_timeout": self.flush_timeout,
        }

    def counters(self):
        return list(self.err) + [c for row in self.stat for c in row]

    # -------------------------------------------------------------------------
    # One clock cycle
    # -------------------------------------------------------------------------

    def step(self, err_bits=0, stat_event=None, write=None):
        """Advance one cycle. write is (addr, data, strb) of an access phase."""
        clear = False
        w1c = 0
        if write is not None:
            addr, data, strb = write
            kind = decode(addr)
            ones = data & strobe_mask(strb)
            if kind is not None:
                name, index = kind
                if name == "ctrl":
                    if strb & 1:
                        self.enable = data & 1
                        clear = bool(data & CTRL_STATS_CLEAR)
                    if strb & 2:
                        self.flush_timeout = (data >> 8) & 0xFF
                elif name == "status":
                    w1c = (ones >> 8) & 0x7F
                elif name == "irq_enable":
                    if strb & 2:
                        self.irq_enable = (data >> 8) & 0x7F
                elif name == "cfg":
                    if strb & 1:
                        self.stream_enable[index] = data & 1
                    if strb & 2:
                        self.budget[index] = (data >> 8) & 0x1F

        # A new error keeps its sticky bit even under a write 1 to clear
        self.sticky = (self.sticky & ~w1c & 0x7F) | (err_bits & 0x7F)

        # A clear wins over any increment of its own cycle
        if clear:
            self.err = [0] * NUM_ERR
            self.stat = [[0] * NUM_STAT for _ in range(NUM_STREAMS)]
            return
        for i in range(NUM_ERR):
            if (err_bits >> i) & 1:
                self.err[i] = (self.err[i] + 1) & MASK32
        if stat_event is not None:
            stream, category = stat_event
            if category < NUM_STAT:
                self.stat[stream][category] = (self.stat[stream][category] + 1) & MASK32
