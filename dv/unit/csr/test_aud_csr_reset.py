# ============================================================================
# test_aud_csr_reset.py  Register port held in reset
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from unit.csr.test_aud_csr import CTRL, NUM_STA, TICK_DIV, Env, watchdog

ACCESS_CYCLES = 4


async def held_write(dut, addr, value):
    """Setup and access phases of a write, the access held for a few edges.

    Returns the (PREADY, PSLVERR) pairs sampled at each access edge.
    """
    await FallingEdge(dut.i_clk)
    dut.i_psel.value = 1
    dut.i_penable.value = 0
    dut.i_pwrite.value = 1
    dut.i_paddr.value = addr
    dut.i_pwdata.value = value
    dut.i_pstrb.value = 0xF
    await FallingEdge(dut.i_clk)
    dut.i_penable.value = 1
    seen = []
    for _ in range(ACCESS_CYCLES):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        seen.append((int(dut.o_pready.value), int(dut.o_pslverr.value)))
    await FallingEdge(dut.i_clk)
    dut.i_psel.value = 0
    dut.i_penable.value = 0
    dut.i_pwrite.value = 0
    return seen


@cocotb.test()
async def test_no_transfer_in_reset(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut))
    env = Env(dut)
    await env.reset()
    cocotb.start_soon(env.monitor())
    await env.wait_init()

    # Reset taken at one edge, then writes held in their access phase
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    assert int(dut.o_pready.value) == 0, "PREADY high after the first edge in reset"
    for addr, value in ((TICK_DIV, 7), (NUM_STA, 5), (CTRL, 1)):
        seen = await held_write(dut, addr, value)
        assert all(ready == 0 for ready, _ in seen), \
            f"write to 0x{addr:03x} completed in reset, PREADY and PSLVERR {seen}"

    # Out of reset the abandoned writes have left the reset values
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await ClockCycles(dut.i_clk, 2)
    assert await env.apb.read(TICK_DIV) == 480
    assert await env.apb.read(NUM_STA) == 1024
    assert await env.apb.read(CTRL) == 0
