# ============================================================================
# test_aud_buf_full.py  Full-buffer test of the descriptor buffer
# ============================================================================

import cocotb

from unit.buf.buf_model import N_BLOCK, N_CTX
from unit.buf.buf_bench import start


# Simulated-time watchdog of every test, four times its longest run
WATCHDOG_US = 1200


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_full_buffer(dut):
    """Every block allocated, drained by flushes, then reused from the recycled list."""
    bench = await start(dut, 53)
    queues = list(range(1000, 1064))
    per_queue = N_BLOCK * 4 // len(queues)
    for queue in queues:
        bench.enq.add(queue, per_queue)
    bench.enq.rate = 1.0
    await bench.run_until(lambda: bench.free_blocks == 0 and bench.enq.driving is None,
                          N_BLOCK * 4 + 5000, "buffer full")
    bench.enq.pending.clear()
    await bench.run(8)
    assert bench.free_blocks == 0, f"{bench.free_blocks} blocks still free"
    bench.check_blocks()
    dut._log.info("full buffer: %d descriptors in %d blocks", bench.enq.accepted, N_BLOCK)

    bench.walker.ready_rate = 1.0
    bench.walker.dec_rate = 1.0
    for queue in queues:
        await bench.flush(queue)
    assert N_BLOCK - bench.free_blocks == bench.model.min_blocks()

    # Recycled blocks only from here on
    bench.walker.keep_rate = 0.5
    for queue in queues[:8]:
        bench.enq.add(queue, 300)
    for ctx in range(N_CTX):
        bench.ctxs[ctx].start(queues[ctx], consume=200)
    await bench.settle()
    bench.check_blocks()
    await bench.drain()
