# =============================================================================
# test_ru_regs.py : register values, access rules, counters, sticky and irq
# =============================================================================

import cocotb
import numpy as np

from model.ru_dl_model import (CONFIG, CTRL, CTRL_STATS_CLR, DL_STICKY, ID, ID_VALUE,
                               IRQ_ENABLE, STATUS, STATUS_STICKY, VERSION, RuConfig,
                               counter_addresses, ctrl_reset, reset_values, write_result)
from tb.ru_config import suite_config
from tb.signals import read_bit
from ru_regs_common import (check_all_registers, good_packet, register_name, start,
                            unmapped, watchdog)

CFG = suite_config(RuConfig)


# =============================================================================
# Values and access
# =============================================================================

@cocotb.test(**watchdog(4_000))
async def test_reset_values(dut):
    """Every mapped register at its reset value with the specified wait
    states, and address bits 1:0 ignored."""
    env = await start(dut, CFG, enable=False)
    errors = await check_all_registers(env, reset_values(CFG))
    for offset in (1, 2, 3):
        result = await env.read(ID + offset)
        if result.data != ID_VALUE or result.slverr:
            errors.append(f"ID at {ID + offset:#05x} reads {result.data:#x} "
                          f"(PSLVERR {result.slverr})")
    result = await env.read(0x100 + 3)
    if result.data != 0 or result.waits != 1 or result.slverr:
        errors.append(f"DL_SECTIONS at 0x103: {result}")
    env.assert_clean()
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(4_000))
async def test_read_write_rules(dut):
    """RW fields with every byte strobe, STATS_CLEAR reading 0, read-only
    registers ignoring writes without an error, STATUS write-1-to-clear not
    touching the idle bits, and zero wait states on writes."""
    env = await start(dut, CFG, seed=2, enable=False)
    rng = np.random.default_rng(2)
    expected = reset_values(CFG)
    errors = []
    for _ in range(24):
        address = int(rng.choice([CTRL, IRQ_ENABLE]))
        data = int(rng.integers(0, 1 << 32))
        strb = int(rng.integers(0, 16))
        result = await env.write(address, data, strb)
        expected[address] = write_result(address, expected[address], data, strb)
        if result.waits or result.slverr:
            errors.append(f"write {register_name(CFG, address)}: {result.waits} waits, "
                          f"PSLVERR {result.slverr}")
        read = await env.read(address)
        if read.data != expected[address]:
            errors.append(f"{register_name(CFG, address)} reads {read.data:#010x} after "
                          f"writing {data:#010x} with PSTRB {strb:#x}, expected "
                          f"{expected[address]:#010x}")

    # Enables back on and the window at its reset value for the next checks
    await env.write(CTRL, ctrl_reset(CFG))
    await env.write(IRQ_ENABLE, 0)
    expected[CTRL] = ctrl_reset(CFG)
    expected[IRQ_ENABLE] = 0

    await env.write(CTRL, ctrl_reset(CFG) | CTRL_STATS_CLR)
    read = await env.read(CTRL)
    if read.data != ctrl_reset(CFG):
        errors.append(f"CTRL reads {read.data:#x} after STATS_CLEAR, expected the bit as 0")

    for address in [ID, VERSION, CONFIG] + list(counter_addresses(CFG).values())[::5]:
        result = await env.write(address, 0xFFFF_FFFF)
        if result.slverr:
            errors.append(f"write to read-only {register_name(CFG, address)} gave PSLVERR")
    await env.write(STATUS, 0xFFFF_FFFF)
    errors += await check_all_registers(env, expected)
    env.assert_clean()
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(4_000))
async def test_enable_bits_drive_the_ports(dut):
    """DL_ENABLE and UL_ENABLE clear hold s_axis_pkt_tready and
    s_axis_uldesc_tready low when nothing is in progress."""
    env = await start(dut, CFG, seed=3, enable=False)
    errors = []
    for value, pkt, desc in ((0x0200_0002, 0, 1), (0x0200_0001, 1, 0), (0x0200_0000, 0, 0),
                             (0x0200_0003, 1, 1)):
        await env.write(CTRL, value)
        env.dl_enable = bool(value & 1)
        await env.cycles(4)
        got = (read_bit(dut.s_axis_pkt_tready), read_bit(dut.s_axis_uldesc_tready))
        if got != (pkt, desc):
            errors.append(f"CTRL {value:#x}: packet and descriptor TREADY {got}, expected "
                          f"{(pkt, desc)}")
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(4_000))
async def test_unmapped_addresses(dut):
    """Reads and writes of unmapped addresses complete with PSLVERR, read
    zero and change nothing; below 0x100 with no wait state."""
    env = await start(dut, CFG, seed=4, enable=False)
    errors = []
    await env.write(IRQ_ENABLE, 0x0012_3400)
    expected = reset_values(CFG)
    expected[IRQ_ENABLE] = 0x0012_3400
    for address in unmapped(CFG):
        write = await env.write(address, 0xFFFF_FFFF)
        read = await env.read(address)
        if not write.slverr or not read.slverr or read.data:
            errors.append(f"{address:#05x}: write PSLVERR {write.slverr}, read PSLVERR "
                          f"{read.slverr} data {read.data:#x}")
        if address < 0x100 and (write.waits or read.waits):
            errors.append(f"{address:#05x}: {write.waits} and {read.waits} wait states")
    errors += await check_all_registers(env, expected)
    assert not errors, "\n".join(errors)


# =============================================================================
# Counters, sticky bits and irq
# =============================================================================

@cocotb.test(**watchdog(10_000))
async def test_counters_and_stats_clear(dut):
    """Counters after good and broken packets, read with one wait state;
    STATS_CLEAR zeroes them and leaves the sticky bits and the expected
    sequence numbers alone."""
    env = await start(dut, CFG, seed=5)
    rng = np.random.default_rng(5)
    for stream in range(4):
        env.send(good_packet(env, rng, stream, 3))
    env.send(good_packet(env, rng, 1)[:30])
    env.send(good_packet(env, rng, 2) + bytes(3))
    env.send(env.hand_packet(3, [], seq=0, count=0))
    await env.drain()
    errors, read = await env.check_registers()
    assert read["dl_sections"] == 6 and read["dl_short"] == 1, f"counters {read}"

    await env.stats_clear()
    status = await env.read_data(STATUS)
    for name, address in counter_addresses(CFG).items():
        result = await env.read(address)
        if result.data or result.waits != 1:
            errors.append(f"{name.upper()} reads {result.data} with {result.waits} waits "
                          "after STATS_CLEAR")
    sticky = env.expected_sticky()
    if status & STATUS_STICKY != sticky:
        errors.append(f"STATS_CLEAR changed the sticky bits: {status:#x}, expected "
                      f"{sticky:#x}")

    # numbers carry on from before the clear: one packet in order, one gap
    env.send(good_packet(env, rng, 0))
    env.seq[1] += 5
    env.send(good_packet(env, rng, 1))
    await env.drain()
    await env.finish(log=dut._log)
    model = env.models[-1]
    assert model.counts(after=env.stats_clears[-1][1])["dl_seq_gap"] == 1
    assert not errors, "\n".join(errors)


@cocotb.test(**watchdog(12_000))
async def test_sticky_bits_and_irq(dut):
    """Each downlink event sets its sticky bit, irq follows only with the
    bit enabled, a write of 1 clears the bit and irq drops the cycle after."""
    env = await start(dut, CFG, seed=6)
    rng = np.random.default_rng(6)
    makers = {
        "dl_bad_header": lambda: env.hand_packet(0, [], seq=0, count=0),
        "dl_bad_record": lambda: env.hand_packet(1, [bytes([0x8F]) + bytes(10)], count=2),
        "dl_short": lambda: good_packet(env, rng, 2)[:20],
        "dl_long": lambda: good_packet(env, rng, 3) + bytes(1),
        "dl_tkeep": None,
        "dl_seq_gap": None,
        "dl_saturated": lambda: env.hand_packet(5, [bytes([0x75]) + bytes([0xFF] * 15)],
                                                step=60000),
    }
    errors = []
    for name, bit in DL_STICKY.items():
        for enabled in (False, True):
            await env.set_irq_enable((1 << bit) if enabled else (STATUS_STICKY & ~(1 << bit)))
            if name == "dl_tkeep":
                beats = env.beats_of(good_packet(env, rng, 4))
                beats[1].tkeep = 0x5
                env.send(beats)
            elif name == "dl_seq_gap":
                env.send(good_packet(env, rng, 6))
                env.seq[6] += 3
                env.send(good_packet(env, rng, 6))
            else:
                env.send(makers[name]())
            await env.drain()
            status = await env.read_data(STATUS)
            await env.cycles(1)
            irq = read_bit(dut.irq)
            if status & STATUS_STICKY != 1 << bit:
                errors.append(f"{name}: STATUS {status:#x}, expected only bit {bit}")
            if irq != int(enabled):
                errors.append(f"{name}: irq {irq} with the bit {'en' if enabled else 'dis'}"
                              "abled")
            await env.write(STATUS, STATUS_STICKY & ~(1 << bit))
            if await env.read_data(STATUS) & (1 << bit) == 0:
                errors.append(f"{name}: clearing the other bits cleared bit {bit}")
            clear = await env.clear_sticky(1 << bit)
            await env.until(clear.cycle + 3)
            if read_bit(dut.irq):
                errors.append(f"{name}: irq still high in the second cycle after the "
                              "clear")
            status = await env.read_data(STATUS)
            if status & STATUS_STICKY:
                errors.append(f"{name}: STATUS {status:#x} after the clear")
    await env.finish(log=dut._log)
    assert not errors, "\n".join(errors)
