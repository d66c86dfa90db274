# ============================================================================
# test_reo_commands.py  Commands and reset of the session pipeline
# ============================================================================

import cocotb

from unit.rx_reo.reo_bench import start

# Simulated-time watchdog of every test
WATCHDOG_US = 400

WIN_64 = 0
WIN_256 = 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_commands(dut):
    """Agreement add and delete, and a station delete with frames held."""
    bench = await start(dut, 9)
    for tid in (0, 1, 5, 7):
        bench.add(10, tid, 100 * tid, WIN_256)
    bench.add(11, 0, 4090, WIN_64)
    for tid in (0, 1, 5, 7):
        for offset in (2, 3, 70, 71, 200):
            bench.mpdu(10, tid, 100 * tid + offset)
    bench.mpdu(11, 0, 4093)
    bench.mpdu(11, 0, 1)
    await bench.settle()

    # the delete stays busy while its releases wait
    bench.hold_rel = True
    bench.delete(10, 1)
    await bench.cycles(200)
    assert bench.cmd_done == 5, f"{bench.cmd_done} completions before the releases were taken"
    bench.hold_rel = False
    await bench.settle()
    assert bench.cmd_done == 6

    bench.station_delete(10)
    bench.mpdu(10, 0, 3)
    bench.delete(11, 0)
    bench.delete(11, 0)
    bench.add(10, 5, 77, WIN_64)
    bench.mpdu(10, 5, 78)
    bench.mpdu(10, 5, 77)
    await bench.settle()
    bench.check()
    assert bench.cmd_done == 10, f"{bench.cmd_done} command completions, expected 10"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reset_in_traffic(dut):
    """RX-07: reset with frames held and releases queued, then a frame of a
    session that had an agreement in the first cycle after reset."""
    bench = await start(dut, 16)
    bench.add(3, 3, 0, WIN_256)
    for seq in range(1, 150):
        bench.mpdu(3, 3, seq)
    bench.hold_rel = True
    bench.mpdu(3, 3, 0)
    await bench.cycles(40)
    await bench.reset()
    bench.hold_rel = False

    # no agreement after the sweep: the frame leaves at once
    bench.mpdu(3, 3, 5)
    cycle = bench.cycle
    while not int(dut.o_init_done.value):
        await bench.cycles(1)
    dut._log.info("reset sweep took %d cycles", bench.cycle - cycle)
    bench.add(3, 3, 10, WIN_64)
    bench.mpdu(3, 3, 12)
    bench.mpdu(3, 3, 10)
    bench.mpdu(3, 3, 11)
    await bench.settle()
    bench.check()
