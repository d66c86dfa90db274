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


# ============================================================================
# Links left on a stack by a flush
# ============================================================================

DELETE_LIMIT = 20000
ISSUE_CYCLES = 200


async def delete_station(bench, sta):
    """Delete and flush a station, then wait for its delete to finish."""
    done = bench.exp_del_done + 1
    bench.delete(sta)
    await ClockCycles(bench.dut.i_clk, 10)
    bench.drained(sta)
    for _ in range(DELETE_LIMIT // 8):
        if bench.del_done == done:
            break
        await ClockCycles(bench.dut.i_clk, 8)
    assert bench.del_done == done, f"delete of station {sta} not done"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def flushed_top_then_other_radio(dut):
    """A queue flushed on top of radio 0's stack owes its next request on radio 1 at once."""
    bat.RETRY_LIMITS[BEST_EFFORT] = 1
    bench = await make_bench(dut, 23)
    bench.ready["bar"] = [0.0, 1.0, 1.0]
    queues = [queue_of(sta, 0) for sta in (1, 2, 3)]
    for queue in queues:
        await lose_one(bench, 0, queue)
    assert bench.window(queues[2]).pending, "third request not waiting"

    await delete_station(bench, 3)
    assert not bench.window(queues[2]).pending
    await lose_one(bench, 1, queues[2])
    await ClockCycles(dut.i_clk, ISSUE_CYCLES)
    assert bench.radio_bars == [0, 1, 0], f"requests per radio {bench.radio_bars}, [0, 1, 0]"

    bench.ready["bar"] = 1.0
    await bench.settle()
    assert bench.radio_bars == [2, 1, 0], f"requests per radio {bench.radio_bars}, [2, 1, 0]"
    bench.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def flushed_middle_then_same_radio(dut):
    """A queue flushed in the middle of a stack owes its next request there once."""
    bat.RETRY_LIMITS[BEST_EFFORT] = 1
    bench = await make_bench(dut, 24)
    bench.ready["bar"] = 0.0
    queues = [queue_of(sta, 0) for sta in (1, 2, 3, 4, 5)]
    for queue in queues:
        await lose_one(bench, 0, queue)
    assert all(bench.window(queue).pending for queue in queues[2:])

    await delete_station(bench, 4)
    assert not bench.window(queues[3]).pending
    await lose_one(bench, 0, queues[3])
    assert bench.window(queues[3]).pending, "request of the flushed queue not waiting"
    assert bench.counts["bars"] == 0

    bench.ready["bar"] = 1.0
    await bench.settle()
    assert bench.radio_bars == [5, 0, 0], f"requests per radio {bench.radio_bars}, [5, 0, 0]"
    bench.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def flushed_on_two_radios(dut):
    """A queue left on the stacks of radios 0 and 1 waits for radio 2 and is issued there."""
    bat.RETRY_LIMITS[BEST_EFFORT] = 1
    bench = await make_bench(dut, 25)
    bench.ready["bar"] = 0.0
    target = queue_of(3, 0)
    for radio, fillers in ((0, (1, 2)), (1, (4, 5)), (2, (6, 7))):
        for sta in fillers:
            await lose_one(bench, radio, queue_of(sta, 0))
        await lose_one(bench, radio, target)
        assert bench.window(target).pending, f"request on radio {radio} not waiting"
        if radio < 2:
            await delete_station(bench, 3)
    assert bench.counts["bars"] == 0

    bench.ready["bar"] = [0.0, 0.0, 1.0]
    await ClockCycles(dut.i_clk, ISSUE_CYCLES)
    assert bench.radio_bars == [0, 0, 3], f"requests per radio {bench.radio_bars}, [0, 0, 3]"
    assert not bench.window(target).pending

    bench.ready["bar"] = 1.0
    await bench.settle()
    assert bench.radio_bars == [2, 2, 3], f"requests per radio {bench.radio_bars}, [2, 2, 3]"
    bench.report()
