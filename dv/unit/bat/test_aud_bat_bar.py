# ============================================================================
# test_aud_bat_bar.py  BlockAckReq requests waiting for their radio
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

import unit.bat.test_aud_bat as bat
from unit.bat.test_aud_bat import WATCHDOG_US, make_bench, queue_of

BEST_EFFORT = 1
HOLD_CYCLES = 2000


async def lose_one(bench, radio, queue):
    """One frame sent on the radio and lost, with no bitmap beats."""
    bench.enqueue(queue, 1)
    batch = await bench.batch(radio, queue, fresh=1)
    bench.complete(radio, batch, acked=[], beats=0)
    await bench.wait_clear(queue)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def third_request_issued(dut):
    """Three requests on a held radio are all issued once it takes them."""
    bat.RETRY_LIMITS[BEST_EFFORT] = 1
    bench = await make_bench(dut, 21)
    bench.ready["bar"] = 0.0
    queues = [queue_of(sta, 0) for sta in (1, 2, 3)]
    for queue in queues:
        await lose_one(bench, 0, queue)
    assert bench.counts["bars"] == 0
    assert bench.window(queues[2]).pending, "third request not waiting"

    bench.ready["bar"] = 1.0
    await ClockCycles(dut.i_clk, HOLD_CYCLES)
    assert bench.counts["bars"] == 3, f"{bench.counts['bars']} BlockAckReq requests of 3"
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def waiting_request_updated(dut):
    """A waiting request takes the window start of a later walk, and one is issued."""
    bat.RETRY_LIMITS[BEST_EFFORT] = 1
    bench = await make_bench(dut, 22)
    bench.ready["bar"] = 0.0
    queues = [queue_of(sta, 3) for sta in (4, 5, 6)]
    for queue in queues:
        await lose_one(bench, 0, queue)
    first_start = bench.window(queues[2]).ssn

    # The waiting queue loses another frame on radio 1
    await lose_one(bench, 1, queues[2])
    assert bench.window(queues[2]).ssn != first_start
    bench.ready["bar"] = 1.0
    await ClockCycles(dut.i_clk, HOLD_CYCLES)
    assert bench.counts["bars"] == 3, f"{bench.counts['bars']} BlockAckReq requests of 3"
    await bench.settle()
    bench.report()
