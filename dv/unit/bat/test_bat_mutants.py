# ============================================================================
# test_bat_mutants.py  Directed tracker tests from the mutant campaign
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from unit.bat.bat_model import queue_of
from unit.bat.test_aud_bat import make_bench

# The reset sweep takes about 18 us, so a stalled sweep or window pipeline
# ends the test here rather than at the runner's wall time-out.
WATCHDOG_US = 200

# Cycles from queueing a completion to sending its record, well past the
# first lookup of the completion
RECORD_LAG = 75


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def plain_batch(dut):
    """One batch per radio opened, recorded, completed and walked."""
    bench = await make_bench(dut, 21)
    for radio in range(3):
        queue = queue_of(40 + radio, 2)
        bench.enqueue(queue, 8)
        batch = await bench.batch(radio, queue, fresh=8)
        bench.complete(radio, batch, acked=batch["sent"][::2])
        await bench.wait_clear(queue)
    await bench.settle()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def record_trails_completion(dut):
    """A completion well ahead of its record is found once the record is stored."""
    bench = await make_bench(dut, 22)
    queue = queue_of(51, 5)
    bench.enqueue(queue, 3)
    batch = await bench.batch(1, queue, fresh=3, send=False)
    finish = bench.complete(1, batch, acked=batch["sent"][1:], defer=True)

    await ClockCycles(dut.i_clk, RECORD_LAG)
    await bench.send_record(1, batch["rec"])
    assert finish()
    await ClockCycles(dut.i_clk, 300)
    assert bench.errors == [0, 0, 0], f"protocol errors {bench.errors}"
    await bench.wait_clear(queue)
    await bench.settle()
