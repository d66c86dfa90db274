# ============================================================================
# test_rcp_mutants.py  Directed rate unit tests from the mutant campaign
# ============================================================================

import cocotb

from unit.rcp.rcp_model import N_RADIO, N_STA, OP_AIRTIME, Op
from unit.rcp.test_aud_rcp import Bench


@cocotb.test()
async def sweep_ends(dut):
    """The reset sweep runs on its own after reset and ends within N_STA + 16 cycles."""
    bench = Bench(dut)
    await bench.reset(init_done=False)
    cycles = await bench.wait_init() + 1
    assert cycles <= N_STA + 16, f"sweep took {cycles} cycles"


@cocotb.test()
async def update_error_flag(dut):
    """A valid update never raises the error flag, a refused one raises it once."""
    bench = Bench(dut)
    await bench.reset()

    for radio in range(N_RADIO):
        await bench.update(radio, 10 + radio, 1000 + radio)
    await bench.drain()
    assert bench.errors_seen == 0, f"{bench.errors_seen} errors on valid updates"

    await bench.update(0, 20, 3)
    await bench.update(3, 21, 1000)
    await bench.drain()
    assert bench.errors_seen == 2, f"{bench.errors_seen} errors on two refused updates"


@cocotb.test()
async def airtime_cross_products(dut):
    """Byte counts and mantissas with both halves set, so both middle partial
    products of the airtime multiply are nonzero and differ."""
    bench = Bench(dut)
    await bench.reset()
    bench.overheads = [0, 320, 640]

    cases = [
        (0x123456, 0xABCDEF, 16),
        (0x010001, 0x80FFFF, 14),
        (0x00FFFF, 0xFF0001, 12),
        (0x7F0001, 0x800100, 18),
        (0x000100, 0xC00001, 10),
    ]
    for index, (nbytes, mant, exp) in enumerate(cases):
        lane = index % N_RADIO
        bench.op_hold[lane] = Op(OP_AIRTIME, lane, nbytes=nbytes, mant=mant, exp=exp)
        await bench.run(1)
        await bench.drain()
    assert sum(len(results) for results in bench.results) == len(cases)
