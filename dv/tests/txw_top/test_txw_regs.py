# =============================================================================
# test_txw_regs.py : scheduler register map, reset values and errors
# =============================================================================

import cocotb

from model import txw_model
from model.txw_model import TxwConfig
from tb.txw_env import PERIOD_PS, TxwEnv

CFG = TxwConfig.DEFAULT
MAP = txw_model.register_map(CFG)
VOLATILE = (txw_model.TIME_LO, txw_model.TIME_HI)


def watchdog(cycles):
    return dict(timeout_time=cycles * PERIOD_PS, timeout_unit="ps")


async def start(dut, cycles):
    env = TxwEnv(dut, CFG, max_cycles=cycles)
    await env.start()
    return env


async def check_reset_values(env, errors, skip=()):
    for offset, spec in sorted(MAP.items()):
        if offset in skip:
            continue
        result = await env.read(offset)
        if result.slverr:
            errors.append(f"{spec.name}: PSLVERR on a mapped register")
        if offset == txw_model.TIME_LO:
            if result.data >> 31:
                errors.append(f"TIME_LO reads {result.data:#010x}: LOCKED bit set after reset")
        elif spec.reset is not None and result.data != spec.reset:
            errors.append(f"{spec.name} reads {result.data:#010x}, reset value "
                          f"{spec.reset:#010x}")


# =============================================================================
# Reset values
# =============================================================================

@cocotb.test(**watchdog(4_000))
async def test_reset_values(dut):
    """Every register at its reset value from a random start, the first
    access in the first cycle after reset, and again after a second reset."""
    env = await start(dut, 4_000)
    release = env.resets[-1].release
    first = await env.read(txw_model.ID)
    errors = []
    if first.setup != release + 1:
        errors.append(f"first access set up in cycle {first.setup}, wanted {release + 1}")
    if first.data != txw_model.ID_VALUE or first.slverr:
        errors.append(f"ID in the first cycle after reset reads {first.data:#010x}, "
                      f"PSLVERR {first.slverr}")
    await check_reset_values(env, errors)

    # Second reset, with registers changed first
    await env.write(txw_model.PPS_DELAY, 0x1234)
    await env.write(txw_model.CTRL, 0)
    await env.write(txw_model.class_reg(2, txw_model.OPEN_ADVANCE), 777)
    await env.write(txw_model.IRQ_ENABLE, txw_model.STATUS_STICKY)
    await env.reset()
    write = await env.write(txw_model.FRAME_OFFSET, 5)
    if write.setup != env.resets[-1].release + 1:
        errors.append(f"first write after the second reset set up in cycle {write.setup}")
    await check_reset_values(env, errors, skip=(txw_model.FRAME_OFFSET,))
    if await env.read_data(txw_model.FRAME_OFFSET) != 5:
        errors.append("write in the first cycle after reset lost")
    env.assert_clean()
    assert not errors, "\n".join(errors)


# =============================================================================
# Read-write fields and strobes
# =============================================================================

@cocotb.test(**watchdog(6_000))
async def test_register_map(dut):
    """Writable bits, byte strobes, read-only registers, pulse bits reading
    zero and address bits 1:0 ignored."""
    env = await start(dut, 6_000)
    errors = []
    for offset, spec in sorted(MAP.items()):
        if spec.access != "RW":
            continue
        for pattern in (0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5, 0x0):
            result = await env.write(offset, pattern)
            if result.slverr:
                errors.append(f"{spec.name}: PSLVERR on write")
            value = await env.read_data(offset)
            want = pattern & spec.writable
            if value != want:
                errors.append(f"{spec.name}: wrote {pattern:#010x}, read {value:#010x}, "
                              f"expected {want:#010x}")
        await env.write(offset, 0)
        for byte in range(4):
            await env.write(offset, 0xFFFFFFFF, strb=1 << byte)
            value = await env.read_data(offset)
            want = (0xFF << (8 * byte)) & spec.writable
            if value != want:
                errors.append(f"{spec.name}: strobe {1 << byte:#x} read {value:#010x}, "
                              f"expected {want:#010x}")
            await env.write(offset, 0)
        await env.write(offset, spec.reset)

    for offset, spec in sorted(MAP.items()):
        if spec.access == "RW" or offset in VOLATILE or offset == txw_model.STATUS:
            continue
        result = await env.write(offset, 0xFFFFFFFF)
        if result.slverr:
            errors.append(f"{spec.name}: PSLVERR on a write to a read-only register")
        value = await env.read_data(offset)
        if value != spec.reset:
            errors.append(f"{spec.name}: read-only register changed to {value:#010x}")

    for low in (1, 2, 3):
        if await env.read_data(txw_model.ID + low) != txw_model.ID_VALUE:
            errors.append(f"read of {txw_model.ID + low:#05x} did not return ID")
    await env.write(txw_model.FRAME_OFFSET + 3, 0x2AB)
    if await env.read_data(txw_model.FRAME_OFFSET) != 0x2AB:
        errors.append("write to FRAME_OFFSET with address bits 1:0 set was lost")

    await env.write(txw_model.CTRL, txw_model.CTRL_RESYNC | txw_model.CTRL_FLUSH
                    | txw_model.CTRL_STATS_CLEAR)
    value = await env.read_data(txw_model.CTRL)
    if value != 0:
        errors.append(f"CTRL reads {value:#010x} after pulse bits with ENABLE clear")
    await env.write(txw_model.CTRL, 0xFFFFFFFF, strb=0xE)
    if await env.read_data(txw_model.CTRL) != 0:
        errors.append("CTRL changed by a write without strobe 0")
    info = await env.read_data(txw_model.INFO)
    if info != (CFG.num_classes | CFG.queue_depth << 8):
        errors.append(f"INFO reads {info:#010x}")
    env.assert_clean()
    assert not errors, "\n".join(errors[:40])


# =============================================================================
# Unmapped addresses
# =============================================================================

@cocotb.test(**watchdog(12_000))
async def test_pslverr_sweep(dut):
    """Every word address read, and every unmapped one written: PSLVERR
    exactly on unmapped addresses, zero read data, and nothing changed."""
    env = await start(dut, 12_000)
    errors = []
    for offset in range(0, 0x1000, 4):
        result = await env.read(offset)
        mapped = offset in MAP
        if result.slverr != (0 if mapped else 1):
            errors.append(f"read of {offset:#05x}: PSLVERR {result.slverr}, mapped {mapped}")
        if not mapped and result.data != 0:
            errors.append(f"read of unmapped {offset:#05x} returned {result.data:#010x}")
    for offset in range(0, 0x1000, 4):
        if offset in MAP:
            continue
        result = await env.write(offset, 0xFFFFFFFF)
        if result.slverr != 1:
            errors.append(f"write to unmapped {offset:#05x} completed without PSLVERR")
    await check_reset_values(env, errors)
    env.assert_clean()
    assert not errors, "\n".join(errors[:40])
