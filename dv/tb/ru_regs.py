# =============================================================================
# ru_regs.py : register map of the RU block
# =============================================================================

# =============================================================================
# Registers
# =============================================================================

ID            = 0x000
VERSION       = 0x004
CTRL          = 0x008
STATUS        = 0x00C
IRQ_ENABLE    = 0x010
CONFIG        = 0x014

ID_VALUE      = 0x52554331
VERSION_VALUE = 0x00010000

# CTRL fields
CTRL_DL_ENABLE  = 1 << 0
CTRL_UL_ENABLE  = 1 << 1
CTRL_STATS_CLR  = 1 << 2
WINDOW_LSB      = 16
WINDOW_RESET    = 512

# =============================================================================
# Counters
# =============================================================================

DL_COUNTERS = {
    "dl_sections":   0x100,
    "dl_fill":       0x104,
    "dl_bad_header": 0x108,
    "dl_bad_record": 0x10C,
    "dl_short":      0x110,
    "dl_long":       0x114,
    "dl_tkeep":      0x118,
    "dl_seq_gap":    0x11C,
    "dl_saturated":  0x120,
}

DL_METHOD_BASE = 0x140

UL_COUNTERS = {
    "ul_sections":      0x200,
    "ul_beats":         0x204,
    "ul_invalid":       0x208,
    "ul_zero_sections": 0x20C,
    "ul_saturated":     0x210,
}

SOURCE_BASE   = 0x240
SOURCE_STRIDE = 0x20
SOURCE_COUNTERS = ("lost", "stale", "unmarked", "late", "short", "long")


def dl_method_addr(method):
    return DL_METHOD_BASE + 4 * method


def source_addr(source, name):
    return SOURCE_BASE + SOURCE_STRIDE * source + 4 * SOURCE_COUNTERS.index(name)


# =============================================================================
# STATUS bits
# =============================================================================

DL_IDLE_BIT = 0
UL_IDLE_BIT = 1

STATUS_BITS = {
    "bad_header":   8,
    "bad_record":   9,
    "dl_short":     10,
    "dl_long":      11,
    "tkeep":        12,
    "seq_gap":      13,
    "dl_saturated": 14,
    "ul_invalid":   16,
    "lost":         17,
    "stale":        18,
    "unmarked":     19,
    "late":         20,
    "ul_short":     21,
    "ul_long":      22,
    "zero_section": 23,
    "ul_saturated": 24,
}
