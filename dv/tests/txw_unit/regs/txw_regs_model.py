# =============================================================================
# txw_regs_model.py : cycle model of the scheduler register map
# =============================================================================

MASK32 = 0xFFFF_FFFF
MAX_CLASSES = 4

ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
IRQ_ENABLE = 0x010
PPS_DELAY = 0x014
FRAME_OFFSET = 0x018
PPS_TOLERANCE = 0x01C
PPS_ERROR = 0x020
TIME_LO = 0x024
TIME_HI = 0x028
INFO = 0x02C
DROP_INVALID = 0x030
DROP_ORDER = 0x034
DROP_UNLOCKED = 0x038
CLASS_BASE = 0x100
CLASS_STRIDE = 0x20

CLASS_NAMES = ["OPEN_ADVANCE", "CLOSE_ADVANCE", "CLASS_CFG", "LEVEL",
               "RELEASED", "RELEASED_LATE", "DROPPED_LATE", "FLUSHED"]
GLOBAL_NAMES = {ID: "ID", VERSION: "VERSION", CTRL: "CTRL", STATUS: "STATUS",
                IRQ_ENABLE: "IRQ_ENABLE", PPS_DELAY: "PPS_DELAY",
                FRAME_OFFSET: "FRAME_OFFSET", PPS_TOLERANCE: "PPS_TOLERANCE",
                PPS_ERROR: "PPS_ERROR", TIME_LO: "TIME_LO", TIME_HI: "TIME_HI",
                INFO: "INFO", DROP_INVALID: "DROP_INVALID", DROP_ORDER: "DROP_ORDER",
                DROP_UNLOCKED: "DROP_UNLOCKED"}
COUNTER_NAMES = ["RELEASED", "RELEASED_LATE", "DROPPED_LATE", "FLUSHED"]
DROP_NAMES = ["DROP_INVALID", "DROP_ORDER", "DROP_UNLOCKED"]

ID_VALUE = 0x5458_5731
VERSION_VALUE = 0x0001_0000

# Field masks
CTRL_ENABLE = 1 << 0
CTRL_RESYNC = 1 << 1
CTRL_FLUSH = 1 << 2
CTRL_STATS_CLEAR = 1 << 3
STATUS_LOCKED = 1 << 0
STATUS_HOLDOVER = 1 << 1
STATUS_IDLE = 1 << 2
STICKY_NAMES = ["INVALID", "ORDER", "UNLOCKED", "LATE", "TIME_JUMP", "MISSING_PPS"]
STICKY_SHIFT = 8
STATUS_EVENTS = 0x3F << STICKY_SHIFT
FRAME_OFFSET_MASK = 0x3FF
CLASS_ENABLE = 1 << 0
CLASS_LATE_SEND = 1 << 1

# Configurations of the two units in the testbench
DEFAULT_CFG = {
    "num_classes": 4, "queue_depth": 64, "enable_reset": 1, "class_enable_reset": 1,
    "pps_delay_reset": 0, "frame_offset_reset": 0, "pps_tolerance_reset": 1,
    "open_advance_reset": 0, "close_advance_reset": 0,
}
CUSTOM_CFG = {
    "num_classes": 3, "queue_depth": 32, "enable_reset": 0, "class_enable_reset": 0,
    "pps_delay_reset": 0x1234_5678, "frame_offset_reset": 0x2A5, "pps_tolerance_reset": 7,
    "open_advance_reset": 0x0001_2345, "close_advance_reset": 0x0000_0678,
}


def decode(addr, classes):
    """Register name and class of a byte address, or None when unmapped."""
    addr &= 0xFFC
    if addr in GLOBAL_NAMES:
        return GLOBAL_NAMES[addr], None
    if CLASS_BASE <= addr < CLASS_BASE + CLASS_STRIDE * classes:
        n, offset = divmod(addr - CLASS_BASE, CLASS_STRIDE)
        return CLASS_NAMES[offset // 4], n
    return None


def class_addr(n, name):
    return CLASS_BASE + CLASS_STRIDE * n + 4 * CLASS_NAMES.index(name)


def mapped_addresses(classes):
    return [a for a in range(0, 0x1000, 4) if decode(a, classes) is not None]


def strobe_mask(strb):
    return sum(0xFF << (8 * b) for b in range(4) if (strb >> b) & 1)


def merge(old, data, strb, mask=MASK32):
    lanes = strobe_mask(strb)
    return ((old & ~lanes) | (data & lanes)) & mask


def time_lo(inputs):
    return (inputs["frame"] & 0x3FF) | (inputs["subframe"] & 0xF) << 10 \
        | (inputs["slot"] & 1) << 14 | (inputs["symbol"] & 0xF) << 16 \
        | (inputs["locked"] & 1) << 31


class RegModel:
    """State of the register unit at the start of a cycle."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.classes = cfg["num_classes"]
        self.reset()

    def reset(self):
        cfg = self.cfg
        self.enable = cfg["enable_reset"] & 1
        self.flush_pulse = 0
        self.resync_pulse = 0
        self.pps_delay = cfg["pps_delay_reset"] & MASK32
        self.frame_offset = cfg["frame_offset_reset"] & FRAME_OFFSET_MASK
        self.pps_tolerance = cfg["pps_tolerance_reset"] & MASK32
        self.pps_error = 0
        self.time_hi = 0
        self.sticky = 0
        self.irq_enable = 0
        self.drops = [0, 0, 0]
        self.class_enable = [cfg["class_enable_reset"] & 1] * self.classes
        self.late_send = [0] * self.classes
        self.open_advance = [cfg["open_advance_reset"] & MASK32] * self.classes
        self.close_advance = [cfg["close_advance_reset"] & MASK32] * self.classes
        self.counts = [[0] * 4 for _ in range(self.classes)]

    # -------------------------------------------------------------------------
    # Register views
    # -------------------------------------------------------------------------

    def value(self, addr, inputs):
        """Read value of addr in a cycle whose block inputs are inputs."""
        kind = decode(addr, self.classes)
        if kind is None:
            return 0
        name, n = kind
        if n is not None:
            if name == "OPEN_ADVANCE":
                return self.open_advance[n]
            if name == "CLOSE_ADVANCE":
                return self.close_advance[n]
            if name == "CLASS_CFG":
                return self.class_enable[n] | self.late_send[n] << 1
            if name == "LEVEL":
                return inputs["level"][n]
            return self.counts[n][COUNTER_NAMES.index(name)]
        if name == "ID":
            return ID_VALUE
        if name == "VERSION":
            return VERSION_VALUE
        if name == "CTRL":
            return self.enable
        if name == "STATUS":
            return (inputs["locked"] & 1) | (inputs["holdover"] & 1) << 1 \
                | (inputs["idle"] & 1) << 2 | self.sticky << STICKY_SHIFT
        if name == "IRQ_ENABLE":
            return self.irq_enable << STICKY_SHIFT
        if name == "PPS_DELAY":
            return self.pps_delay
        if name == "FRAME_OFFSET":
            return self.frame_offset
        if name == "PPS_TOLERANCE":
            return self.pps_tolerance
        if name == "PPS_ERROR":
            return self.pps_error
        if name == "TIME_LO":
            return time_lo(inputs)
        if name == "TIME_HI":
            return self.time_hi
        if name == "INFO":
            return (self.classes & 0xFF) | (self.cfg["queue_depth"] & 0xFFFF) << 8
        return self.drops[DROP_NAMES.index(name)]

    def irq(self):
        return int((self.sticky & self.irq_enable) != 0)

    def ctrl(self):
        def packed(values, width):
            return sum(v << (width * n) for n, v in enumerate(values))
        return {
            "enable": self.enable,
            "flush": self.flush_pulse,
            "resync": self.resync_pulse,
            "pps_delay": self.pps_delay,
            "frame_offset": self.frame_offset,
            "pps_tolerance": self.pps_tolerance,
            "class_enable": packed(self.class_enable, 1),
            "late_send": packed(self.late_send, 1),
            "open_advance": packed(self.open_advance, 32),
            "close_advance": packed(self.close_advance, 32),
        }

    def counters(self):
        return list(self.drops) + [c for row in self.counts for c in row]

    # -------------------------------------------------------------------------
    # One clock cycle
    # -------------------------------------------------------------------------

    def step(self, inputs, write=None, snapshot=False):
        """Advance over one cycle.

        write is (addr, data, strb) when a write completes in the cycle, and
        snapshot is true in the first access cycle of a TIME_LO read.
        """
        clear = False
        w1c = 0
        self.flush_pulse = 0
        self.resync_pulse = 0
        if write is not None:
            addr, data, strb = write
            kind = decode(addr, self.classes)
            lanes = strobe_mask(strb)
            if kind is not None:
                name, n = kind
                if name == "CTRL" and strb & 1:
                    self.enable = data & 1
                    self.resync_pulse = (data >> 1) & 1
                    self.flush_pulse = (data >> 2) & 1
                    clear = bool(data & CTRL_STATS_CLEAR)
                elif name == "STATUS":
                    w1c = ((data & lanes) >> STICKY_SHIFT) & 0x3F
                elif name == "IRQ_ENABLE" and strb & 2:
                    self.irq_enable = (data >> STICKY_SHIFT) & 0x3F
                elif name == "PPS_DELAY":
                    self.pps_delay = merge(self.pps_delay, data, strb)
                elif name == "FRAME_OFFSET":
                    self.frame_offset = merge(self.frame_offset, data, strb, FRAME_OFFSET_MASK)
                elif name == "PPS_TOLERANCE":
                    self.pps_tolerance = merge(self.pps_tolerance, data, strb)
                elif name == "OPEN_ADVANCE":
                    self.open_advance[n] = merge(self.open_advance[n], data, strb)
                elif name == "CLOSE_ADVANCE":
                    self.close_advance[n] = merge(self.close_advance[n], data, strb)
                elif name == "CLASS_CFG" and strb & 1:
                    self.class_enable[n] = data & 1
                    self.late_send[n] = (data >> 1) & 1

        if snapshot:
            self.time_hi = inputs["now"] & MASK32

        if inputs["error_valid"]:
            self.pps_error = inputs["error"] & MASK32

        present = (1 << self.classes) - 1
        late = (inputs["released_late"] | inputs["dropped_late"]) & present
        events = inputs["invalid"] | inputs["order"] << 1 | inputs["unlocked"] << 2 \
            | int(late != 0) << 3 | inputs["time_jump"] << 4 | inputs["missing_pps"] << 5

        # An event keeps its sticky bit under a write 1 to clear
        self.sticky = (self.sticky & ~w1c & 0x3F) | events

        # A clear wins over every change of its own cycle
        if clear:
            self.drops = [0, 0, 0]
            self.counts = [[0] * 4 for _ in range(self.classes)]
            return
        for i, key in enumerate(("invalid", "order", "unlocked")):
            self.drops[i] = (self.drops[i] + inputs[key]) & MASK32
        for n in range(self.classes):
            row = self.counts[n]
            row[0] = (row[0] + ((inputs["released"] >> n) & 1)) & MASK32
            row[1] = (row[1] + ((inputs["released_late"] >> n) & 1)) & MASK32
            row[2] = (row[2] + ((inputs["dropped_late"] >> n) & 1)) & MASK32
            flushed = inputs["intake_flushed"][n] + inputs["queue_flushed"][n] \
                + inputs["release_flushed"][n]
            row[3] = (row[3] + flushed) & MASK32
