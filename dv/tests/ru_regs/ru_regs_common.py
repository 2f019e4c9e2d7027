# =============================================================================
# ru_regs_common.py : register checks shared by both builds
# =============================================================================

from model.ru_dl_model import (CONFIG, CTRL, ID, IRQ_ENABLE, SOURCE_BASE, SOURCE_COUNTERS,
                               SOURCE_STRIDE, STATUS, VERSION, counter_addresses, is_mapped,
                               read_waits, record_bytes, reset_values)
from model.ru_ul_model import MAX_SOURCES
from tb.ru_dl_env import RuDlEnv, watchdog

__all__ = ["RuDlEnv", "watchdog", "start", "register_name", "check_all_registers",
           "UNMAPPED", "good_packet"]

# unmapped addresses of every build, and per-source counters of absent sources
UNMAPPED = (0x018, 0x01C, 0x020, 0x0FC, 0x124, 0x128, 0x13C, 0x160, 0x1FC, 0x214, 0x23C,
            0x258, 0x25C, 0x278, 0x2B8, 0x2C0, 0x2D4, 0x300, 0x800, 0xFFC)


async def start(dut, cfg, cycles=20_000, seed=1, enable=True):
    """The environment after reset. With enable false, CTRL keeps its reset
    value even where the build clears the enables."""
    env = RuDlEnv(dut, cfg=cfg, seed=seed, max_cycles=cycles)
    await env.start(enable=enable)
    return env


def register_name(cfg, address):
    fixed = {ID: "ID", VERSION: "VERSION", CTRL: "CTRL", STATUS: "STATUS",
             IRQ_ENABLE: "IRQ_ENABLE", CONFIG: "CONFIG"}
    if address in fixed:
        return fixed[address]
    for name, value in counter_addresses(cfg).items():
        if value == address:
            return name.upper()
    return f"{address:#05x}"


async def check_all_registers(env, expected):
    """Reads every mapped register; returns the differences from expected
    (address: value), the wait states and PSLVERR included."""
    errors = []
    for address, want in sorted(expected.items()):
        result = await env.read(address)
        name = register_name(env.cfg, address)
        if result.data != want:
            errors.append(f"{name} reads {result.data:#010x}, expected {want:#010x}")
        if result.slverr:
            errors.append(f"{name}: PSLVERR on a mapped register")
        if result.waits != read_waits(address):
            errors.append(f"{name}: read with {result.waits} wait states, expected "
                          f"{read_waits(address)}")
    return errors


def good_packet(env, rng, stream, count=2, step=0):
    records = [record_bytes(0, 0, [int(v) for v in rng.integers(0, 65536, 24)])
               for _ in range(count)]
    return env.hand_packet(stream, records, step)


def unmapped(cfg):
    """The unmapped addresses of the list, and every per-source counter of
    the sources that the build leaves out."""
    absent = [SOURCE_BASE + SOURCE_STRIDE * source + 4 * index
              for source in range(cfg.sources, MAX_SOURCES)
              for index in range(len(SOURCE_COUNTERS))]
    return [address for address in UNMAPPED + tuple(absent) if not is_mapped(cfg, address)]


def expected_reset(cfg):
    return reset_values(cfg)
