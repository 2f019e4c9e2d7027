# =============================================================================
# test_ru_medium_reset.py : RU block at its medium size, state after reset
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model.ru_dl_model import CONFIG, CTRL, RuConfig, config_value, ctrl_reset

CFG           = RuConfig.MEDIUM
PERIOD_PS     = 2712
RESET_EDGE_PS = 200
RESET_CYCLES  = 4
APB_LIMIT     = 8


def quiet_inputs(dut):
    for name in ("s_axis_pkt_tvalid", "s_axis_pkt_tdata", "s_axis_pkt_tkeep",
                 "s_axis_pkt_tlast", "s_axis_uldesc_tvalid", "s_axis_uldesc_tdata",
                 "s_axis_src_tvalid", "s_axis_src_tdata", "s_axis_src_tuser",
                 "s_axis_src_tlast", "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr",
                 "apb_pwdata", "apb_pstrb", "apb_pprot"):
        getattr(dut, name).value = 0
    dut.m_axis_dl_tready.value = 1
    dut.m_axis_ul_tready.value = 1


def readies(dut):
    return (int(dut.s_axis_src_tready.value), int(dut.s_axis_pkt_tready.value),
            int(dut.s_axis_uldesc_tready.value))


async def start(dut):
    """Clock and reset, with rst_n released after a falling edge. Returns
    the TREADY values seen in reset and at the first rising edge after the
    release."""
    quiet_inputs(dut)
    dut.rst_n.value = 1
    await Timer(RESET_EDGE_PS, unit="ps")
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start(start_high=False))
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
    await ReadOnly()
    in_reset = readies(dut)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    return in_reset, readies(dut)


async def apb_read(dut, address):
    """One APB4 read, driven after falling edges. PREADY and PRDATA are
    sampled before the rising edge that completes the access."""
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = address
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    for _ in range(APB_LIMIT):
        await ReadOnly()
        if int(dut.apb_pready.value):
            data = int(dut.apb_prdata.value)
            error = int(dut.apb_pslverr.value)
            await FallingEdge(dut.clk)
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            return data, error
        await FallingEdge(dut.clk)
    raise AssertionError(f"no PREADY within {APB_LIMIT} cycles at {address:#05x}")


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_reset_values(dut):
    """CTRL and CONFIG read their reset values, every source TREADY is up at
    the first edge after the release, and the packet and descriptor TREADY
    stay low with both enables clear."""
    sources = (1 << CFG.sources) - 1
    in_reset, released = await start(dut)
    assert in_reset == (0, 0, 0), f"TREADY in reset (sources, packets, descriptors): {in_reset}"
    assert released == (sources, 0, 0), \
        f"TREADY after the release (sources, packets, descriptors): {released}"

    for name, address, want in (("CTRL", CTRL, ctrl_reset(CFG)),
                                ("CONFIG", CONFIG, config_value(CFG))):
        data, error = await apb_read(dut, address)
        assert not error, f"{name}: PSLVERR"
        assert data == want, f"{name} reads {data:#010x}, expected {want:#010x}"

    await RisingEdge(dut.clk)
    await ReadOnly()
    assert readies(dut) == (sources, 0, 0), f"TREADY after the reads: {readies(dut)}"
