# ============================================================================
# test_aud_buf_floor.py  Sweep floor at queues emptied under a visit
# ============================================================================

import cocotb

from unit.buf.buf_bench import SWEEP, start
from unit.buf.buf_model import CLASS_DATA, CLASS_MGMT

# Simulated-time watchdog of the test, four times its run
WATCHDOG_US = 100


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_sweep_commit_empty_queue(dut):
    """A sweep visit to a queue that a flush or walk end emptied leaves it all zero.

    The aging sweep opens a queue on a peek answered before the queue was
    emptied, reads nothing and commits a floor. The bench checks that every
    written state of an empty queue is zero, and the queue then works as new.
    """
    bench = await start(dut, 97)
    sweep = bench.ctxs[SWEEP]
    lane = bench.ctxs[0]
    queue = 447

    # Management head with data behind, visited by the sweep
    bench.enq.add(queue, 1, cls=CLASS_MGMT, ts=0x100)
    bench.enq.add(queue, 6, cls=CLASS_DATA, ts=0x101)
    await bench.settle()
    sweep.floor = (1, 0, 0x101)
    sweep.start(queue, consume=0, extra=7)
    await bench.settle()

    # Delete flush, then the stale visit with an empty floor
    await bench.flush(queue)
    assert not bench.model.queue(queue).live()
    sweep.floor = (1, 1, 0x200)
    sweep.start(queue, consume=0, extra=0)
    await bench.settle()

    # Walk end that releases every frame, then the stale visit again
    bench.enq.add(queue, 5, cls=CLASS_DATA, ts=0x300)
    await bench.settle()
    bench.walker.keep_rate = 0.0
    lane.start(queue, consume=5, extra=0)
    await bench.settle()
    assert not bench.model.queue(queue).live()
    sweep.floor = (1, 0, 0x300)
    sweep.start(queue, consume=0, extra=0)
    await bench.settle()

    # The queue takes frames and batches as a fresh one
    bench.enq.add(queue, 3, cls=CLASS_DATA, ts=0x400)
    await bench.settle()
    lane.start(queue, consume=3, extra=0)
    await bench.settle()
    bench.check_blocks()
    bench.check_backlog()
    dut._log.info("empty-queue visits: %d operations checked", bench.ops)
    await bench.drain()
